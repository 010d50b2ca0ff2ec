Design review
=============

The architecture was reviewed before any design work by working concrete cases
through it, and reviewed a second time before the RTL was written. Every
finding below was shown with a failing case and has been fixed in the
architecture and in the interface specification. DR rows come from the first
review and SR rows from the second. RR rows come from later readings of the
RTL, its documents and its test lists, and from the random soak. The status
column says where a fix is still missing.

The covering tests are those of ``make test`` unless another target is named.
Their status is that of the last run of ``make test``, ``make model``, ``make formal`` and ``make synth``. A failing test stays listed as a known issue in its ``tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - DR-1
     - A request for a line reaches allocation in the cycle its owner retires,
       parks behind the retired entry and is lost, woken for another line, or
       joined by a second owner.
     - critical
     - The allocation stage sees the retirements and hand-overs that its CAM
       result misses. With an empty wake list the request becomes the owner,
       otherwise it joins the new owner's tail.
     - ``sys/dr1_retire_same_cycle``, ``sys/dr1_retire_cycle_before``,
       ``out_tracker/bypass_*``, the Murphi pipeline model (``make model``)
     - pass: ``out_tracker/bypass_*``, ``inbound/bypass_*``, ``sys/dr1_*``, pipeline model
   * - DR-2
     - A filter hit did not pin its way, so a miss in the same set could evict
       a line whose grant was in flight and leave two owners.
     - critical
     - Every line in flight at the home bridge pins its way until its filter
       write. Victims come from unpinned ways, and a self-snoop that finds all
       ways pinned waits.
     - ``sys/dr2_pin_inflight``, ``filter/pin_*``, the Murphi protocol model
       with two lines in one set (``make model``)
     - pass: ``filter/pin_*``, ``sys/dr2_pin_inflight``, protocol model
   * - DR-3
     - A credit returned in an idle flit that a bit error corrupted was lost
       for good, which blocked sleep entry and in the end the snoops.
     - major
     - Credits ride only in sequenced flits and are replayed with them. A
       credit flit is sent when credits are owed and nothing else is ready.
     - ``link/credit_bit_errors``, ``sys/random_bit_errors``, the
       credit-conservation proof (``make formal``)
     - pass: ``link/credit_bit_errors``, ``sys/random_bit_errors``, ``link_credit`` proof to depth 18
   * - DR-4
     - The sleep-entry acknowledgement arrived with a bad CRC after the peer
       had slept, and the replay it needed ended in a fatal link error.
     - major
     - The replay buffer drains before entry. Handshake flits are unsequenced,
       resent until answered and never replayed, abort is allowed only before
       a side commits, and the PHY's two-sided entry is the commit point.
     - ``sys/pm_handshake_crc``, ``sys/replay_sleep_entry``
     - pass: ``link/pm_handshake_crc``, ``link/replay_sleep_entry``, ``sys/pm_handshake_crc``, ``sys/replay_sleep_entry``
   * - DR-5
     - After a reset of the home bridge alone, a local RdOwn was granted from
       memory while a remote socket held the line in M, and proxy reads left
       lines locked in the home agent.
     - critical
     - A reset qualifier tells a platform reset from a bridge-only reset. After
       a bridge-only reset the bridge is isolated until a platform reset, and a
       peer that loses its link drains its entries with errors.
     - ``sys/reset_bridge_alone``, ``sys/link_down_drain``
     - pass: ``cfg/isolation``, ``sys/reset_bridge_alone``; fails: ``sys/link_down_drain`` (listed)
   * - DR-6
     - One cache's writeback cleared the presence of its whole socket while
       another cache there still shared the line, so a later local write was
       not snooped and a stale value was read.
     - critical
     - A SnpShared to the owning socket writes the data to memory and leaves
       the socket a sharer. An owner socket holds the line in one cache, and a
       writeback from a socket not recorded as owner is stale.
     - ``sys/dr6_owner_writeback``, the owner invariant in the Murphi protocol
       model (``make model``)
     - pass: ``sys/dr6_owner_writeback``, ``inbound/dr6_owner_writeback``, owner invariant in the protocol model
   * - DR-7
     - A self-snoop holding the only snoop credit waited for an eviction entry,
       whose writeback waited for a line that the home agent held for a local
       RdOwn, whose snoop of the bridge needed that credit.
     - critical
     - A self-snoop runs in its inbound entry's context and uses no snoop
       credit or snoop entry. Foreign snoops keep their own 16 entries.
     - ``sys/dr7_evict_stress``, the Murphi deadlock check with one entry of
       each kind (``make model``)
     - pass: ``sys/dr7_evict_stress``; ``make model`` configuration duo-dr7
       (one eviction entry, one snoop entry) reaches the case
   * - DR-8
     - A remote writeback reached the home while a SnpInv to the same owner
       was in flight, so both went ahead and the home agent got data for an
       abandoned writeback.
     - major
     - A remote request or writeback whose line has an export snoop or
       eviction in progress parks behind it and checks the filter again when
       woken.
     - ``sys/dr8_wb_cross_snoop``
     - pass: ``inbound/dr8_wb_cross_snoop``, ``sys/dr8_wb_cross_snoop``
   * - DR-9
     - Once the filter is full every read evicts a line, and with one snoop
       response per cache and 16 eviction entries the read stream fell far
       below the link rate.
     - critical
     - The fabric returns one combined snoop response. There are 32 eviction
       and 32 remote snoop entries, and the budgets count one
       back-invalidation per read.
     - ``sys/eff_evicting``
     - pass: ``sys/eff_evicting`` at 85.72 %
   * - DR-10
     - A REQ credit was held until the requester's CompAck came back, so 62 of
       64 credits were busy at full rate and a longer PHY latency throttled the
       link.
     - major
     - The inbound entry frees itself and its credit once the data has left,
       and a CompAck table holds the rest of the transaction (32 entries,
       40 since RR-8).
     - ``sys/eff_max_latency``
     - pass: ``sys/eff_max_latency`` at 97.83 %
   * - DR-11
     - Counting header slots as payload let any busy link reach the 85 %
       efficiency target, while real data slots gave 75 %.
     - major
     - Useful slots are data flits sent for the first time. Data flits carry
       their own tag and state, and back-invalidation headers are packed three
       to a flit.
     - ``sys/eff_fresh``, ``sys/eff_evicting``
     - pass: ``sys/eff_fresh`` at 99.99 %, ``link/eff_bi`` at 85.7 %; fails:
       ``sys/eff_evicting`` at 84.62 % (listed)
   * - DR-12
     - The RAM list left out about 55 kbit of arrays (pseudo-LRU, snoop and
       eviction buffers, receive queues), about 100,000 cells in flops.
     - minor
     - Replacement uses a not-recently-used bit in each filter entry, the snoop
       and eviction buffers map to register-file macros, and the estimate is
       about 150,000 cells.
     - ``make synth`` (macro list and cell count)
     - ``make size`` gives 655,270 generic cells with 73,846 flop-array
       bits, 4.4 times the estimate; ``make synth`` did not complete
   * - SR-1
     - An evicted line's tag stays in its way's RAM until the new line's
       filter write, so a new read of the evicted line could hit the old tag,
       and two lines ended up in one way with an exported line unrecorded.
     - critical
     - The pin table stores the reserving line's tag. A lookup ignores a RAM
       match in a way reserved for another line and treats the line as a
       miss, or waits when an eviction of it is active.
     - ``sys/filter_stale_tag``, ``filter/stale_tag``
     - pass: ``sys/filter_stale_tag``, ``filter/stale_tag``
   * - SR-2
     - An eviction could pick a line whose writeback had arrived but not yet
       been checked, after which the writeback was judged stale and its
       completion overtook the back-invalidation, losing the only dirty copy.
     - critical
     - The writeback's filter check reports the line as under eviction, or the
       export search finds the eviction, and the writeback parks until the
       eviction is released. It is judged only after the back-invalidation has
       taken the data from its buffer.
     - ``sys/evict_vs_wb``
     - pass: ``inbound/evict_before_wb``, ``sys/evict_vs_wb``
   * - SR-3
     - Writeback data sent over the link right behind its request had no
       inbound entry to land in, because the home allocates one request per
       cycle and the requester cannot know the entry.
     - critical
     - The link writeback is two-phase. The home answers LREQ_WB with
       LRSP_WB_PULL naming its inbound entry, and the data flits or
       LRSP_WB_CANCEL follow, then LRSP_WB_COMP.
     - ``sys/wb_pull``
     - pass: ``sys/wb_pull``
   * - SR-4
     - A reset of the bridge alone left the grants of its CompAck table, its
       accepted snoops and its local reads unanswered for ever, and the agents
       kept stale credit counts.
     - critical
     - On a bridge-only reset the socket's agents end every open transaction
       with the bridge, release the locked lines and reset their credit
       counts, and the bridge comes up isolated.
     - ``sys/reset_bridge_alone``
     - pass
   * - SR-5
     - One credit return per flit cannot return the three credits that each
       evicting read costs in the data direction, so efficiency would settle
       near 67 %.
     - major
     - A trailer returns up to 7 credits of one VC in every sequenced flit.
     - ``sys/eff_evicting``
     - pass: ``link/eff_bi``, ``sys/eff_evicting`` at 85.72 %
   * - RR-1
     - A self-snoop looked the filter up only when an eviction entry was free,
       so 32 evictions waiting for WbGo of lines held by proxy reads could
       block each other.
     - critical
     - A self-snoop with no free eviction entry checks the filter instead, so
       a hit or an eviction of its own line goes ahead. An eviction whose data
       a snoop took frees its entry and keeps only the WbCancel it owes.
     - ``sys/dr7_evict_stress``, ``inbound/snoop_after_victim_write``,
       ``make model`` configurations duo-dr7 and duo-evsnoop
     - pass; the models reach the case only without RdShared, and the entry
       that owes a WbCancel is not modelled
   * - RR-2
     - The pin release of a stale writeback wrote back the filter entry it had
       read and could undo a concurrent foreign snoop's write.
     - major
     - A stale or cancelled writeback drops its pin with a move to the release
       slot, which writes nothing.
     - ``inbound/wb_stale_release_race``, ``inbound/wb_cancel``
     - pass
   * - RR-3
     - A whole sequenced flit lost with nothing sequenced behind it was never
       resent, because the receiver saw no bad CRC and no gap.
     - major
     - The transmitter replays from the oldest unacknowledged flit after an
       acknowledgement time-out of 112 cycles, counted toward the replay limit.
     - ``link/drop_last``, ``link/drop_last_l24``, ``link/drop_last_pm``,
       ``sys/lost_last_flit``
     - pass: ``link/drop_last*``
   * - RR-4
     - Every go-back-N pass charged each flit it resent, so after a wake a flit
       deep in a full window reached the replay limit at 3.3 % bit errors.
     - major
     - Only a replay that starts at the oldest unacknowledged flit counts, and
       the count clears when an acknowledgement frees that flit.
     - ``link/pm_random_3p3``, ``link/pm_random_3p3_l24``
     - pass
   * - RR-5
     - Error ports carried one event per cycle, so a second error in the same
       cycle was lost.
     - major
     - Every error condition of every unit has its own element of the unit's
       error port (fabric port 2, outbound tracker 6, inbound tracker 6,
       export snoop engine 5, filter 3, each link 3). The sticky bits and
       counts take every event of a cycle, the first-error log keeps one.
     - ``cfg/simultaneous_errors``, ``cfg/one_source_errors``,
       ``cfg/count_saturation``
     - pass
   * - RR-6
     - The fabric ingress FIFO counted the read in flight but not the pop of
       the same cycle, so it passed two beats in three cycles and the home
       socket's data reached the link at two thirds of the link rate.
     - major
     - The FIFO's output stage has three slots.
     - ``sys/eff_fresh``, ``sys/eff_evicting``, ``sys/eff_max_latency``
     - pass
   * - RR-7
     - The unloaded cross-socket read takes 133 cycles at a 12-cycle PHY and a
       40-cycle home agent, against the budget of about 96.
     - major
     - Partly fixed. The path is traced stage by stage in the synthesis
       notes (Read latency). Empty fabric FIFOs and link queues pass a message
       straight through. The measured read starts with the link in standby,
       which costs a 31-cycle PHY exit, and takes 99 cycles without it.
     - ``sys/lat_read``
     - 130 cycles for a filter hit and for an allocation (listed)
   * - RR-8
     - At the largest PHY latency a CompAck table entry lives about 81 cycles
       (4 to read the data out, 30 to R, 12 at R, 30 back, 5 to write and
       retire), so 32 entries carry 0.40 lines per cycle, below the 0.43 that
       the link moves.
     - major
     - The CompAck table has 40 entries and the pin table 120 slots.
     - ``sys/eff_max_latency``, ``sys/model_compack_before_move``
     - see ``sys/eff_max_latency``
   * - RR-9
     - The inbound tracker moved a pin into the CompAck table and wrote the
       filter through one client port, so the move took an array cycle from
       the lookups and the efficiency settled near 80 %.
     - major
     - Pin moves have their own channel beside each client's request channel,
       and the filter takes one move and one array access per cycle.
     - ``sys/eff_fresh``, ``sys/eff_evicting``
     - pass
   * - RR-10
     - Two pins can hold one valid filter entry (a writeback check and a
       foreign snoop). Both wrote it invalid, so the way's valid count went
       below zero.
     - major
     - A filter write updates the remembered occupancy of every other pin of
       the same set and way.
     - ``sys/random_writeback``
     - pass
   * - RR-11
     - The filter's client interfaces had two drivers, which Yosys resolved to
       zero in synthesis, so the full synthesis dropped the 16 filter macros.
     - critical
     - Only the filter drives the client interfaces.
     - ``make synth`` macro list
     - 16 x fakeram7_2048x39 in the second full run (see the synthesis notes)
   * - RR-12
     - In quad a response or data message was lost when two links delivered
       to one unit in the same cycle.
     - critical
     - Each unit takes RSP and DAT from the links in rotating order, and a
       waiting message stays in its link's hold queue, whose credit returns
       only when the unit takes it.
     - ``link_switch/*``, ``link_rx_hold/*``, ``quad/two_links_same_cycle``
     - pass
   * - RR-13
     - While isolated, unmatched home data arriving with the inbound sink
       queue full, or tagged for an eviction, was dropped without a CompAck.
     - major
     - The data waits at the fabric port until the sink queue has room, and
       eviction-tagged data goes to the sink as well.
     - ``inbound/isolated_sink_full``, ``inbound/isolated_evict_data``
     - pass
   * - RR-14
     - Quad: an export snoop or eviction waits for three holders and the link
       of one falls. The entry cleared its whole pending count, answered the
       home agent before the two live holders, and a late live answer then
       ended the next snoop or eviction that took the entry.
     - critical
     - Each context and eviction entry keeps one owed-answer bit per holder
       socket. A fallen link clears and poisons its own bit, an answer is
       taken only from a socket whose bit is set, and the entry frees with
       nothing owed. The bound checker asserts that no answer comes from a
       socket that owes none.
     - ``quad/xsnp_three_holders_fall``, ``quad/bi_three_holders_fall``
     - pass
   * - RR-15
     - A link falls while the inbound data queue toward it is full. The data
       flit at the head of the queue waited for the dead link for good, its
       entry never freed and every later data job stalled behind it.
     - critical
     - A data flit for a lost socket is dropped at the head of the queue and
       counts as sent, so the entry moves to the CompAck table, which sends
       the CompAck to the home agent and frees. A checker bound says an entry
       waiting on a dead link frees within 1024 cycles.
     - ``inbound/link_down_dat_full``, ``sys/link_down_send_full``,
       ``sys/reset_bridge_alone_101`` (a soak seed that met the same fault
       after the peer's bridge-only reset)
     - pass
   * - RR-16
     - ``make elab`` flattened the design before its checks, so a net with a
       driver in each of two modules (the filter client ports of RR-11) passed.
     - major
     - Elaboration keeps the hierarchy as the flow does and runs the undriven
       and multiply driven checks on every module before it flattens. A copy
       with a planted second driver on an interface signal fails with the net
       named.
     - ``make elab``
     - pass
   * - RR-17
     - The specification did not say what the bridge does with PHY beats while
       ``phy_link_up`` is low or in the first cycle after a reset, so the quad
       testbench held ``phy_link_up`` low for 4 cycles. Nor did it allow a
       fall of ``phy_link_up`` to cut a quad flit after its first beat.
     - minor
     - The PHY parallel interface section gives both rules. Both testbenches
       drive noise while the lanes must be ignored and raise ``phy_link_up``
       as early as the rule allows.
     - ``sys/reset_bridge_alone_0``, ``quad/reset_first_cycle``,
       ``quad/reset_first_cycle_up``, ``quad/random_reset_late_up``
     - pass
   * - RR-18
     - With ``phy_link_up`` raised a few cycles after reset, a noise beat with a
       good CRC that arrived while the link was still down sat in the
       receiver's input register and was taken as a flit once the link came
       up, so the DAT credits owed to the peer exceeded the pool (random soak,
       duo seed 500023).
     - critical
     - The receiver registers a beat only if the link is enabled in the cycle
       it arrives.
     - ``sys/random_mix_500023``
     - pass
   * - RR-19
     - The RAM row check of every ``sfx_ram_1r1w`` fired at the first clock
       edge, where the flops behind the enables still hold random initial
       values, and the pin record RAM read a row in the cycle it was committed
       and relied on the forward (random soak, nine seeds on new
       ``+verilator+seed`` values).
     - minor
     - The row check starts at the second edge, and the pin table leaves out
       the record read of a row committed in the same cycle, which the
       forward supplies.
     - ``sys/random_mix_500002`` and the other soak seeds in the two
       ``tests.txt`` files, ``filter/pin_record_race``
     - pass
   * - RR-20
     - Quad: a REQ and a SNP from one peer socket taken in the same cycle added
       one to the power manager's hold count of that link, while their two
       credit returns each took one off. The count wrapped below zero, so no
       link asked for standby or sleep again after random traffic.
     - major
     - The power manager counts the REQ and the SNP on their own, as it
       already did for the credit returns.
     - ``quad/random_power``, ``quad/random_power_drop_low`` and their soak
       seeds
     - pass

   * - RR-21
     - An eviction entry freed while it still owes a WbCancel for line A is
       taken by the eviction of another line B, holds B's dirty data and sends
       no WbReq until the cancel is taken. When every eviction entry is held
       this way, the proxy read that holds A at the home agent finds no free
       entry for its own victim, so the home agent never takes the cancel
       (protocol model ``quad-3addr-held``).
     - critical
     - An entry that owes a WbCancel for line A counts as free only for a
       lookup of A (Sfax-SCB interface specification, Eviction). The
       eviction pool reports free entries that owe nothing apart from those
       that owe a cancel, with the owed line. A self-snoop of the owed line
       may look up without room and keeps that entry for its victim.
     - ``quad-3addr-held`` and its copy without the rule, which must deadlock
       (``make model``), ``sys/model_owed_cancel_held`` (the home's WB
       credits held, no read of the set may complete before the cancel is
       taken), the export snoop checker's owed-line assertion
     - pass
   * - RR-22
     - The completion bound of the specification counted each wait for a
       shared entry pool as one round and a quad flit slot as one cycle, so it
       was not a worst case of its own assumptions, and no test checked it.
     - major
     - The bound counts pool waits in rounds of entry lifetimes, states its
       traffic terms, and is checked for every request of both system
       testbenches against the footprint of each run.
     - the completion bound monitor in every test of ``dv/sys`` and
       ``dv/quad``
     - pass, except the testbench fault of RR-25
   * - RR-23
     - The testbench home agent returned the bridge's request credit only
       when it started a request, could run out of contexts, and let a
       self-snoop wait behind a foreign snoop without a credit, so the
       agents broke the fair backpressure that the completion bound assumes.
       The reference model did not apply the lost-link rule to a replay-limit
       error with ``phy_link_up`` high, and on quad relaxed a lost line for
       any reader.
     - major
     - The agents return the credit at queueing and take a self-snoop first,
       fair-backpressure assertions check them, and the reference model
       applies the lost-link rule as written.
     - ``sys/replay_limit_fatal``, ``quad/xsnp_three_holders_fall``,
       ``quad/bi_three_holders_fall``, every system test
     - pass
   * - RR-24
     - A replay-limit error is seen at the far end only through its own
       acknowledgement time-out. A far end with no unacknowledged flit has no
       rule that makes it time out, so its requests toward the failed link
       could wait for good (found by reasoning). A far end that receives
       nothing at all, because the PHY loses every flit toward it whole while
       ``phy_link_up`` stays high, awaits no replay either, and a read toward
       it stayed open to the end of the run (found by a test at the ports).
     - major
     - A receiver that awaits a replay counts the replay requests it sends,
       and every good flit restarts the count. When the time-out expires
       after REPLAY_LIMIT + 1 requests, the link becomes fatal with
       ERR_REPLAY_LIMIT. A receive time-out covers the rest: with no good
       flit for (REPLAY_LIMIT + 2) x 128 cycles while the link is up,
       enabled and outside standby, sleep and their entry and exit, the link
       becomes fatal with the same error, within (REPLAY_LIMIT + 2) x 128 +
       L + 16 cycles of the far end's error (Sfax-SCB interface
       specification, Sequence numbers, acknowledgements and replay).
     - ``link/replay_await_limit``, ``link/replay_await_limit_l3``,
       ``link/replay_await_quiet``, ``link/far_silent*``,
       ``link/far_link_fall*``, ``sys/far_fatal``, ``quad/far_fatal``,
       ``sys/far_silent``, ``quad/far_silent``
     - pass
   * - RR-25
     - Quad: the testbench fabric kept combined snoop answers and writeback
       data from the bridge longer than the fairness bound, because the
       agents' answers share one queue per class with home-agent traffic.
     - minor
     - The agents' answers and the combined snoop answers have their own
       RSP and DAT queues toward the bridge, offered ahead of home-agent
       traffic. The two queues carry lines of different homes, so no line's
       order changes, and a line's beats are not split.
     - ``quad/random_mix_600023``, ``quad/random_mix_drop_low``,
       ``quad/random_reset_late_up``, the quad soak seeds 920215, 920236,
       920246, 920277 and 920295
     - pass
   * - RR-26
     - Timing at 600 MHz before placement: the filter response pins of the
       export snoop engine reached the 80 context flops (-108.2 ps), the
       inbound tracker's input messages and the filter move grant reached its
       entry flops and clock requests (-51.6 ps), the fabric request reached
       the request queues and the power manager's wake (-296.7 ps and -209.7
       ps in the last full run), and the pin record RAM read enable waited
       for the move check (-9.0 ps).
     - major
     - Each input message, the filter responses and the decoded fabric request
       are registered before they are used, the inbound ports are picked a
       cycle ahead, and the record read enable compares pins.
     - the unit runs of ``doc/synthesis.rst``, ``sys/lat_read_active``,
       ``sys/pm_wake``, ``sys/eff_*``
     - see ``doc/synthesis.rst``

   * - RR-27
     - A remote snoop whose first outbound search found a writeback holding
       the line's data took it, and the outbound link engine sent it to the
       home at once while the snoop's fabric broadcast was still queued for
       the SNP port. The home granted the line again, and the late broadcast
       took a new dirty copy, which was dropped, or left a sharer beside a
       new owner.
     - critical
     - The first search takes the data and marks the writeback stale, but
       the outbound entry holds it. After the combined response the snoop
       entry releases it with the state of the broadcast's answer, or drops
       it when the broadcast returned dirty data of its own.
     - ``sys/rsnp_wb_cross_m``, ``sys/rsnp_wb_cross_o``,
       ``quad/rsnp_wb_cross_m``, ``quad/rsnp_wb_cross_o``,
       ``inbound/snoop_holds_wb_data``, ``out_tracker/wb_snoop_hold``,
       ``out_tracker/wb_snoop_hold_units``
     - pass
   * - RR-28
     - The outbound tracker's fabric data and fabric response ports picked the
       lowest-numbered waiting entry. Allocation refills low entries first,
       so under one egress credit returned B cycles after each use a higher
       entry waited as long as the load lasted, and reads drained at a link
       loss waited behind new error completions far past Tdrain.
     - major
     - All six picks of the outbound tracker (fabric data, fabric response,
       link request, link response, link data, retirement) rotate from a
       registered pointer. A checker assertion fails when a pick passes over
       a waiting entry a whole round.
     - ``sys/out_data_fair``, ``sys/drain_fair``, ``quad/out_data_fair``,
       ``quad/drain_fair``, ``out_tracker/fair_data``,
       ``out_tracker/fair_drain``, ``out_tracker/fair_drain_deep``
     - pass. A read parked on a wake list at a link loss still waits up to a
       round of the response pick for each request ahead of it, which
       Tdrain counts.
   * - RR-29
     - Quad testbench: the platform reset lowered ``rst_n`` and
       ``phy_link_up`` with blocking assignments at a clock edge, so the
       lost-link monitor could see every link fall with its bridge out of
       reset. It told the reference model that every link was lost, and the
       model then rejected correct data after a lost link.
     - major
     - The reset and the link fall are driven with nonblocking assignments,
       and the link rise after isolation at the falling edge. A testbench
       fault, not an RTL one.
     - ``quad/xsnp_three_holders_fall``, ``quad/bi_three_holders_fall``,
       ``quad/reset_first_cycle``, ``quad/reset_bridge_alone_0`` to ``_3``
     - pass
   * - RR-30
     - Message fields against the specification: SnpData, WbData and
       WbCancel carried a nonzero home_tag, LRSP_ERR_COMP carried poison 0
       and the entry's src_tag, LRSP_SNP_S carried state 0, and
       LCTL_REPLAY_REQ for sequence number 0 carried payload 0x80.
     - minor
     - Each field is set as the message formats say. The testbench's port
       rule monitors check the fields of every fabric and link message.
     - ``sys/ports_home_tag``, ``sys/ports_err_comp``,
       ``sys/ports_snoop_shared``, ``sys/ports_replay_wrap``,
       ``inbound/snoop_shared_state``, ``link/replay_request_zero``
     - pass
   * - RR-31
     - Link power states: the duo link asked for entry while an inbound entry
       held the peer's REQ credit or waited for its CompAck; a committed
       responder confirmed a withdrawal with LCTL_PM_NAK of the entered
       state; one waiting handshake flit slot let an answer replace a
       withdrawal or a due resend; a replay awaited at an entry was asked for
       again after the exit; and the duo ``phy_tx_valid`` stayed high in the
       cycle ``phy_link_up`` fell during an entry.
     - major
     - The peer's REQ and SNP messages are counted per link in both builds.
       A withdrawal is confirmed with LCTL_PM_NAK(PM_ACTIVE). The answer and
       the own request or withdrawal have their own slots. The receiver keeps
       and starts no replay from the entry until the exit. ``phy_tx_valid``
       is gated with ``phy_link_up``.
     - ``sys/ports_entry_credits``, ``sys/ports_withdraw_nak``,
       ``sys/ports_pm_race``, ``quad/ports_pm_race``,
       ``sys/ports_replay_entry``, ``quad/ports_replay_entry``,
       ``sys/ports_link_fall_entry``, ``link/pm_*``
     - pass, but the handshake rules of the port-rule monitors still fire
       in some flow and random tests, see the README
   * - RR-32
     - The receive time-out ran through a PHY exit that the far end started
       before this end saw its entry acknowledgement. Such an end goes from
       its commit straight to the exit, so its count was never held, and on
       the duo link bench at ``REPLAY_LIMIT`` = 0 it went fatal 13 cycles
       after a 256-cycle sleep exit, or during a 1,500-cycle exit at the
       default limit. The specification also left open a far end whose PHY
       is lost in standby or sleep, which left an exit at this end unfinished,
       and two ends that leave a platform reset far apart with
       ``phy_link_up`` high.
     - major
     - A committed end that sees ``phy_wake`` counts that cycle as its entry,
       so the count stays at zero to the end of the exit. The PHY rules bound
       the entry acknowledgement skew and the exit time (4,096 cycles, or
       ``phy_link_up`` falls), and the sockets leave a platform reset within
       128 cycles of each other.
     - ``link/pm_ack_skew_l0``, ``link/pm_ack_skew_x1500``,
       ``link/pm_ack_skew_zero``
     - pass in the link bench, and the exit time and reset rules have no
       test
   * - RR-33
     - Quad beat adapter: a beat 1 that arrived in the cycle of the entry
       acknowledgement, with its beat 0 taken in the cycle before, still
       completed a flit, so a corrupted flit was counted in CRC_COUNT and a
       good handshake flit could be acted on after the entry.
     - minor
     - The adapter drops every beat from the acknowledgement on, that cycle
       included, up to the first cycle without a valid beat.
     - ``phy_beat/ack_with_beat1``, ``phy_beat/ack_with_beat1_l2``,
       ``phy_beat/ack_with_beat0``, ``phy_beat/ack_without_beat``,
       ``quad/pm_entry_beat``
     - pass
   * - RR-34
     - Quad: the bridge asked for standby while outbound reads still waited
       for the fabric data port and their CompAcks, because a read whose data
       has come has its link credit back while it still owes its CompAck
       over the link. An export snoop or eviction that waits for a holder's
       answer can likewise hold no credit, because the holder returns the
       snoop credit when its entry frees, ahead of an answer still queued for
       an RSP or DAT credit.
     - major
     - The outbound tracker flags each home socket with an entry that is not
       free, the export snoop engine each holder socket that owes an answer,
       and the power manager holds the link to those sockets.
     - ``quad/pm_open_reads``, ``sys/pm_open_reads``,
       ``out_tracker/home_busy_ack_wait``, and for snoops and evictions
       ``inbound/random_s4_snoop_delay``
     - pass. The hold starts at allocation, a few cycles after the request's
       acceptance at the fabric port, see the README. ``sys/pm_open_snoops``
       and ``quad/pm_open_snoops`` pass without the snoop hold, so no system
       test reaches that window
