Formal proofs
=============

Designs under proof
-------------------

We prove three parts of the bridge with SymbiYosys, each in a harness under
``dv/formal`` that adds no logic to the design and keeps its own counts next
to it.

Link pair
   The real transmitter and receiver (``sfx_link_tx`` with its packer, credit,
   replay and output parts, and ``sfx_link_rx``) with their queues and RAM
   wrappers, at product size: 304-bit flits, 7-bit sequence numbers, the
   64-flit replay buffer and the duo credit counts. Two link ends are
   connected back to back in ``sfx_link_pair_fv.sv``. Side A sends numbered
   messages on all four VCs and side B returns acks, credits and replay
   requests. Between them a channel, steered by the solver, can lose a flit or
   corrupt it in each direction, in any cycle.

Outbound tracker
   ``sfx_out_tracker`` at 4 entries (``ENTRIES``) in ``sfx_out_track_fv.sv``,
   with free requesters on two lines, free fabric and link answers and free
   crossing snoops.

Fabric port
   ``sfx_fabric_port`` in ``sfx_fabric_port_fv.sv``, between a fabric that
   sends only on the credits it holds and units that take and offer messages
   at will. Each egress class has a fabric pool of 3 slots that the solver
   grants and frees. Block 0 of the address map is homed at socket 1 and every
   other block is unmapped, so a request is either queued for the arbiter or
   completed with an error.

The link harness counts:

* the number of the next message to send and to receive on each VC;
* the headers and data flits that A builds on each VC and the receive slots
  that B frees (a REQ or SNP entry held by B is freed at a time the solver
  picks, and RSP and DAT slots are freed by the receiver itself);
* the credit returns that B builds, and the ones that A should take, which
  are found from the channel (an intact flit with the next sequence number),
  not from the receiver;
* how many replays began with a chosen sequence number while it was the
  oldest unacknowledged flit, since it was last built.

The fabric port harness counts, per ingress class and per requester, the
credits that the fabric holds (pulses seen less messages sent) and the
occupied slots (messages sent less messages that left at a unit port). Two
frees have no unit port of their own, the error completion of a request to
an unmapped address and the drop of a data beat that no context takes, and
these are read from the design (``error_pop``, ``dat_drop``). The credits
still owed are read from each ``sfx_fabric_credit_return``.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - proof
     - property
     - assertion
   * - ``link_order``
     - Every message that B delivers on a VC carries the next number of that
       VC, on that VC, with the unused address bits still zero. Nothing is
       delivered before it was sent.
       So messages are delivered in order per VC, none twice and none skipped.
     - ``a_in_order``, ``a_was_sent``
   * - ``link_credit``
     - For each VC, A's credit counter, plus the credits in flight from B to
       A, plus B's owed count, plus the messages that A has sent and B has not
       yet freed, equals the initial credit count (64 REQ, 32 SNP, 64 RSP,
       64 DAT). A never has more messages outstanding than B has slots.
     - ``a_credit_sum``, ``a_no_overrun``
   * - ``link_replay_limit``
     - With ``REPLAY_LIMIT`` anywhere from 1 to 8, no more than
       ``REPLAY_LIMIT`` replays begin with one flit while it is the oldest
       unacknowledged flit, whether requested or timed out. Resends of a flit
       behind the one that was lost are not counted.
     - ``a_replay_limit``
   * - ``link_cover``
     - Reachability: a lost flit that carried a message is resent and taken in
       order, and the replay limit is hit.
     - ``c_recovered``, ``c_limit_hit``
   * - ``out_cam``
     - No two active entries hold one line, every parked entry has exactly one
       active predecessor on its line, a retirement hands over only to a
       parked entry, a parked entry wakes only by a hand-over, and two waiters
       wake in arrival order.
     - ``a_one_owner``, ``a_owner_active``, ``a_one_predecessor``,
       ``a_predecessor_line``, ``a_handover_parked``, ``a_woken_by_handover``,
       ``a_arrival_order``
   * - ``fabric_credit``
     - For each requester's request queue (2 slots) and for the snoop (16),
       response (16) and data (16) ingress classes, the credits the fabric
       holds, the credit pulse on the wire, the occupied slots and the credits
       the port still owes add up to the pool. For each egress class (read,
       writeback, snoop, response, data), the port's credit counter, the
       message on the wire and the fabric's busy and free slots add up to the
       fabric pool.
     - ``a_req_pool``, ``a_snp_pool``, ``a_rsp_pool``, ``a_dat_pool`` and
       the egress pool assertion

