# Sfax-SCB socket coherence bridge

Sfax-SCB keeps one coherent physical address space across the sockets of a two-socket (duo) or four-socket (quad) server. One bridge sits in each socket. On the socket's coherent fabric it is the home for lines homed on another socket and a proxy caching agent toward the local home agents. Between sockets it runs a CRC-protected flit link with go-back-N replay, per-class credits and link power states over a die-to-die PHY. A 32K-entry sharer filter records which remote sockets hold each exported line, so home-agent snoops cross a link only for exported lines.

The RTL is SystemVerilog for one 600 MHz clock on ASAP7. The specification is `doc/interface.rst`, and `doc/design_review.rst` keeps the review findings with their covering tests.

```
                  socket fabric: REQ SNP RSP DAT, per-class credits
                                       |
                              +-----------------+
                              |   fabric port   |
                              +-----------------+
              +-----------------------+----------------------+
              |                       |                      |
     +-----------------+     +-----------------+    +-----------------+
     |    outbound     |     |     inbound     |<-->|  export snoop   |
     |    tracker      |     |     tracker     |    |     engine      |
     |   64 entries    |     | 64 + 40 CompAck |    |   16 snoops     |
     | CAM, wake lists |     | 32 remote snoops|    |  32 evictions   |
     +-----------------+     +-----------------+    +-----------------+
              |                       |      \               |
              |                       |       +----->  sharer filter
              |                       |              2048 sets x 16 ways
              +-----------+-----------+----------------------+
                          |
                   +-------------+     +---------------+   +---------------+
                   | link switch |     | configuration |   | power manager |
                   +-------------+     |  APB, map,    |   | clock gates,  |
                          |            |  error log    |   | link states   |
                  +----------------+   +---------------+   +---------------+
                  | link tx and rx |  one link (duo), three (quad)
                  +----------------+
                          |
                         PHY
```

## Repository

| folder | contents |
|---|---|
| `rtl/` | the bridge (`sfx_duo` top, `sfx_bridge` core, one module per file), file lists `sfx_duo.f`, `sfx_chk.f` (bound checkers in `rtl/chk/`), `sfx_macros.f` (simulation models of the ASAP7 macros in `rtl/macros/`) |
| `dv/` | unit testbenches, the duo system testbench `dv/sys`, the Murphi models `dv/model`, SymbiYosys proofs `dv/formal`, deliberate test bugs `dv/mutants`, the test runner |
| `doc/` | specification, design review, protocol models, formal proofs, synthesis |
| `syn/` | OpenROAD flow configuration, constraints, elaboration checks |
| `include/` | `sfx_scb_regs.h`, the register map for software |

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make lint elab test mutants
```

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the duo build, waivers with reasons in `rtl/lint/verilator.vlt` |
| `elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `test` | builds every testbench under `dv/` with Verilator (assertions on, random initial state) and runs its `tests.txt` on fixed seeds |
| `mutants` | applies each deliberate test bug of `dv/mutants/mutants.tsv` to a copy and runs the test that must catch it |
| `formal` | SymbiYosys proofs of the link and the outbound tracker's CAM at four entries (outside CI) |
| `model` | the rumur protocol and pipeline models (outside CI) |
| `size` | Yosys generic synthesis of the duo build with the hierarchy kept, and the cells, flops and flop-array bits of each unit (outside CI) |
| `synth`, `pnr` | the OpenROAD flow on ASAP7 (outside CI) |

A full `.ci/run` (lint, elab, test and mutants) took 10.4 minutes on an 8-core machine.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, rumur (Debian package), the OpenROAD flow scripts with the ASAP7 platform in `$FLOW_HOME`.

## Features

Built, wired into the duo top level and exercised at the top level:

