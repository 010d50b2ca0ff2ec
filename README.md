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

A clean-clone `.ci/run` of commit 4657bb4 ran lint, elab and test in 46 minutes on an 8-core machine shared with synthesis runs. Its test step failed only on quad tests of a testbench change that is not in this tree; the quad list was then run again on the tree as it is (38 passed, 1 listed known), `make formal` in about 9 minutes and `make mutants` separately. The duo system tests passed in that run, with `sys/model_owed_cancel_held` and `out_tracker/skew_16_quantum_64` listed known.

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

The quad build (`sfx_quad`) is built and passes lint and elab. It has three links with a two-beat PHY adapter each, two-cycle flit slots, a link switch that takes RSP and DAT from the three links in rotating order with a hold queue per link, and link power states per link. It passes 38 of the 39 tests of its system testbench, described below, and the other is a listed testbench fault.

The duo system testbench (`dv/sys`) joins two bridges through PHY models with 16 caching agents and a home agent per socket, a fabric model and a transaction-level reference model that checks every read against the last written value and one writer or many readers on every state change. A monitor checks in every test that no port of either bridge acts while that bridge is in reset, and another times every request against the completion bound of the specification for the run's traffic, with assertions that the testbench agents keep the fair backpressure that the bound assumes. On the RTL it passes the remote read, RdOwn, Upgrade, writeback, remote snoop, foreign snoop and eviction flows, the design-review cases DR-1 to DR-8 and SR-1 to SR-5, the requirements' corner cases (a snoop crossing an upgrade, an eviction racing a new read, a writeback crossing a snoop, one class out of credits, a CRC replay during sleep entry), five of the six protocol-model counterexamples (the sixth, which needs three requesting sockets, runs on the quad bench) and the owed-WbCancel case of the protocol model, which is listed known, random traffic on eight seeds (four with backpressure, one of those write-heavy with dirty writebacks, and one with bit errors), random bursts with idle gaps that take the link into sleep 14 times with bit errors and backpressure, a platform reset and a bridge-only reset of each socket in mid-traffic with an APB access, a fabric credit and a request measured in the first cycles after each, PHY noise wherever the bridge must ignore its receive lanes, a lost link, with the reference model applying the coherence rule of the specification for lines shared across it in every test, a fatal link error from the replay limit with `phy_link_up` still high, a whole lost flit, the power handshake with corrupted flits, filter retention wake, the register map, and the efficiency, skew, residency, wake and latency measurements.

The quad system testbench (`dv/quad`) joins four `sfx_quad` bridges through six PHY models of 152-bit beats, with the same agents and the one reference model over all four sockets. It has the flows with three remote sharers, two sockets requesting one line in the same cycle, a back-invalidation to three holders racing a read, a writeback crossing a third socket's snoop, one link out of credits, one link asleep while another is busy, two links delivering to one unit in the same cycle, a foreign snoop and a back-invalidation to three holders with one holder's link falling while the others answer late, the move bypass counterexample of the protocol model with three requesting sockets, platform resets with `phy_link_up` raised in the first cycle, kept up through reset or raised as the first beat arrives, random traffic with backpressure, bit errors and resets, and random bursts with long idle gaps in which every link must reach sleep. `dv/quad_idle` brings four bridges up and takes every link into standby and sleep on its own.

## Measured results

