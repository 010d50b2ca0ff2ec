Formal proofs
=============

Design under proof
------------------

The link proofs take the real transmitter and receiver (``sfx_link_tx`` with
its packer, credit, replay and output parts, and ``sfx_link_rx``) with their
queues (``sfx_link_txq``, ``sfx_link_rxq``) and RAM wrappers, at product size: 304-bit flits, 7-bit sequence numbers, the
64-flit replay buffer and the duo credit counts. Two link ends are connected
back to back in ``dv/formal/sfx_link_pair_fv.sv``. Side A sends numbered
messages on all four VCs and side B returns acks, credits and replay
requests. Between them a channel, steered by the solver, can lose a flit or
corrupt it in each direction, in any cycle.

The harness adds no logic to the design. It keeps its own counts next to it:

* the number of the next message to send and to receive on each VC;
* the headers and data flits that A builds on each VC and the receive slots
  that B frees (a REQ or SNP entry held by B is freed at a time the solver
  picks, and RSP and DAT slots are freed by the receiver itself);
* the credit returns that B builds, and the ones that A should take, which
  are found from the channel (an intact flit with the next sequence number),
  not from the receiver;
* how many replays began with a chosen sequence number while it was the
  oldest unacknowledged flit, since it was last built.

Properties
----------

Every property is written twice: as an immediate assertion in the harness for
SymbiYosys, and as a concurrent assertion in ``dv/formal/sfx_link_pair_sva.sv``,
which is bound into the harness and run in Verilator by
``dv/formal/tb_link_pair.sv`` (random channel errors, four seeds, 20,000 cycles
each, followed by a drain that checks every message arrived).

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
       order, the replay limit is hit, and data is delivered after the channel
       has gone quiet.
     - ``c_recovered``, ``c_limit_hit``, ``c_quiet_delivery``
   * - ``out_cam``
     - The outbound tracker at 4 entries (``ENTRIES``): no two active entries
       hold one line, every parked entry has exactly one active predecessor on
       its line, a retirement hands over only to a parked entry, a parked entry
       wakes only by a hand-over, and two waiters wake in arrival order.
     - ``a_one_owner``, ``a_owner_active``, ``a_one_predecessor``,
       ``a_predecessor_line``, ``a_handover_parked``, ``a_woken_by_handover``,
       ``a_arrival_order``

Results
-------

All figures are from ``dv/formal/run.sh``, which ``make formal`` runs, with the
``smtbmc yices`` engine, one solver process at a time. Every proof is a
bounded model check from reset. A proof that times out (300 s) or ends
undecided fails the target.

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 10 44

   * - proof
     - result
     - depth
     - time
     - what the depth reaches
   * - ``link_order``
     - pass
     - 16
     - 31 s
     - Losses and corruptions of message flits, drops of out-of-order flits
       and the first replay requests. A lost message flit is first taken
       again, after a replay, at step 19, so the delivery of a replayed
       message lies beyond this depth.
   * - ``link_credit``
     - pass
     - 18
     - 57 s
     - Initial credit grants, credit flits resent by a replay and duplicates
       dropped by the receiver (a duplicate that is counted twice fails at
       step 8).
   * - ``link_replay_limit``
     - pass
     - 21
     - 18 s
     - With the 4-cycle ack time-out the limit is first hit at step 11, and
       one replay more than the limit would show at step 12.
   * - ``link_cover``
     - all reached
     - 30
     - 46 s
     - ``c_limit_hit`` at step 11, ``c_recovered`` at step 16 and
       ``c_quiet_delivery`` at step 21.
   * - ``out_cam``
     - pass
     - 12
     - 70 s
     - Twelve cycles from reset at four entries. What the depth reaches has
       not been traced with covers. Depth 13 also passed in a longer run
       outside ``make formal``.

Deeper runs were tried. With ``yices`` the order proof spent more than two
minutes on step 17 and the credit proof more than three minutes on step 18.
``bitwuzla`` and ``boolector`` stalled at about the same steps. ``abc bmc3``,
tried only before the abstractions below, took 50 s for step 14. No proof is
unbounded, because an induction on this design needs invariants that tie the
replay buffer to the receiver's expected number and to the credit counts, and
these have not been written.

The Verilator run of the concurrent checker passes on seeds 1 to 4. Built
with the planted faults of the order and credit proofs (below), it fails
``a_in_order`` and ``a_credit_sum`` respectively on seed 1.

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
  starts at zero in the proofs, so that the solver can fold the constant
  payload bits. A read of a row that was never written is therefore not
  covered by the proofs.
* Message payloads are constant apart from an 8-bit number and the
  back-invalidation flag of SNP messages.
* The power handshake inputs are held off, so both ends stay active, and the
  link is enabled throughout.
* The limit and cover tasks set the transmitter's ack time-out to 4 cycles
  instead of 112, so that several timed-out replays of one flit fit into the
  depth. The order and credit proofs keep 112 cycles, which lies beyond their
  depth, so the time-out never acts in them.
* Side B sends no messages of its own, so the B-to-A direction carries only
  credit flits, acks and replay requests.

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
* The outbound tracker is proven at 4 entries only. At the shipped 64 entries
  the solver reached step 7 of a bounded run in five minutes. The tracker's
  own bound checker holds concurrent forms of CAM uniqueness, the wake lists
  and the hand-over to a parked entry, and runs at 64 entries in every test.
* The inbound tracker's allocation and the filter's pinned-victim rule have
  no proofs yet.
* Reduced sizes are not used, because ``REPLAY_DEPTH``, ``SEQ_W``, the flit
  width and the credit counts are package constants of ``sfx_pkg`` and not
  parameters of the link modules.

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
     - fails at step 13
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