- fabric port with per-requester request queues, per-class credits both ways, address decode through the eight-range map in the arrival cycle, and error completion of unmapped or local requests;
- outbound tracker with 64 entries (an `ENTRIES` parameter), line CAM, wake lists in arrival order with the allocation bypass for same-cycle retirement and hand-over, rotating-priority arbiter with compensation, two-phase writebacks and the crossing-snoop search, 8 clock-gated groups;
- inbound tracker with 64 request entries, the 40-entry CompAck table, 32 remote snoop entries, parking behind export snoops and evictions, owner-checked two-phase link writebacks;
- export snoop engine with 16 foreign snoop entries, self-snoops in the inbound entry's context, 32 eviction entries for back-invalidation;
- sharer filter of 2048 sets by 16 ways in 16 one-port macros, pin table with way reservations and a pin move channel beside each client's request channel, not-recently-used replacement with aging, occupancy counters, retention flags and the reset sweep;
- link layer with three headers per control flit, back-invalidation packing, self-describing data flits, CRC-16, cumulative acknowledgements, credit returns of up to seven credits of one class per sequenced flit, the 64-flit replay buffer with go-back-N, the acknowledgement time-out and the replay limit, and the active, standby and sleep states with their handshake;
- configuration block with the full register map, an error slot per source with first-error log, sticky bits, counts and interrupt, the link counters, and the power manager with tracker group clock gates, residency counters and wake on the fabric port's decode;
- isolation after a bridge-only reset, and the drain of a lost link with error completions.

The duo system testbench (`dv/sys`) joins two bridges through PHY models with 16 caching agents and a home agent per socket, a fabric model and a transaction-level reference model that checks every read against the last written value and one writer or many readers on every state change. A monitor checks in every test that no port of either bridge acts while that bridge is in reset. On the RTL it passes the remote read, RdOwn, Upgrade, writeback, remote snoop, foreign snoop and eviction flows, the design-review cases DR-1 to DR-8 and SR-1 to SR-5, the requirements' corner cases (a snoop crossing an upgrade, an eviction racing a new read, a writeback crossing a snoop, one class out of credits, a CRC replay during sleep entry), five of the six protocol-model counterexamples, random traffic on eight seeds (four with backpressure, one of those write-heavy with dirty writebacks, and one with bit errors), random bursts with idle gaps that take the link into sleep 14 times with bit errors and backpressure, a platform reset and a bridge-only reset in mid-traffic with an access in the first cycle after each, a whole lost flit, the power handshake with corrupted flits, filter retention wake, the register map, and the efficiency, skew, residency and wake measurements.

## Measured results

| figure | requirement | result | measured by |
|---|---|---|---|
| link slot efficiency, saturating 64-byte reads, duo, before the filter fills | at least 85 % | 100.00 % | `make test`, `sys/eff_fresh` |
| link slot efficiency, evicting steady state | at least 85 % | 85.72 % | `make test`, `sys/eff_evicting` |
| link slot efficiency, 24-cycle PHY | at least 85 % | 95.02 % | `make test`, `sys/eff_max_latency` |
| link pair alone, data with one back-invalidation per line | | 85.7 % | `make test`, `link/eff_bi`, `link/eff_bi_l24` |
| execution skew, 16 requesters, 100 reads each | at most 0.02 | 0.0090 | `make test`, `sys/skew_16` |
| execution skew, outbound tracker alone | at most 0.02 | 0.0080 | `make test`, `out_tracker/skew_16` |
| sleep residency at 10 % bursty load | at least 50 % | 75.28 % | `make test`, `sys/pm_residency` |
| tracker clock enables at that load | at most 15 % | 1.60 % (larger bridge) | `make test`, `sys/pm_residency` |
| wake overhead beyond the PHY exit time | at most 8 cycles | 6 cycles, standby and sleep, both sockets | `make test`, `sys/pm_wake` |
| unloaded cross-socket read, 12-cycle PHY, 40-cycle home agent | about 96 cycles (plan) | 133 cycles, filter hit and allocation | `make test`, `sys/lat_read` |
| protocol model, duo 1 and 2 addresses, quad 1 and 2 addresses, eviction meeting a snoop, DR-7 | no violation or deadlock | pass in 8.9 s, 10.9 s, 4.0 s, 168.7 s, 56.3 s and 60.8 s | `make model` |
| tracker pipeline model, inbound and outbound | no violation or deadlock | pass in 0.2 s and 0.1 s | `make model` |
| link ordering, credit conservation, replay limit | proven at small size | bounded proofs at depth 16, 18 and 21 pass | `make formal` |
| outbound CAM uniqueness and wake lists, 4 entries | proven at small size | bounded proof at depth 12 passes | `make formal` |
| link CRC unit, layout at 600 MHz | no negative slack | +173 ps setup (WC), +88 ps hold (BC), no DRC | `make pnr` |
| duo size, Yosys generic cells | about 150,000 cells (plan) | 655,270 cells, 84,977 flops, 73,846 flop-array bits | `make size` |
| unit timing before placement, 600 MHz, WC setup | no negative slack | link transmitter +68.5 ps, link receiver +479.7 ps, outbound tracker -555.2 ps, sharer filter -304.5 ps, inbound tracker -875.0 ps | `make synth` with the unit configs |
| full duo synthesis | cell count and timing | not completed | `make synth` |
| deliberate test bugs (30 in the table) | every one caught, at most two waived | 29 caught, 1 waived | `make mutants` |

