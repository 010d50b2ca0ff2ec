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
| `mutants` | applies each deliberate test bug of `dv/mutants/mutants.tsv` to a copy and runs the test that must catch it, or the eqy or SymbiYosys proof that it is equivalent, then checks that each such proof fails on its planted faults |
| `formal` | SymbiYosys bounded proofs of the link pair (order, credits, replay limit), the outbound tracker's CAM and wake lists at four entries and the fabric port's credit pools, each with a planted fault it must catch, and the link pair's concurrent checker in Verilator |
| `model` | the rumur protocol and pipeline models (outside CI) |
| `soak` | the random system tests of `dv/sys/soak.txt` and `dv/quad/soak.txt`, 200 duo and 100 quad runs of at least 50,000 cycles on new seeds, printing the command of each failing run (outside CI) |
| `coverage` | Verilator line and branch coverage of `rtl/` over every test list of both builds, per unit and for the block, failing below 90 % or on a cover point of the bound checkers that no test hits (outside CI, exclusions with reasons in `dv/coverage_exclusions.txt`) |
| `size` | Yosys generic synthesis of the duo build with the hierarchy kept, and the cells, flops and flop-array bits of each unit (outside CI) |
| `synth`, `pnr` | the OpenROAD flow on ASAP7 (outside CI): `synth` the full duo build, `pnr` every unit config through layout, larger units at the reduced sizes of `doc/synthesis.rst`, timed for setup and hold at WC and BC |

A clean-clone `.ci/run` of commit d513c8e with an empty HOME ran lint, elab, test, formal and mutants in 43 minutes with `JOBS=4` on an 8-core machine with no other heavy job. 367 tests passed and the 1 listed known test failed (`out_tracker/skew_16_quantum_64`), every proof passed with every planted fault caught (the outbound CAM proof in 149 s), and of the 37 mutants 34 were killed by their tests, 2 proved equivalent and 1 waived, with the 4 planted faults of the equivalence proofs caught. An earlier clean-clone run of commit 7d159b1, beside the outbound tracker's layout, took 59 minutes with `JOBS=3` and gave the same results on its 362 tests.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, rumur (Debian package), the OpenROAD flow scripts with the ASAP7 platform in `$FLOW_HOME`.

## Features

Built, wired into the duo top level and exercised at the top level:

- fabric port with per-requester request queues, per-class credits both ways, address decode through the eight-range map in the arrival cycle, and error completion of unmapped or local requests;
- outbound tracker with 64 entries, line CAM, wake lists in arrival order with the allocation bypass for same-cycle retirement and hand-over, rotating-priority arbiter with compensation, rotating picks on its fabric and link ports, two-phase writebacks and the crossing-snoop search with its take registered a cycle ahead, 8 clock-gated groups;
- inbound tracker with 64 request entries, the 40-entry CompAck table, 32 remote snoop entries that answer after their combined response (writeback data taken from the outbound tracker waits there until then), parking behind export snoops and evictions, owner-checked two-phase link writebacks;
- export snoop engine with 16 foreign snoop entries, self-snoops in the inbound entry's context, 32 eviction entries for back-invalidation (an entry that owes a WbCancel is given only to a lookup of its line), each event decoded once at its context;
- sharer filter of 2048 sets by 16 ways in 16 one-port macros, pin table with way reservations and a pin move channel beside each client's request channel, not-recently-used replacement with aging, occupancy counters, retention flags and the reset sweep;
- link layer with three headers per control flit, back-invalidation packing, self-describing data flits, CRC-16, cumulative acknowledgements, credit returns of up to seven credits of one class per sequenced flit, the 64-flit replay buffer with go-back-N, the acknowledgement time-out, the replay limit at both ends (a receiver that keeps asking for a replay it never gets makes the link fatal), a receive time-out that makes the link fatal when no good flit arrives from a far end that has fallen silent, and the active, standby and sleep states with their handshake;
- configuration block with the full register map, one error event per condition (fabric port 2, outbound tracker 6, inbound tracker 6, export snoop engine 5, filter 3, each link 3), first-error log, sticky bits, counts and interrupt, the link counters from the link's own strobes, and the power manager with tracker group clock gates, residency counters, wake on the fabric port's decode, and a link hold while the peer's requests and snoops hold their credits, a CompAck is awaited over the link, an outbound entry is open toward the socket behind the link, or a snoop or eviction entry owes an answer from there;
- isolation after a bridge-only reset, and the drain of a lost link with error completions, after which the home leaves the lost socket out of new snoops. An export snoop or eviction keeps one owed-answer bit per holder socket, so a fallen link ends the wait for that holder alone;
- entry and set counts as parameters of the units and the bridge core (`OUTBOUND_ENTRIES`, `INBOUND_ENTRIES`, `COMPACK_SLOTS`, `REMOTE_SNOOP_ENTRIES`, `FOREIGN_ENTRIES`, `EVICTION_ENTRIES`, `FILTER_SET_COUNT`). The defaults are the only shipped sizes; `filter/small_sets` runs the filter at 16 sets.

