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
| `rtl/` | the bridge (`sfx_duo` and `sfx_quad` tops, `sfx_bridge` core, one module per file), file lists `sfx_duo.f`, `sfx_quad.f`, `sfx_chk.f` and `sfx_quad_chk.f` (bound checkers in `rtl/chk/`), `sfx_macros.f` (simulation models of the ASAP7 macros in `rtl/macros/`) |
| `dv/` | unit testbenches, the duo and quad system testbenches `dv/sys` and `dv/quad`, the Murphi models `dv/model`, SymbiYosys proofs `dv/formal`, deliberate test bugs `dv/mutants`, the test runner |
| `doc/` | specification, design review, protocol models, formal proofs, synthesis |
| `syn/` | OpenROAD flow configuration, constraints, elaboration checks |
| `include/` | `sfx_scb_regs.h`, the register map for software |

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make lint elab test formal mutants
```

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the duo and quad builds, waivers with reasons in `rtl/lint/verilator.vlt` |
| `elab` | Yosys reads each build with the hierarchy kept, as the flow does, checks every module for undriven and multiply driven nets, then flattens and fails on a latch, combinational loop, undriven or multiply driven net |
| `test` | builds every testbench under `dv/` with Verilator (assertions on, random initial state) and runs its `tests.txt` on fixed seeds |
| `mutants` | applies each deliberate test bug of `dv/mutants/mutants.tsv` to a copy and runs the test that must catch it |
| `formal` | SymbiYosys bounded proofs of the link pair (order, credits, replay limit), the outbound tracker's CAM and wake lists at four entries and the fabric port's credit pools, each with a planted fault it must catch, and the link pair's concurrent checker in Verilator |
| `model` | the rumur protocol and pipeline models (outside CI) |
| `soak` | the random system tests of `dv/sys/soak.txt` and `dv/quad/soak.txt`, 200 duo and 100 quad runs of at least 50,000 cycles on new seeds, printing the command of each failing run (outside CI) |
| `coverage` | Verilator line and branch coverage of `rtl/` over every test list of both builds, per unit and for the block, failing below 90 % or on a cover point of the bound checkers that no test hits (outside CI, exclusions with reasons in `dv/coverage_exclusions.txt`) |
| `size` | Yosys generic synthesis of the duo build with the hierarchy kept, and the cells, flops and flop-array bits of each unit (outside CI) |
| `synth`, `pnr` | the OpenROAD flow on ASAP7 (outside CI) |

A full `.ci/run` (lint and elab on both builds, test and mutants, 275 tests passing with 1 listed known) took 35 minutes on an 8-core machine that other jobs shared for part of the run.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, rumur (Debian package), the OpenROAD flow scripts with the ASAP7 platform in `$FLOW_HOME`.

## Features

Built, wired into the duo top level and exercised at the top level:

- fabric port with per-requester request queues, per-class credits both ways, address decode through the eight-range map in the arrival cycle, and error completion of unmapped or local requests;
- outbound tracker with 64 entries, line CAM, wake lists in arrival order with the allocation bypass for same-cycle retirement and hand-over, rotating-priority arbiter with compensation, two-phase writebacks and the crossing-snoop search with its take registered a cycle ahead, 8 clock-gated groups;
- inbound tracker with 64 request entries, the 40-entry CompAck table, 32 remote snoop entries, parking behind export snoops and evictions, owner-checked two-phase link writebacks;
- export snoop engine with 16 foreign snoop entries, self-snoops in the inbound entry's context, 32 eviction entries for back-invalidation, each event decoded once at its context;
- sharer filter of 2048 sets by 16 ways in 16 one-port macros, pin table with way reservations and a pin move channel beside each client's request channel, not-recently-used replacement with aging, occupancy counters, retention flags and the reset sweep;
- link layer with three headers per control flit, back-invalidation packing, self-describing data flits, CRC-16, cumulative acknowledgements, credit returns of up to seven credits of one class per sequenced flit, the 64-flit replay buffer with go-back-N, the acknowledgement time-out and the replay limit, and the active, standby and sleep states with their handshake;
- configuration block with the full register map, one error event per condition (fabric port 2, outbound tracker 5, inbound tracker 6, export snoop engine 5, filter 3, each link 3), first-error log, sticky bits, counts and interrupt, the link counters from the link's own strobes, and the power manager with tracker group clock gates, residency counters and wake on the fabric port's decode;
- isolation after a bridge-only reset, and the drain of a lost link with error completions, after which the home leaves the lost socket out of new snoops. An export snoop or eviction keeps one owed-answer bit per holder socket, so a fallen link ends the wait for that holder alone;
- entry and set counts as parameters of the units and the bridge core (`OUTBOUND_ENTRIES`, `INBOUND_ENTRIES`, `COMPACK_SLOTS`, `REMOTE_SNOOP_ENTRIES`, `FOREIGN_ENTRIES`, `EVICTION_ENTRIES`, `FILTER_SET_COUNT`). The defaults are the only shipped sizes; `filter/small_sets` runs the filter at 16 sets.

The quad build (`sfx_quad`) is built and passes lint and elab. It has three links with a two-beat PHY adapter each, two-cycle flit slots, a link switch that takes RSP and DAT from the three links in rotating order with a hold queue per link, and link power states per link. It passes the 39 tests of its system testbench, described below.

The duo system testbench (`dv/sys`) joins two bridges through PHY models with 16 caching agents and a home agent per socket, a fabric model and a transaction-level reference model that checks every read against the last written value and one writer or many readers on every state change. A monitor checks in every test that no port of either bridge acts while that bridge is in reset. On the RTL it passes the remote read, RdOwn, Upgrade, writeback, remote snoop, foreign snoop and eviction flows, the design-review cases DR-1 to DR-8 and SR-1 to SR-5, the requirements' corner cases (a snoop crossing an upgrade, an eviction racing a new read, a writeback crossing a snoop, one class out of credits, a CRC replay during sleep entry), five of the six protocol-model counterexamples (the sixth, which needs three requesting sockets, runs on the quad bench), random traffic on eight seeds (four with backpressure, one of those write-heavy with dirty writebacks, and one with bit errors), random bursts with idle gaps that take the link into sleep 14 times with bit errors and backpressure, a platform reset and a bridge-only reset of each socket in mid-traffic with an APB access, a fabric credit and a request measured in the first cycles after each, PHY noise wherever the bridge must ignore its receive lanes, a lost link, with the reference model applying the coherence rule of the specification for lines shared across it in every test, a whole lost flit, the power handshake with corrupted flits, filter retention wake, the register map, and the efficiency, skew, residency, wake and latency measurements.

The quad system testbench (`dv/quad`) joins four `sfx_quad` bridges through six PHY models of 152-bit beats, with the same agents and the one reference model over all four sockets. It has the flows with three remote sharers, two sockets requesting one line in the same cycle, a back-invalidation to three holders racing a read, a writeback crossing a third socket's snoop, one link out of credits, one link asleep while another is busy, two links delivering to one unit in the same cycle, a foreign snoop and a back-invalidation to three holders with one holder's link falling while the others answer late, the move bypass counterexample of the protocol model with three requesting sockets, platform resets with `phy_link_up` raised in the first cycle, kept up through reset or raised as the first beat arrives, random traffic with backpressure, bit errors and resets, and random bursts with long idle gaps in which every link must reach sleep. `dv/quad_idle` brings four bridges up and takes every link into standby and sleep on its own.

## Measured results

| figure | requirement | result | measured by |
|---|---|---|---|
| link slot efficiency, saturating 64-byte reads, duo, before the filter fills | at least 85 % | 100.00 % | `make test`, `sys/eff_fresh` |
| link slot efficiency, evicting steady state | at least 85 % | 85.72 % | `make test`, `sys/eff_evicting` |
| link slot efficiency, 24-cycle PHY | at least 85 % | 100.00 % | `make test`, `sys/eff_max_latency` |
| link pair alone, data with one back-invalidation per line | | 85.7 % | `make test`, `link/eff_bi`, `link/eff_bi_l24` |
| execution skew, 16 requesters, 100 reads each | at most 0.02 | 0.0090 | `make test`, `sys/skew_16` |
| execution skew, outbound tracker alone | at most 0.02 | 0.0080 | `make test`, `out_tracker/skew_16` |
| sleep residency at 10 % bursty load | at least 50 % | 75.37 % | `make test`, `sys/pm_residency` |
| tracker clock enables at that load | at most 15 % | 1.58 % (larger bridge) | `make test`, `sys/pm_residency` |
| wake overhead beyond the PHY exit time | at most 8 cycles | 6 cycles, standby and sleep, both sockets | `make test`, `sys/pm_wake` |
| unloaded cross-socket read, 12-cycle PHY, 40-cycle home agent, link in standby at the start | about 96 cycles (plan) | 127 cycles, filter hit and allocation (31 of them the PHY exit) | `make test`, `sys/lat_read` |
| the same read with the link kept active | about 96 cycles (plan) | 96 cycles, filter hit and allocation | `make test`, `sys/lat_read_active` |
| protocol model, duo 1 and 2 addresses, quad 1 and 2 addresses, quad 2 addresses with silent evictions, with remote writebacks, and with both under a read and store limit, eviction meeting a snoop, DR-7 | no violation or deadlock | pass in 16.0 s, 4.8 s, 5.5 s, 11.5 s, 197.4 s, 225.8 s, 101.1 s, 36.1 s and 148.8 s | `make model` |
| tracker pipeline model, inbound and outbound | no violation or deadlock | pass | `make model` |
| link ordering, credit conservation, replay limit | proven at small size | bounded proofs pass: order at depth 14 in 51 s, credit at depth 14 in 39 s, replay limit at depth 21 in 38 s, and the cover task reaches each of its cover points at depth 18; each planted fault is caught; on commit 606ce0b | `make formal` |
| outbound CAM uniqueness and wake lists, 4 entries | proven at small size | bounded proof at depth 10 passes in 19 s, planted fault caught, on commit 606ce0b | `make formal` |
| fabric port credit pools, per class | proven at small size | bounded proof at depth 12 passes in 14 s, planted fault caught, on commit 606ce0b | `make formal` |
| line and branch coverage of `rtl/`, unit benches and the duo system bench | at least 90 % per unit and for the block | block 98.5 % of lines and 97.7 % of branches, every unit above 95 %, on commit a9e5129 (the RTL before this round of changes); the quad benches were not included | `make coverage` |
| link CRC unit, layout at 600 MHz | no negative slack | +173 ps setup (WC), +88 ps hold (BC), no DRC | `make pnr` |
| duo size, Yosys generic cells | about 150,000 cells (plan) | 499,547 cells, 67,009 flops, 41,693 flop-array bits on commit 663e677 (536,279 cells on 8071941) | `make size` |
| full duo synthesis | completes in about an hour on two cores, no negative slack | completes in 74 minutes: 662,204 cells, 142,673.5 um², 16 filter macros and 21 register files; WC setup -768.1 ps (10,514 failing endpoints), BC hold -1.9 ps (99), on commit 68c8b08 | `make synth` |
| unit timing before placement, 600 MHz, WC setup | no negative slack | link transmitter +119.5 ps, link receiver +370.0 ps, outbound tracker +160.1 ps, sharer filter +95.0 ps (before the pin record RAM), inbound tracker -51.6 ps, export snoop engine -108.2 ps (commits in `doc/synthesis.rst`) | `make synth` with the unit configs |
| quad build, four bridges, system tests | every test passes | 39 of 39, with `quad_idle` 6 of 6 | `make test`, `quad/*`, `quad_idle/*` |
| random soak, new seeds, 50,000 cycles and more per run | every run passes | a partial run on commit 663e677 was stopped after about 25 minutes to free the machine, so it gives no pass count. It printed 7 failing duo runs and 11 failing quad runs: one duo receive fault (Design review, RR-18), 3 quad runs of a link power fault (RR-20, fixed since), and 14 runs of the RAM row check at the first clock edge (RR-19). Each failing seed is a listed test | `make soak` |
| deliberate test bugs (30 in the table) | every one caught, at most two waived | 29 caught, 1 waived | `make mutants` |

`doc/protocol_models.rst`, `doc/formal.rst` and `doc/synthesis.rst` say what each run covers and leaves out.

## Known issues

- Quad: the build has had no bridge-only reset test, no synthesis, and no efficiency, latency or power measurement. The power manager's per-link hold count has no bound assertion, so an accounting slip would show only as a link that never sleeps.
- The full duo synthesis (`make synth`, commit 68c8b08) misses 600 MHz: -768.1 ps at WC before placement, 10,514 failing endpoints, 662,204 cells against the plan's estimate of about 150,000. No full run has timed the RTL since. A run on an unchanged copy of f19cead was stopped by the machine's out-of-memory handling during technology mapping after 1 h 54 min, while many test builds shared the machine. The unit runs (`doc/synthesis.rst`, Timing of each unit) still fail in the inbound tracker (-51.6 ps, input ports into the entry flops and the remote snoop entries to `link_rsp_data`) and the export snoop engine (-108.2 ps, `filter.rsp_pin` into the contexts). The sharer filter's pin record RAM has not been timed. Hold before placement fails by up to 2.0 ps from the registered link data into the data buffer macro pins, which hold repair after placement is expected to fix.
- Size: 499,547 generic cells (`make size`, commit 663e677), 3.3 times the plan's estimate. The inbound request entries and the export snoop contexts are still in flops, and the inbound request entry file `rtl/sfx_in_req_entries.sv` has grown to about 890 lines and should be split.
- The unloaded cross-socket read with the link starting in standby takes 127 cycles (`sys/lat_read`), 31 of them the PHY exit. With the link active it takes 96 cycles (`sys/lat_read_active`), which is the figure the trackers are sized on, against the plan's 86-cycle budget.
- The reference model treats a link lost only through a fall of `phy_link_up`. A fatal error from the replay limit alone is not applied to the model, and the quad reference model relaxes a lost line for any connected reader, which is looser than the specification's word local.
- `out_tracker/skew_16_quantum_64` (known): a rotate quantum of 64 gives a skew of 0.06 to 0.08. The register default is 1.
- `make formal` fails: the link order proof (depth 16) ran past its 300 s limit on a loaded machine after the receive queue change (commit 5ce0d0c), where it had passed before. It has not been run again on a quiet machine. Formal proofs are bounded, progress of the link is not proven, and the inbound tracker and the filter's pinned-victim rule have no proofs. The outbound CAM proof at four entries took 129 s to 184 s on a loaded machine against the 300 s limit of `dv/formal/run.sh`. Formal proofs and coverage are not yet part of CI, and the test plan's cover points are not yet written.
- Protocol models: quad remote writebacks and silent evictions are checked together only with RdShared alone, four reads and one store (`quad-2addr-wb-evict`), and `quad-2addr` leaves out RdShared to fit the five-minute limit. The DR-7 configuration reaches its case only without RdShared. `quad-2addr-wb` took 226 s of the 300 s limit on a loaded machine. Found by reasoning and not checked: an eviction entry that holds its dirty data while it waits for an owed WbCancel, whose cancel waits at the home agent behind a proxy read whose self-snoop needs a free eviction entry, could deadlock if every eviction entry is held in this way.
- The completion bound of the specification (3.5 million cycles in the default duo configuration) is a bound in name only, so the system testbenches also use a 200,000-cycle hang watchdog of their own.
- Mutant m33 is waived with its reason in `dv/mutants/waivers.tsv`. Rows m01, m06, m12, m22 (waived before), m27 and m28 left the table because their lines are gone, and m33 to m38 were drawn in their place. m25, m32 and m38 follow lines that were rewritten with the same operator at the same place. m31 needs the system testbench (`sys/regs`), so it adds a system build to the mutant run.