Concurrent forms
----------------

Every property is also written as a concurrent assertion and run in
Verilator.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - proof
     - concurrent form
     - where it runs
   * - link proofs
     - ``dv/formal/sfx_link_pair_sva.sv``, bound into the link harness
     - ``dv/formal/tb_link_pair.sv`` in ``make formal``: random channel
       errors, four seeds, 20,000 cycles each, followed by a drain that
       checks every message arrived
   * - ``out_cam``
     - ``a_cam_unique``, ``a_wake_lists`` and ``a_handover_parked`` in
       ``rtl/chk/sfx_out_tracker_chk.sv`` at 64 entries
     - every Verilator test that builds the outbound tracker
   * - ``fabric_credit``, ingress
     - ``a_req_pool``, ``a_snp_pool``, ``a_rsp_pool`` and ``a_dat_pool`` in
       ``rtl/chk/sfx_fabric_port_chk.sv``, with the held credits and occupied
       slots counted from the port's pins and unit-side handshakes as in the
       proof
     - every Verilator test that builds the fabric port

The link properties need both ends of a link and the channel between them,
which no checker bound into one module sees, so their concurrent forms run
only in the link pair testbench. The egress half of ``fabric_credit`` needs
the fabric's pool, which belongs to the testbench's fabric model, so it has
no concurrent form in the checker. The checker keeps the port's own half
(``a_req_credit`` to ``a_credit_range``: nothing is sent without a credit and
no counter reaches its limit).

Results
-------

All figures are from ``dv/formal/run.sh``, which ``make formal`` runs, with
the ``smtbmc yices`` engine and one solver process at a time, on an 8-core
machine shared with other jobs (load average 25 to 28). Every proof is a
bounded model check from reset. A proof that runs past 300 s or ends
undecided fails the target, and every depth is chosen so that its proof
finishes in less than half of that.

.. list-table::
   :header-rows: 1
   :widths: 20 10 8 8 54

   * - proof
     - result
     - depth
     - time
     - why the depth is enough
   * - ``link_order``
     - pass
     - 14
     - 130 s
     - A flit after a lost one reaches B out of order at step 6, A starts
       the replay that B's request asks for at step 10, and the first REQ
       message is delivered at step 11. The skip fault below fails at step
       12, so a skip and the replay request round trip lie inside the depth.
       The first DAT message is delivered at step 14, one step beyond it, and
       duplicates lie beyond it too (see Not proven). Depth 15 took 145 s.
   * - ``link_credit``
     - pass
     - 14
     - 104 s
     - Initial credit grants, the replay request round trip (step 10) and
       credit flits that arrive out of order and are replayed. A credit
       counted from a flit out of order fails at step 8. B holds 64 credits
       of each VC at reset and returns at most 7 in a flit, so within the
       depth every credit flit carries initial grants and freed slots
       together, and a free is checked through B's owed count.
   * - ``link_replay_limit``
     - pass
     - 21
     - 64 s
     - With the 4-cycle ack time-out the limit is first hit at step 11, and
       one replay more than the limit would show at step 12.
   * - ``link_cover``
     - all reached
     - 18
     - 121 s
     - ``c_limit_hit`` at step 11 and ``c_recovered`` at step 16. Data
       delivered after the channel has gone quiet, a cover of this task
       before, is reached at step 14 with the design's time-out (``reach``)
       and lies beyond step 17 with the 4-cycle time-out, whose spurious
       replays hold back new flits. The cover task at depth 22 took 144 s.
   * - ``out_cam``
     - pass
     - 10
     - 52 s
     - A request parks at step 5, a retirement hands the line over and two
       waiters are parked on one line at step 7, and the earlier of two
       waiters is woken first at step 8, so park, hand-over and the ordered
       wake lie inside the depth.
   * - ``fabric_credit``
     - pass
     - 12
     - 39 s
     - A request credit comes back for a freed slot at step 8, also after an
       error completion, and an egress slot is used a second time at step 9.
       The 16-slot classes are still handing out their initial credits (one
       per cycle) at this depth, so a return after the pool has been used up
       whole is shown for the request queues only. A free in those classes is
       merged into the owed count and checked from its first cycle.