`doc/protocol_models.rst`, `doc/formal.rst` and `doc/synthesis.rst` say what each run covers and leaves out.

## Known issues

- The unloaded cross-socket read takes 133 cycles (`sys/lat_read`) against the plan's 86-cycle budget and the 96 cycles the trackers are sized on. One cycle was taken out of the fabric port, and the rest of the path is not yet traced or shortened.
- `make synth` has not completed for the full duo build: a run with the hierarchy kept was still in ABC mapping of the export snoop engine after more than two and a half hours. The generic size is 655,270 cells, 4.4 times the plan's estimate, with the export snoop engine (228,616) and the inbound tracker (180,188) the largest. Mapping does not shrink it.
- Paths that miss 600 MHz before placement, by unit run (ten worst endpoints in `doc/synthesis.rst`): the outbound tracker at -555.2 ps (every failing path starts at a port), the sharer filter at -304.5 ps (client pinned-way check into the grant and the macro address) and the inbound tracker at -875.0 ps (group clock requests, filter and search request ports, entry pick into the CompAck table). The export snoop engine has not been timed. The proposed fixes are in `doc/synthesis.rst`.
- `sys/link_down_drain` (known): after a link falls, the home grants E while the lost peer still holds S from a grant that the drain ended without a filter write. The specification does not yet say what may be expected of lines shared with a lost socket.
- `sys/model_move_bypass` (known) needs three requesting sockets at one inbound tracker and waits for the quad build.
- `out_tracker/skew_16_quantum_64` (known): a rotate quantum of 64 gives a skew of 0.06 to 0.08. The register default is 1.
- Error events: the configuration block takes every error port of every unit in the same cycle, but a unit that can raise two conditions on one port in one cycle still loses the second. Giving each condition its own port is not done.
- Isolation: unmatched home-agent data that arrives while the 4-deep sink queue of the inbound tracker is full is dropped without a CompAck, and TAG_EVICT data while isolated is dropped without one as well (found by reading the RTL, no test).
- The link exports per-cycle counter events that the link testbench checks, but the registers count events that the power manager decodes from the transmitted flits, so the same events are formed twice.
- The quad build (`sfx_quad`) is not built. The link switch loses a response or data message when two links deliver to one unit in the same cycle.
- Formal proofs are bounded, progress of the link is not proven, and the inbound tracker and the filter's pinned-victim rule have no proofs. The quad two-address protocol model leaves out remote writebacks and silent evictions, the DR-7 configuration reaches its case only without RdShared, and an eviction entry that owes a WbCancel after its data was taken is not modelled.
- The completion bound of the specification (3.5 million cycles in the default configuration) is a bound in name only, so the system testbench also uses a 200,000-cycle hang watchdog of its own.
- Mutant m22 is waived with its reason in `dv/mutants/waivers.tsv`. Rows m15 and m19 left the mutant table because their lines are gone, and m31 and m32 were drawn in their place. m31 needs the system testbench (`sys/regs`, which reads the error log after ordinary traffic), so it adds a system build to the mutant run.