| figure | requirement | result | measured by |
|---|---|---|---|
| link slot efficiency, saturating 64-byte reads, duo, before the filter fills | at least 85 % | 100.00 % | `make test`, `sys/eff_fresh` |
| link slot efficiency, evicting steady state | at least 85 % | 85.71 % | `make test`, `sys/eff_evicting` |
| link slot efficiency, 24-cycle PHY | at least 85 % | 96.82 % (100.00 % before the inbound tracker's registered inputs) | `make test`, `sys/eff_max_latency` |
| link pair alone, data with one back-invalidation per line | | 85.7 % | `make test`, `link/eff_bi`, `link/eff_bi_l24` |
| execution skew, 16 requesters, 100 reads each | at most 0.02 | 0.0090 | `make test`, `sys/skew_16` |
| execution skew, outbound tracker alone | at most 0.02 | 0.0080 | `make test`, `out_tracker/skew_16` |
| sleep residency at 10 % bursty load | at least 50 % | 75.37 % | `make test`, `sys/pm_residency` |
| tracker clock enables at that load | at most 15 % | 1.66 % (larger bridge) | `make test`, `sys/pm_residency` |
| wake overhead beyond the PHY exit time | at most 8 cycles | 7 cycles, standby and sleep, both sockets | `make test`, `sys/pm_wake` |
| unloaded cross-socket read, 12-cycle PHY, 40-cycle home agent, link in standby at the start | about 96 cycles (plan) | 128 cycles, filter hit and allocation (31 of them the PHY exit) | `make test`, `sys/lat_read` |
| the same read with the link kept active | about 96 cycles (plan) | 96 cycles, filter hit and allocation | `make test`, `sys/lat_read_active` |
| protocol model, duo 1 and 2 addresses, quad 1 and 2 addresses, quad 2 addresses with silent evictions (four reads), with remote writebacks, and with both under a read and store limit, eviction meeting a snoop, DR-7, quad 3 addresses with every eviction entry held for an owed WbCancel | no violation or deadlock | pass in 14.6 s, 8.2 s, 8.7 s, 21.8 s, 41.5 s, 272.2 s, 137.3 s, 44.5 s, 84.5 s and 44.2 s, on a machine at a load of 10 to 25; the owed-cancel configuration without the specification's rule reports the deadlock, as it must | `make model` |
| tracker pipeline model, inbound and outbound | no violation or deadlock | pass | `make model` |
| link ordering, credit conservation, replay limit | proven at small size | bounded proofs pass: order at depth 14 in 51 s, credit at depth 14 in 39 s, replay limit at depth 21 in 38 s, and the cover task reaches each of its cover points at depth 18; each planted fault is caught; on commit 606ce0b | `make formal` |
| outbound CAM uniqueness and wake lists, 4 entries | proven at small size | bounded proof at depth 10 passes in 19 s, planted fault caught, on commit 606ce0b | `make formal` |
| fabric port credit pools, per class | proven at small size | bounded proof at depth 12 passes in 14 s, planted fault caught, on commit 606ce0b | `make formal` |
| line and branch coverage of `rtl/` and the cover points of the bound checkers | at least 90 % per unit and for the block, every cover point hit | partial run only: the unit benches and 25 of the duo system tests gave 98.3 % of lines and 97.3 % of branches for the block, every unit above 96 %, with 3 cover points not hit; the quad benches and the other system tests were not run | `make coverage` |
| link CRC unit, layout at 600 MHz | no negative slack | +173 ps setup (WC), +88 ps hold (BC), no DRC | `make pnr` |
| duo size, Yosys generic cells | about 150,000 cells (plan) | 513,475 cells, 67,950 flops, 41,696 flop-array bits on commit fdae457 (499,547 cells on 663e677, before the pipeline registers of this round) | `make size` |
| full duo synthesis | completes in about an hour on two cores, no negative slack | completes in 3 h 1 min on a shared machine: 573,406 cells, 133,909.5 um², WC setup +12.5 ps with no failing endpoint, BC hold -12.8 ps (698 endpoints, all into macro data pins), on commit f056210, before the pipelining of this round | `make synth` |
| unit timing before placement, 600 MHz, WC setup | no negative slack | every unit passes: inbound tracker +115.8 ps, export snoop engine +98.4 ps, outbound tracker +160.1 ps, sharer filter +57.0 ps, fabric port +296.5 ps, link transmitter +119.5 ps, link receiver +509.0 ps, power manager +280.8 ps, configuration block +277.9 ps, quad link +400.9 ps, link switch with three links +223.5 ps, beat adapter +513.4 ps; hold at BC fails only into macro data pins (commits in `doc/synthesis.rst`) | `make synth` with the unit configs |
| completion bound, every request of every system test | within the specification's bound for the run's traffic | no request past its bound; the longest seen is 11,340 cycles (an upgrade in `sys/snoop_cross_upgrade`, bound 230,584) on commit 4657bb4; a random quad run's bound is about 196 million cycles, so the 200,000-cycle hang watchdog still ends a hung random test first | `make test`, every test of `dv/sys` and `dv/quad` |
| quad build, four bridges, system tests | every test passes | 38 of 39, with 1 listed known (`quad/random_mix_600023`, a testbench fault, RR-25), and `quad_idle` 6 of 6 | `make test`, `quad/*`, `quad_idle/*` |
| random soak, new seeds, 50,000 cycles and more per run | every run passes | partial: 19 of the 300 runs of a soak on commit f056210 finished before it was stopped after 43 minutes on 3 jobs of a loaded machine (14 duo, 5 quad); 18 passed and one failed on a testbench fault of `sys/platform_reset_traffic` that is fixed and listed | `make soak` |
| deliberate test bugs (30 in the table) | every one caught, at most two waived | 28 caught or waived (m33 waived), 2 listed survivors (m41 and m42, drawn this round) that need a stronger test, on commit a8fd487 | `make mutants` |

`doc/protocol_models.rst`, `doc/formal.rst` and `doc/synthesis.rst` say what each run covers and leaves out.

## Known issues

- Quad: A quad bridge-only reset test with noise on the receive lanes of the isolated bridge was written, but with its changes to the quad testbench, `quad/xsnp_three_holders_fall`, `quad/bi_three_holders_fall`, `quad/random_reset` and four other quad tests wrote data to memory after a lost link that matched neither the last written value nor memory, on the RTL before this round as well as after it. The cause was not found, so that test and those changes are not in this tree, and the quad build still has no bridge-only reset test. The build has had no synthesis and no `make size`, and no efficiency, latency or power measurement. The power manager's per-link hold count has no bound assertion, so an accounting slip would show only as a link that never sleeps.
- The full duo synthesis (`make synth`) meets 600 MHz at WC before placement on commit f056210 (+12.5 ps), but the pipelined RTL of this round has not been through a full run, only through the unit runs. Hold at BC fails by up to 12.8 ps on 698 endpoints, every one into the write data pin of a macro (the fabric port's FIFOs from `fab_dat_in` and `fab_snp_in`, the export snoop data buffer, the pin record RAM), which is left to hold repair after placement. Two unit flops of constant error code bits (`u_link.err[144]`, the inbound tracker's `err[149]`) are reported unconstrained.
- Size: 573,406 cells after technology mapping (`make synth`, f056210), 3.8 times the plan's estimate of about 150,000, and 513,475 generic cells in the last `make size` (fdae457), up from 499,547 with the pipeline registers of this round. The payloads of the inbound request entries, the export snoop contexts and eviction entries and the pin table's slots are still in flops. Each field is read by several ports or written by two sources in one cycle, and 64-row RAMs below 4,096 bits stay in flops in the RAM wrapper, so a move needs wide merged RAMs per reading port, which has not been done.
- The unloaded cross-socket read with the link starting in standby takes 128 cycles (`sys/lat_read`), 31 of them the PHY exit. With the link active it takes 96 cycles (`sys/lat_read_active`), which is the figure the trackers are sized on, against the plan's 86-cycle budget. The link slot efficiency at a 24-cycle PHY fell from 100.00 % to 96.82 % with the inbound tracker's registered inputs, because the CompAck table's entries live a few cycles longer.
- The eviction entry that owes a WbCancel (Design review, RR-21): the specification now allows such an entry only to a lookup of its own line, and the protocol model with that rule passes, but the RTL still gives the entry to a lookup of any line, so every eviction entry can end up held and a proxy read can deadlock. `sys/model_owed_cancel_held` (known) shows the RTL taking such an entry for another line.
- A replay-limit error is seen at the far end only through its own acknowledgement time-out, and a far end with no unacknowledged flit has no rule that makes it time out, so its requests toward the failed link could wait for good (Design review, RR-24). Found by reasoning; no test reaches it.
- The completion bound of the specification under fair backpressure alone is 16.9 million cycles on duo and 464 million on quad at full load, because pool waits nest. It is checked for every request of the system tests against the traffic of each run, but for the random tests it lies far above what they reach, and the 200,000-cycle hang watchdog ends a hung random test first. The derivation is by hand and has no proof or model behind it.
- `quad/random_mix_600023` (known): the testbench fabric kept the writeback data of one agent from the bridge longer than the fairness bound B, because the agents' answers share one queue per class with home-agent traffic (Design review, RR-25). `quad/random_mix_drop_low` failed the same way on the RTL before this round and passes on this one. The fix moves every later message of both benches and is not applied.
- `out_tracker/skew_16_quantum_64` (known): a rotate quantum of 64 gives a skew of 0.06 to 0.08. The register default is 1.
- Formal proofs are bounded. The link order proof at depth 14 does not reach the first data delivery or duplicates from overlapping replays, which the link pair's Verilator run checks instead; the fabric port credit proof at depth 12 returns credits of the two-slot request queues only; the fabric egress pools have no concurrent twin in a bound checker; the inbound tracker's CAM and a wake-list proof of more than two waiters are not written; progress of the link is not proven.
- `make coverage` is outside CI and has not run in full: a partial run left three cover points of the bound checkers never hit (a committed responder backing out of power entry, a replay starting during power entry, and the quad same-line requests from two sockets in one cycle, whose quad tests were not in that run).
- Protocol models: quad remote writebacks and silent evictions are checked together only with RdShared alone, four reads and one store (`quad-2addr-wb-evict`), `quad-2addr` leaves out RdShared, and `quad-2addr-evict` stops after four reads, each to fit the five-minute limit. `quad-3addr-held` has one eviction entry and RdOwn only, and the fabric's writeback credits are not modelled. `quad-2addr-wb` took 272 s of the 300 s limit on a loaded machine.
- The random soak (`make soak`) has not run at its full size: 19 of 300 runs finished on commit f056210, none on the RTL of this round.
- Mutants: rows m17, m29, m31 and m35 left the table because the timing work removed their lines, and m39 to m42 were drawn in their place. m41 and m42 survive their tests and are listed with their reasons in `dv/mutants/survivors.tsv`; m33 stays waived in `dv/mutants/waivers.tsv`. m42 needs a system test with a link fall, which adds a system build to the mutant run.