The link pair testbench passes on seeds 1 to 4 (205 s with its build). The
whole target, with the planted faults below, took 19.5 minutes.

The times vary with the load. Over three runs at the final depths the order
proof took 91 to 130 s, the credit proof 46 to 104 s, the outbound proof 50
to 59 s and the fabric port proof 34 to 53 s. The cover task took 46 s and
121 s in two runs. On commit ef8326d, on an otherwise idle machine, the order,
credit, replay limit and fabric port proofs took 6 to 17 s, but the outbound
proof took 252 s of its 300 s limit, 164 s on commit 4a2c8c9 beside two
layout runs, 212 s on commit 8336c88 beside one, 186 s on commit 6b3ac11
beside one, where the entry state carries the drained flag, and 123 s on
commit 7d159b1 beside one. One run on the
same harness beside tests and layouts, at a load average of about 15, ran out
its 300 s. Its harness holds the six rotating pick pointers and the remote
snoop hold state of the outbound tracker, so it needs a smaller harness or
depth before the tracker grows again.

Depths were cut earlier to keep each proof under half of its limit on
a loaded machine. The order proof at depth 16 took 140 s, the credit proof at
depth 18 took 111 s, the cover task at depth 30 took 150 s, and the outbound
proof at depth 12 ran past 300 s (``make formal``, load average 20 to 27).
The cut depths still hold the round trip that each proof needs, as the table
says. The steps quoted come from cover statements in the harnesses, run as
the ``reach`` and ``reach_fast`` tasks of ``sfx_link.sby`` (design and
4-cycle ack time-out), the ``cover`` task of ``sfx_link.sby``, ``reach4`` of
``sfx_out_track.sby`` and ``reach`` of ``sfx_fabric_port.sby``. Only the
``cover`` task is part of ``make formal``.

Deeper runs were tried before this round. With ``yices`` the order proof
spent more than two minutes on step 17 and the credit proof more than three
minutes on step 18. ``bitwuzla`` and ``boolector`` stalled at about the same
steps. ``abc bmc3``, tried only before the abstractions below, took 50 s for
step 14. No proof is unbounded, because an induction on this design needs
invariants that tie the replay buffer to the receiver's expected number and
to the credit counts, and these have not been written.

Abstractions
------------

* Corruption flips bit 0 of the CRC field. CRC-16 finds every single-bit
  error, and a receiver ignores every field of a flit that fails the check, so
  the place of the flip does not change what the receiver does. With only the
  check field touched, the CRC tree itself is replaced in the proofs by a
  constant (``dv/formal/sfx_link_crc16_cut.sv``). The Verilator run keeps the
  real ``sfx_link_crc16``, and the CRC vectors are tested by the link
  testbench.
* Storage without a reset (RAM rows, queue words, pipeline data registers)
  starts at zero in the link and fabric port proofs, so that the solver can
  fold the constant payload bits. A read of a row that was never written is
  therefore not covered by the proofs.
* Message payloads are constant apart from an 8-bit number and the
  back-invalidation flag of SNP messages in the link proofs, and apart from
  the fields that steer a message (requester, address block, self-snoop flag,
  tag space, data opcode) in the fabric port proof.
* The power handshake inputs are held off, so both link ends stay active,
  and the link is enabled throughout.
* The limit and cover tasks set the transmitter's ack
  time-out to 4 cycles instead of 112, so that several timed-out replays of
  one flit fit into the depth. The order and credit proofs keep 112 cycles,
  which lies beyond their depth, so the time-out never acts in them.
* Side B sends no messages of its own, so the B-to-A direction carries only
  credit flits, acks and replay requests.
* Requests in the fabric port proof come from requesters 0 and 1 and from
  the first node above the requesters, which has no queue. The 16 request
  queues are copies of one generate block, and two of them show error
  completions taken in requester order. At 16 requesters the proof took
  139 s for depth 12, against 44 s with two.

Not proven
----------