The quad build (`sfx_quad`) is built and passes lint and elab. It has three links with a two-beat PHY adapter each, two-cycle flit slots, a link switch that takes RSP and DAT from the three links in rotating order with a hold queue per link, and link power states per link. It passes the 62 tests of its system testbench, described below.

The duo system testbench (`dv/sys`) joins two bridges through PHY models with 16 caching agents and a home agent per socket, a fabric model and a transaction-level reference model that checks every read against the last written value and one writer or many readers on every state change. A monitor checks in every test that no port of either bridge acts while that bridge is in reset, and another times every request against the completion bound of the specification for the run's traffic, with assertions that the testbench agents keep the fair backpressure that the bound assumes. On the RTL it passes the remote read, RdOwn, Upgrade, writeback, remote snoop, foreign snoop and eviction flows, the design-review cases DR-1 to DR-8 and SR-1 to SR-5, the requirements' corner cases (a snoop crossing an upgrade, an eviction racing a new read, a writeback crossing a snoop, one class out of credits, a CRC replay during sleep entry), five of the six protocol-model counterexamples (the sixth, which needs three requesting sockets, runs on the quad bench) and the owed-WbCancel case of the protocol model, random traffic on eight seeds (four with backpressure, one of those write-heavy with dirty writebacks, and one with bit errors), random bursts with idle gaps that take the link into sleep 14 times with bit errors and backpressure, a platform reset and a bridge-only reset of each socket in mid-traffic with an APB access, a fabric credit and a request measured in the first cycles after each, PHY noise wherever the bridge must ignore its receive lanes, a lost link, with the reference model applying the coherence rule of the specification for lines shared across it in every test, a fatal link error from the replay limit with `phy_link_up` still high, a whole lost flit, the power handshake with corrupted flits, filter retention wake, the register map, and the efficiency, skew, residency, wake and latency measurements. Port-rule monitors check the fields of every fabric and link message and the link power handshake against the specification, and the `ports_*` tests reach each rule. Stress tests run reads and drains under one fabric egress credit returned B cycles after each use (`out_data_fair`, `drain_fair`), a writeback crossing a remote snoop queued for the fabric snoop port (`rsnp_wb_cross_m`, `rsnp_wb_cross_o`) a far end failing at its replay limit (`far_fatal`), a far end falling silent with `phy_link_up` high (`far_silent`), a fall of `phy_link_up` with three reads open at the far home (`link_down_drain_log`), the last three also checking that each drained read logs ERR_REMOTE_ERROR after the link's error, reads that a peer home grants with GRANT_ERR on a poisoned snoop answer, which must log nothing at either bridge (`home_poison_log`), and a power-state entry requested while reads are open (`pm_open_reads`, `pm_open_snoops`), which `dv/sys/tb_pm_open_mon.sv` judges at the link ports. The quad bench also drops a beat that arrives with the entry acknowledgement (`pm_entry_beat`).

