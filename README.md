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
     |   64 entries    |     | 64 + 32 CompAck |    |   16 snoops     |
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
| `formal` | SymbiYosys proofs of the link (outside CI) |
| `model` | the rumur protocol and pipeline models (outside CI) |
| `synth`, `pnr` | the OpenROAD flow on ASAP7 (outside CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, rumur (Debian package), the OpenROAD flow scripts with the ASAP7 platform in `$FLOW_HOME`.

## Features

Built and exercised by the unit testbenches:

- fabric port with per-requester request queues, per-class credits both ways, address decode through the eight-range map and error completion of unmapped or local requests;
- outbound tracker with 64 entries, line CAM, wake lists in arrival order with the allocation bypass for same-cycle retirement and hand-over, rotating-priority arbiter with compensation, two-phase writebacks and the crossing-snoop search, 8 clock-gated groups;
- inbound tracker with 64 request entries, the 32-entry CompAck table, 32 remote snoop entries, parking behind export snoops and evictions, owner-checked two-phase link writebacks;
- export snoop engine with 16 foreign snoop entries, self-snoops in the inbound entry's context, 32 eviction entries for back-invalidation;
- sharer filter of 2048 sets by 16 ways in 16 one-port macros, pin table with way reservations, not-recently-used replacement with aging, occupancy counters, retention flags and the reset sweep;
- link layer with three headers per control flit, back-invalidation packing, self-describing data flits, CRC-16, cumulative acknowledgements, credit returns of up to seven credits of one class per sequenced flit, the 64-flit replay buffer with go-back-N and the replay limit, and the active, standby and sleep states with their handshake;
- configuration block with the APB register map, first-error log and interrupt, and the power manager with tracker group clock gates and wake on the fabric port's decode.

The duo system testbench (`dv/sys`) joins two bridges through PHY models with 16 caching agents and a home agent per socket, a fabric model and a transaction-level reference model that checks every read against the last written value and one writer or many readers on every state change. On the RTL it passes the remote read, RdOwn, Upgrade and writeback flows, a snoop of a remote owner, error completion of unmapped requests, a 16-requester burst on one line, the DR-1 and DR-6 cases, the stale filter tag case, the two-phase link writeback, a snoop crossing an upgrade, an eviction racing a new read, and the execution skew measurement. The random, bit-error, reset and efficiency tests and the remaining design-review cases still fail and are listed below.

## Measured results

| figure | requirement | result | measured by |
|---|---|---|---|
| link slot efficiency, saturating 64-byte reads, duo, before the filter fills | at least 85 % | 66.7 % (missed) | `make test`, `sys/eff_fresh` |
| link slot efficiency, evicting steady state | at least 85 % | 66.7 % (missed) | `make test`, `sys/eff_evicting` |
| link slot efficiency, 24-cycle PHY | at least 85 % | 66.7 % (missed) | `make test`, `sys/eff_max_latency` |
| link pair alone, data with one back-invalidation per line | | 85.7 % | `make test`, `link/eff_bi`, `link/eff_bi_l24` |
| link pair alone, saturated data | | 100 % of 20,000 slots | `make test`, `link/saturation` |
| execution skew, 16 requesters, 100 reads each | at most 0.02 | 0.0091 | `make test`, `sys/skew_16` |
| execution skew, outbound tracker alone | at most 0.02 | 0.0070 | `make test`, `out_tracker/skew_16` |
| sleep residency at 10 % bursty load | at least 50 % | 76.3 % on the link pair alone; not measured on the system | `make test`, `link/pm_residency_bursty` |
| tracker clock enables at that load | at most 15 % | not measured | |
| wake overhead beyond the PHY exit time | at most 8 cycles | 5 cycles on the link pair with the power manager's decode | `make test`, `link/pm_wake_fabric` |
| protocol model, duo 1 and 2 addresses, quad 1 and 2 addresses | no violation or deadlock | pass in 7.8 s, 2.6 s, 2.6 s and 171 s | `make model` |
| tracker pipeline model, inbound and outbound | no violation or deadlock | pass in 0.2 s and 0.1 s | `make model` |
| link ordering, credit conservation, replay limit | proven at small size | bounded proofs at depth 16, 18 and 21 pass | `make formal` |
| link CRC unit, layout at 600 MHz | no negative slack | +173 ps setup (WC), +88 ps hold (BC), no DRC | `make pnr` |
| full duo synthesis | cell count and timing | not completed | `make synth` |
| deliberate test bugs (30 drawn) | every one caught, at most two waived | 26 caught, 1 waived, 3 survive | `make mutants` |

`doc/protocol_models.rst`, `doc/formal.rst` and `doc/synthesis.rst` say what each run covers and leaves out.

## Known issues

- Link slot efficiency on the system is 66.7 %, below the 85 % target. In the data direction every line is followed by a credit flit. The link transmitter sends a credit flit only when no data is ready, so the data supply (the inbound tracker's path from the home agent to the link) is the suspect; it is not yet traced. The link pair alone reaches 85.7 % with back-invalidations.
- System tests failing on the RTL (listed as known in `dv/sys/tests.txt`): `dr2_pin_inflight`, `dr7_evict_stress` and `evict_vs_wb` stop on the export snoop checker `a_fab_req_hold` (a stalled fabric request changes); `class_out_of_credit`, `random_bit_errors`, `platform_reset_traffic`, `random_mix_101` and `random_mix_202` stop on the inbound tracker checker `a_link_rsp_hold`; `dr8_wb_cross_snoop` and `random_mix_303` hang after the fabric port drops a WbGo-related data beat for an inbound writeback entry (ERR_NO_ENTRY).
- Deadlock found by reasoning, not fixed: a self-snoop looks the filter up only when an eviction entry is free, so 32 evictions waiting for WbGo of lines held by proxy reads can block each other.
- Race found by a directed test, not fixed: the pin release of a stale writeback writes back the filter entry it read and can undo a concurrent foreign snoop's write (`inbound/wb_stale_release_race`, known).
- A rotate quantum of 64 gives a skew of 0.06 to 0.08 (`out_tracker/skew_16_quantum_64`, known). The register default is 1.
- Sleep residency, tracker clock enables and wake overhead are not yet measured at system level (`sys/pm_residency`, `sys/pm_wake`, `sys/replay_sleep_entry` and `sys/pm_handshake_crc` are not written).
- A reset of one bridge alone: the bridge comes up isolated, but the fabric side of that reset is not modelled and `sys/reset_bridge_alone` is not written.
- The quad build (`sfx_quad`) is not built. The link switch loses a response or data message when two links deliver to one unit in the same cycle.
- `make synth` does not finish: the full duo gives about 591,000 generic gates before mapping, four times the estimate, and no duo timing exists. The sharer filter alone shows -170 ps before placement on two unbuffered high-fanout nets.
- Formal proofs are bounded, progress of the link is not proven, and the CAM uniqueness proof of the outbound tracker does not run at 64 entries (the tracker needs an entry-count parameter).
- The quad two-address protocol model leaves out remote writebacks and silent evictions, and no model configuration reaches the DR-7 case or a foreign snoop meeting an eviction. The counterexample tests `sys/model_*` named in `doc/protocol_models.rst` are not written.
- The link has no acknowledgement time-out, so a whole dropped last flit with nothing sequenced behind it is not resent (found by reasoning). At 3.3 % bit errors per flit the replay limit was hit after a wake in 3 of about 40 seeds (`pm_random`); the tests stay at 2 %.
- The completion bound of the specification (3.5 million cycles in the default configuration) is a bound in name only, so the system testbench also uses a 200,000-cycle hang watchdog of its own.
- Latencies above budget: the link adds the PHY latency plus 6 cycles (budget 16 in total at a 12-cycle PHY), and the outbound path from the fabric to the link takes 6 cycles (budget 4).
- LINK_DATA_FIRST, LINK_SLOTS and LINK_REPLAYED are not built and answer with PSLVERR.
- `sfx_export_snoop.sv` and `sfx_in_tracker.sv` are over 600 lines of logic. Error ports report one event per cycle, so a second event in the same cycle is lost.
- Mutants m20, m23 (export snoop engine) and m30 (link switch) survive every test tried and need new tests (`dv/mutants/survivors.tsv`). Mutant m22 is waived with its reason in `dv/mutants/waivers.tsv`.
- CI takes about 15 minutes for lint, elab and test and about 15 more for the mutants on 8 cores, above the ten-minute aim, mostly for the system testbench's Verilator build.