* Progress (every message delivered within a bound once the channel stops
  making errors) is not proven. A replay request lost just before the channel
  goes quiet is answered only after the transmitter's ack time-out of 112
  cycles or the receiver's replay time-out of 128 cycles, so the bound is at
  least that time-out plus a round trip, and a bounded run
  would need a depth well above 128. The reachable depth is about 20. The
  harness holds the monitor (task ``progress`` of ``sfx_link.sby``, not run by
  ``make formal``), and the Verilator run checks after a drain that every
  message arrived, on random traffic only.
* Recovery of a flit that the channel loses whole, with no later sequenced
  flit behind it, rests on the transmitter's ack time-out (Sfax-SCB interface
  specification, section Sequence numbers, acknowledgements and replay). It is
  not proven, for the same reason as progress. The link testbench runs it
  (``link/drop_last``, ``link/drop_last_l24``, ``link/drop_last_pm``).
* The receiver's two limits, on unanswered replay requests and the receive
  time-out, are not proven and have no assertion in the link pair checker.
  Each needs at least 256 cycles without a good flit, far beyond the
  reachable depth. The link testbench runs them (``link/replay_await_*``,
  ``link/far_silent*``, ``link/far_link_fall*``).
* The outbound tracker is proven at 4 entries only. At the shipped 64 entries
  the solver reached step 7 of a bounded run in five minutes. Its wake-list
  proof covers two waiters. The checker's concurrent forms run at 64 entries
  in every test, and lists of one, two and four or more waiters are cover
  points of ``make coverage``.
* The inbound tracker's CAM and wake lists have no proof. Its harness would
  need free models of the filter, the two search ports and the self-snoop
  return, which were not written in this round. Its bound checker holds the
  concurrent forms (one owner per line across the request entries and the
  CompAck table, every parked entry named by exactly one predecessor) and
  runs in every test.
* Duplicates from overlapping replays are not inside the order proof. With
  the design's time-out a duplicate first reaches B at step 18. With the
  4-cycle time-out it reaches B at step 11, but a duplicate taken in error
  is delivered only at step 17: a receiver that takes duplicates (the
  planted fault ``in_distance == '0;`` to
  ``!(in_distance != '0 && !in_distance[SEQ_W-1]);``) fails at step 17 of a
  run at depth 20 with the 4-cycle time-out. A passing run needs depth 18,
  and at depth 14 the same run took 76 s, so depth 18 does not fit in half
  of the limit. The link pair testbench covers duplicates in simulation.
  Built with that fault, it fails ``a_in_order`` on seeds 1 and 2.
* The filter's pinned-victim rule has no proof.
* Reduced link sizes are not used, because ``REPLAY_DEPTH``, ``SEQ_W``, the
  flit width and the credit counts are package constants of ``sfx_pkg`` and
  not parameters of the link modules. The fabric port's slot counts are
  local constants of ``sfx_fabric_port`` for the same reason.

Planted faults
--------------

These are deliberate test bugs. Each proof is run once more against a copy of
one RTL file with one bug, made under ``build/formal/mutants/``, and
``make formal`` fails unless the proof then fails.

.. list-table::
   :header-rows: 1
   :widths: 16 16 26 26 16

   * - proof
     - file
     - old text
     - new text
     - result
   * - ``link_order``
     - ``sfx_link_rx.sv``
     - ``in_distance == '0;``
     - ``in_distance <= SEQ_W'(1);``
     - fails at step 12
   * - ``link_credit``
     - ``sfx_link_rx.sv``
     - ``peer_credit_valid <= in_order``
     - ``peer_credit_valid <= in_good && in_sequenced``
     - fails at step 8
   * - ``link_replay_limit``
     - ``sfx_link_tx_replay.sv``
     - ``> REPLAY_COUNT_W'(replay_limit);``
     - ``> REPLAY_COUNT_W'(replay_limit) + 1'b1;``
     - fails at step 12
   * - ``out_cam``
     - ``sfx_out_alloc.sv``
     - ``s2_same_line <= s1_valid && s1_same_line;``
     - ``s2_same_line <= 1'b0;``
     - fails at step 6
   * - ``fabric_credit``
     - ``sfx_fabric_port.sv``
     - ``.slot_freed(dat_valid && dat_ready),``
     - ``.slot_freed(dat_valid && dat_ready && !dat_drop),``
     - fails at step 6