The quad system testbench (`dv/quad`) joins four `sfx_quad` bridges through six PHY models of 152-bit beats, with the same agents and the one reference model over all four sockets. It has the flows with three remote sharers, two sockets requesting one line in the same cycle, a back-invalidation to three holders racing a read, a writeback crossing a third socket's snoop, one link out of credits, one link asleep while another is busy, two links delivering to one unit in the same cycle, a foreign snoop and a back-invalidation to three holders with one holder's link falling while the others answer late, the move bypass counterexample of the protocol model with three requesting sockets, platform resets with `phy_link_up` raised in the first cycle, kept up through reset or raised as the first beat arrives, a bridge-only reset of each socket in mid-traffic with an APB access, a fabric credit and a request in the first cycles after it and PHY noise on the isolated bridge's receive lanes, random traffic with backpressure, bit errors and resets, and random bursts with long idle gaps in which every link must reach sleep, and the port-rule monitors, stress tests and `ports_*` tests of the duo bench. `dv/quad_idle` brings four bridges up and takes every link into standby and sleep on its own.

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
| link ordering, credit conservation, replay limit | proven at small size | bounded proofs pass: order at depth 14 in 13 s, credit at depth 14 in 8 s, replay limit at depth 21 in 9 s, and the cover task reaches each of its cover points at depth 18 in 13 s; each planted fault is caught; on commit 7d159b1 | `make formal` |
| outbound CAM uniqueness and wake lists, 4 entries | proven at small size | bounded proof at depth 10 passes in 123 s of its 300 s limit beside a layout, planted fault caught, on commit 7d159b1 (186 s on 6b3ac11, 252 s on ef8326d) | `make formal` |
| fabric port credit pools, per class | proven at small size | bounded proof at depth 12 passes in 7 s, planted fault caught, on commit 7d159b1 | `make formal` |
| line and branch coverage of `rtl/` and the cover points of the bound checkers | at least 90 % per unit and for the block, every cover point hit | partial run only: the unit benches and 25 of the duo system tests gave 98.3 % of lines and 97.3 % of branches for the block, every unit above 96 %, with 3 cover points not hit; the quad benches and the other system tests were not run | `make coverage` |
| unit layout at 600 MHz, setup and hold at WC and BC | every net routed, no DRC, no negative slack | pass: CRC tree, beat adapter, power manager (BC hold +1.1 ps on a gated clock output), outbound allocator (WC setup +28.0 ps), configuration block, link transmitter with its 5 replay macros (BC hold +7.4 ps), link receiver (WC setup +78.9 ps, BC hold +13.0 ps), outbound tracker at 8 entries with its 8 group clock gates (WC setup +89.7 ps, BC hold +39.7 ps, on 13eed01, before the drain's offered-request flops); link switch not routed; fabric port not finished; filter, inbound tracker, export snoop engine and quad link not run (`doc/synthesis.rst`) | `make pnr` |
| duo size, Yosys generic cells | about 150,000 cells (plan) | 513,475 cells, 67,950 flops, 41,696 flop-array bits on commit fdae457 (499,547 cells on 663e677, before the pipeline registers of this round) | `make size` |
| full duo synthesis | completes in about an hour on two cores, no negative slack | completes in 3 h 1 min on a shared machine: 573,406 cells, 133,909.5 um², WC setup +12.5 ps with no failing endpoint, BC hold -12.8 ps (698 endpoints, all into macro data pins), on commit f056210, before the pipelining of this round | `make synth` |
| unit timing before placement, 600 MHz, WC setup | no negative slack | every unit passes: inbound tracker +115.8 ps, export snoop engine +98.4 ps, outbound tracker +50.2 ps (+160.1 ps on f056210), sharer filter +57.0 ps, fabric port +296.5 ps, link transmitter +119.5 ps, link receiver +509.0 ps, power manager +280.8 ps, configuration block +277.9 ps, quad link +400.9 ps, link switch with three links +223.5 ps, beat adapter +513.4 ps; hold at BC fails only into macro data pins (commits in `doc/synthesis.rst`) | `make synth` with the unit configs |
| completion bound, every request of every system test | within the specification's bound for the run's traffic | no request past its bound; the longest seen is 11,340 cycles (an upgrade in `sys/snoop_cross_upgrade`, bound 230,584) on commit 4657bb4; a random quad run's bound is about 196 million cycles, so the 200,000-cycle hang watchdog still ends a hung random test first | `make test`, every test of `dv/sys` and `dv/quad` |
| quad build, four bridges, system tests | every test passes | 62 of 62, and `quad_idle` 6 of 6 | `make test`, `quad/*`, `quad_idle/*` |
| random soak, new seeds, 50,000 cycles and more per run | every run passes | 295 of 300 on commit 501058a (200 of 200 duo, 95 of 100 quad) in 2 h 35 min on 3 jobs, seeds from 920001; the 5 quad failures were the testbench fabric holding an agent's answer past B (RR-25), fixed in the fabric model, and their seeds are listed tests | `make soak` |
| deliberate test bugs (37 in the table) | every one caught or proved equivalent, at most two waived | 34 killed by their tests, 2 proved equivalent (m22 with eqy, m41 with a SymbiYosys miter from reset, each failing on its planted faults), 1 waived (m33), no survivor, on commit 7d159b1 | `make mutants` |

`doc/protocol_models.rst`, `doc/formal.rst`, `doc/mutants.rst` and `doc/synthesis.rst` say what each run covers and leaves out.

## Known issues

- Quad: the build has had no synthesis and no `make size`, and no efficiency, latency or power measurement.
- `make pnr` has not passed. Of its 14 unit configs, 8 are laid out at both corners with no negative slack, no DRC and every net routed (`doc/synthesis.rst`, Unit layout). The power manager meets hold at BC by 1.1 ps on a gated clock output, against a miss of 0.6 ps with the same constraint in an earlier run, so that margin depends on placement. The link switch with three links has no routed result: after global routing it missed WC setup by 69.2 ps on 781 endpoints, on forward paths that are combinational by design and run between pins spread around a die set by its 4,916 pins, so it needs registers. The fabric port, whose global routing overflowed around its eight FIFO macros at 40 % utilization, routes globally at 30 % (setup +19.4 ps, no hold violation) and did not finish detailed routing. The sharer filter (50,092 cells with its 16 way macros) has not been laid out, and the inbound tracker (80,102 cells at its smallest sizes), the export snoop engine (123,730) and the quad link (62,130) need sub-unit tops, which are not written, because the outbound tracker at 53,544 cells already takes 17.0 GB of the machine's 24 GB. The outbound tracker's layout is of commit 13eed01. The drain since then keeps one flop per entry for a read request offered to the link, and a layout of that RTL was stopped in detailed routing when the machine ran short of memory beside a clean-clone CI run. Its synthesis at full size (`make synth` with its unit config, 2b92553) meets 600 MHz at WC by 50.2 ps, down from 160.1 ps on f056210.
- Macro hold: the fakeram and fakeregfile Liberty views have one corner, so they ask for 50 ps of hold at BC as at WC, and the macros sit on their own branch of the clock tree, whose BC arrival is 261.2 ps against 175.6 ps at the launching flop. The flow's hold repair fixes them, and the link receiver's config gives that repair a 10 ps margin, because without it three macro address pins came out of routing 1.0 ps short at BC.
- The full duo synthesis (`make synth`) meets 600 MHz at WC before placement on commit f056210 (+12.5 ps), but the RTL since then (unit pipelining, rotating outbound picks, the remote snoop hold, the owed-line compare of the eviction pool, the receiver's replay-request limit, the CompAck link hold, the allocator's retire register, the receive time-out, the outbound and export snoop link holds) has not been through a full run, and of the unit runs only the layouts of `doc/synthesis.rst` cover it. Hold at BC fails by up to 12.8 ps on 698 endpoints, every one into the write data pin of a macro, which is left to hold repair after placement. Two unit flops of constant error code bits (`u_link.err[144]`, the inbound tracker's `err[149]`) are reported unconstrained.
- Size: 573,406 cells after technology mapping (`make synth`, f056210), 3.8 times the plan's estimate of about 150,000, and 513,475 generic cells in the last `make size` (fdae457). The payloads of the inbound request entries, the export snoop contexts and eviction entries and the pin table's slots are still in flops. Each field is read by several ports or written by two sources in one cycle, and 64-row RAMs below 4,096 bits stay in flops in the RAM wrapper, so a move needs wide merged RAMs per reading port, which has not been done.
- The unloaded cross-socket read with the link starting in standby takes 128 cycles (`sys/lat_read`), 31 of them the PHY exit. With the link active it takes 96 cycles (`sys/lat_read_active`), which is the figure the trackers are sized on, against the plan's 86-cycle budget. The link slot efficiency at a 24-cycle PHY fell from 100.00 % to 96.82 % with the inbound tracker's registered inputs, because the CompAck table's entries live a few cycles longer.
- The receive time-out relies on platform rules that no test checks at the ports: an exit ends within 4,096 cycles or `phy_link_up` falls, and the sockets leave a platform reset within 128 cycles of each other (Sfax-SCB interface specification, PHY parallel interface and Reset). An exit begun before the entry acknowledgement is tested only on the duo link bench (`link/pm_ack_skew_*`), because the system and quad PHY models never skew that acknowledgement, and no proof covers the receiver's time-out.
- The drain bound of a lost link, Tdrain, counts a round of the fabric response pick for every request ahead on the line: 11,447 + 2,306 D cycles at B = 32 with only the outbound tracker sending, and 30,907 + 9,026 D with every source of the fabric port busy. It lies far above what the tests reach (`out_tracker/fair_drain` 5,474 cycles against 41,425, `out_tracker/fair_drain_deep` 16,211 against 57,567), so they would not see a drain several times slower, and it is derived by hand with no proof or model. `out_tracker/fair_drain` moved from 1,968 to 5,474 cycles with the remote snoop hold change, and the cause was not traced.
- Link power entry: the port-rule monitors judge the handshake rules only in their own tests, because pm_credits (a side asks for entry with a credit of the link not returned), pm_withdraw, pm_hold (a sequenced flit while its LCTL_PM_REQ is out) and pm_resend still fire in some flow and random tests (`quad/upgrade_sharers`, `quad/random_power_600009`, `quad/random_power_600010`, `quad/rd_own_sharers_drop_low` and `ports_pm_race` of both benches). Each pm_credits case read so far is a REQ or SNP credit that the inbound side owes the peer. pm_withdraw may be stricter than the specification for an LCTL_PM_NAK already on its way when the peer withdrew. These were not traced. The link hold for an outbound request starts when it takes its entry, so in the few cycles between its acceptance at the fabric port and its allocation a link can still agree to an entry: `dv/sys/tb_pm_open_mon.sv`, which opens a request at its acceptance, counts 17 acknowledgements and 15 requests 0 to 9 cycles after an acceptance in five quad tests, and judges only the `pm_open_*` tests. The request's wake then starts the exit after the entry.
- The completion bound of the specification under fair backpressure alone is 16.9 million cycles on duo and 464 million on quad at full load, because pool waits nest. It is checked for every request of the system tests against the traffic of each run, but for the random tests it lies far above what they reach, and the 200,000-cycle hang watchdog ends a hung random test first. On quad it is too loose to see a starved read, so `quad/out_data_fair` checks a bound of its own. The derivation is by hand and has no proof or model behind it.
- `out_tracker/skew_16_quantum_64` (known): a rotate quantum of 64 gives a skew of 0.1236. The register default is 1.
- Formal proofs are bounded. The link order proof at depth 14 does not reach the first data delivery or duplicates from overlapping replays, which the link pair's Verilator run checks instead; the fabric port credit proof at depth 12 returns credits of the two-slot request queues only; the fabric egress pools have no concurrent twin in a bound checker; the inbound tracker's CAM and a wake-list proof of more than two waiters are not written; progress of the link is not proven. The outbound CAM proof took 123 s of its 300 s limit on commit 7d159b1 beside a layout, 186 s on 6b3ac11, 252 s on ef8326d, 164 s on 4a2c8c9 and 212 s on 8336c88 (19 s on 606ce0b), and one earlier run beside tests and layouts at a load average of about 15 ran out its 300 s, because its harness holds the six rotating pick pointers and the remote snoop hold state, so it needs a smaller harness or depth before the tracker grows again. It ties the remote snoop's hand-over to an immediate send, so the hold path is outside it, and the receiver's replay-request limit and its receive time-out lie beyond the depth of the link proofs.
- `make coverage` is outside CI and has not run in full: a partial run left three cover points of the bound checkers never hit (a committed responder backing out of power entry, a replay starting during power entry, and the quad same-line requests from two sockets in one cycle, whose quad tests were not in that run).
- Protocol models: quad remote writebacks and silent evictions are checked together only with RdShared alone, four reads and one store (`quad-2addr-wb-evict`), `quad-2addr` leaves out RdShared, and `quad-2addr-evict` stops after four reads, each to fit the five-minute limit. `quad-3addr-held` has one eviction entry and RdOwn only, and the fabric's writeback credits are not modelled. `quad-2addr-wb` took 272 s of the 300 s limit on a loaded machine. The model's remote snoop answers after its combined response, as the RTL now does, and the case where the broadcast returns dirty data while a writeback's data is held is exercised only by the inbound unit bench.
- The random soak (`make soak`, 200 duo and 100 quad runs) ran on commit 501058a, before the fixes of this round, and has not run on the RTL of this round. Its five failing quad seeds were the testbench fabric fault of RR-25 and are listed tests now.
- Mutants: m33 stays waived, because it changes only the order in which the inbound tracker's two filter requesters are served. The m41 proof is a SymbiYosys miter and not eqy, because eqy's partitions do not start from reset and the fault is a reset value (`doc/mutants.rst`). m01, m06, m12, m15 and m19 left the table when their lines were rewritten, after each had been killed, and were not brought back, so their faults have no row.
- Outbound tracker bench: a fatal link error clears every crossing snoop's data still owed over the link, as the specification's drain requires, and the specification gives no bound from a take to its data, so a tracker that never sent one take's data would pass the tests with a death. Only the tests without a death (`wb_cross_heavy` and the other crossing tests) catch that fault.
- By reasoning: the inbound tracker matches link data and WbCancel to a waiting entry without checking the sending socket, so a late beat from a lost socket could land in an entry already reused for another socket (no test reaches it); the remote snoop order monitor of `rsnp_wb_cross_*` assumes no bit errors and runs only in those tests.
