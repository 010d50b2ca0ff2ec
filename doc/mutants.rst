Deliberate test bugs
====================

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults of the RTL,
drawn by ``dv/mutants/draw.py`` with ``shuf`` over the candidate lines of each
unit, half of them in control logic, each taking the first operator of a fixed
list that applies. A row gives the file, the line, the old and new text and the
test that must catch the fault. ``make mutants`` runs ``dv/mutants/run.py``,
which applies each row to a copy of ``rtl/`` and ``dv/`` under
``build/mutants/<row>`` and runs that test. A row is killed when its test
fails: an assertion, a check of the testbench or its cycle watchdog. A build
error, a wall-clock time-out or a row whose line is gone fails the target, and
so does a survivor, unless it is waived in ``dv/mutants/waivers.tsv`` (at most
two, each with its reason) or listed as a known issue in
``dv/mutants/survivors.tsv``. A row whose testbench column is ``equiv`` is
proved equivalent instead (below). The target prints one line per row and the
counts.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - outcome
     - rows
     - which
   * - killed by a test
     - 34
     - every row not named below
   * - proved equivalent
     - 2
     - m22, m41
   * - waived
     - 1
     - m33
   * - listed survivors
     - 0
     -

These are the counts of ``make mutants`` (37 rows) in a clean-clone
``.ci/run`` of commit 7d159b1, which also caught the 4 planted faults of the
equivalence proofs. The m22 proof passed there in 182 s, beside the other
rows' builds and a layout.

m42 is killed by ``sys/link_down_drain``, where the export snoop checker finds
an answer still owed by a socket whose link is down
(``a_nothing_owed_by_lost_socket``). ``quad/xsnp_three_holders_fall`` also kills
it, through the reference model (two sockets holding the line in E), and was
tried as well. Its earlier test, ``inbound/random_s3_bp``, never takes a link
down.

Rows that left and came back
----------------------------

A row may leave the table only when it does not build or its line is gone.
Seven rows had left when their lines were rewritten while their logic stayed
in the design. They are back, under their own numbers, with their original
fault on the line that now does the same job:

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - row
     - line now
     - history and test
   * - m17
     - ``sfx_in_req_picks.sv``
     - the search want of a request entry, moved out of
       ``sfx_in_req_entries.sv``; killed by ``inbound/random_s2_bp``
   * - m22
     - ``sfx_filter_pin_table.sv``
     - was waived as unreachable before it left; proved equivalent
   * - m27
     - ``sfx_out_tracker.sv``
     - the loop that reports each error event, now over ``ERR_EVENTS``; was a
       listed survivor of ``out_tracker/random_conflict`` until
       ``out_tracker/stray_messages`` killed it, which kills it again
   * - m28
     - ``sfx_in_rsnp.sv``
     - the state register loop of the remote snoop entries, now over
       ``SNOOP_ENTRIES``; was a listed survivor of ``inbound/random_s2_bp``
       until ``inbound/remote_snoop`` killed it, which kills it again
   * - m29
     - ``sfx_export_picks.sv``
     - the answer want of an export context, moved out of
       ``sfx_export_snoop.sv``; killed by ``inbound/random_s3_bp``
   * - m31
     - ``sfx_fabric_req_queues.sv``
     - the stray request decode, now on the registered arrival; was a listed
       survivor until ``sys/regs`` killed it, which kills it again
   * - m35
     - ``sfx_fabric_req_queues.sv``
     - the unmapped request decode, now on the registered arrival; killed by
       ``out_tracker/random_mixed``

Six of them change the same operator as before on a line that differs only
in names. The fault of m22 is the one rewritten. It changed the default of
``from_occupied`` from 0 to 1 (``from_occupied = 1'b0;``), which applies when
``move_from`` names no slot. The pin table now ORs the selected slots, which
gives 0 when none is selected, so the same fault is written as
``|(from_select & slot_occupied) | ~|from_select;``.

Five other rows (m01, m06, m12, m15 and m19) left when their lines were
rewritten. Each had been killed while it was in the table and none was a
survivor. They are not back, so their faults have no row now. Later draws
added m31 to m42 in place of the rows that had left.

Rows that changed
-----------------

* m25, m32 and m38 follow a line that was rewritten in place. The line of
  m25 became ``(link_busy_q || link_job_valid) && link_room`` and the line of
  m38 became ``issue_read_q || age_read``, and each keeps its operator. m32
  first held the first of two lines of one assignment and took the whole line
  when the assignment became one line.
* The test of a row was changed to one that reaches the fault for m04, m21 and
  m28 (``inbound/remote_snoop``), m05 (``out_tracker/random_errors``), m11
  (``out_tracker/wb_cross_heavy``), m20 and m23
  (``inbound/foreign_owner_beats``, ``inbound/foreign_owner_poison``), m27
  (``out_tracker/stray_messages``), m31 (``sys/regs``) and m42
  (``sys/link_down_drain``). The test first named does not kill them.
* m22 and m41 name their proofs.
* Line numbers follow the code as it moves. ``run.py`` takes the nearest line
  with the row's old text when the numbered line differs, so a row whose text
  stands on two lines (m27) must carry its exact line.

Waiver
------

m33 (``sfx_in_filter_port.sv``, ``filter.req_valid && filter.req_ready``
becomes ``||``) is waived. The flop only chooses which of the inbound
tracker's two filter requesters (CompAck table writes and request-entry
lookups) goes first. With the fault it also updates on idle and stalled
cycles. A stalled request is held by the stall registers and writes the value
that its acceptance writes anyway, and an idle cycle gives the request entries
the next turn. While both requesters wait the port is never idle, so both are
still served in turn. Only the order of service changes and no port shows a
wrong value, so it is not equivalent and no test of the specified behaviour
can kill it.

Equivalence proofs
------------------

Two rows of ``dv/mutants/mutants.tsv`` change a line of the sharer filter
without changing what the filter does, so no test can kill them. We prove
them equivalent instead. ``dv/mutants/equiv/prove.sh <row> <copy>`` runs the
proof of one row with the repository's ``rtl/`` as gold and the copy's
``rtl/`` as gate. Its last line is ``EQUIVALENT <row>`` or
``NOT EQUIVALENT <row>: <reason>``, and it exits 0 only on the first.
``dv/mutants/run.py`` calls it for every row whose testbench column is
``equiv`` (the test column names the proof) and prints ``PROVED`` for a
proven row, which counts with the killed and waived rows. A failed,
undecided or timed-out proof, a tool error or a missing tool fails the row.
The script also refuses a copy that does not differ from ``rtl/``, or that
differs outside the files its proof reads. Each proof has a 600 s limit,
because ``make mutants`` runs it beside the other rows' builds.

.. list-table::
   :header-rows: 1
   :widths: 8 18 30 20 24

   * - row
     - proof
     - fault
     - tool
     - design and size
   * - m22
     - ``m22_pin_default``
     - ``from_occupied`` reads 1 instead of 0 when ``move_from`` names no
       slot (pins 120 to 127)
     - eqy, SAT induction and PDR per partition
     - ``sfx_sharer_filter`` with ``SETS`` = 2
   * - m41
     - ``m41_abandon_reset``
     - ``age_abandon_q`` resets to 1 instead of 0
     - SymbiYosys miter, k-induction
     - ``sfx_filter_aging`` at 2048 sets

m22 in the filter
~~~~~~~~~~~~~~~~~

``from_occupied`` is read only by ``slot_occupied[s] <= from_occupied``
under ``to_hit[s]``, and ``to_hit`` is zero unless the pin table's
``move_valid`` is set. The filter drives ``move_valid`` with
``move_go && move_ok``, and ``move_ok`` needs ``read_valid[RP_FROM]``, the OR
of ``decode(1, move_from)`` and ``slot_valid``. So ``from_select`` is never
zero when the value is used. This holds in ``sfx_sharer_filter`` and not in
the pin table alone, where ``move_valid`` is a free input.

eqy reads both designs through ``sfx_sharer_filter_equiv.sv``, which opens
the filter's configuration and client interfaces into plain ports, because
``read_slang`` does not accept interface ports on a top module. Both sides
go through ``prep``, ``memory_map`` and ``opt -fast`` and are matched by net
name, except for these nets of the gold design (``gold-nomatch``):

* ``u_pin_table.from_occupied``, because it differs between the designs when
  ``move_from`` is 120 to 127. With default matching eqy fails on its
  partition.
* ``u_pin_table.from_select``, ``u_pin_table.to_hit``,
  ``u_pin_table.move_valid``, ``u_pin_table.read_valid``,
  ``read_valid`` and ``move_ok``. As match points they would be free inputs
  of the ``slot_occupied`` partition, which would then see ``to_hit`` set
  with ``from_select`` zero. Unmatched, they are computed inside the
  partition from ``move_from``, ``move_to``, ``slot_valid`` and ``move_go``.

``SETS`` = 2 is the smallest size the filter accepts. ``SETS`` sets the width
of the set index, the depth of the way RAMs and the length of the reset
sweep, and none of these reaches ``move_ok``, ``from_select``, ``to_hit`` or
the occupied bits, so the argument above does not depend on it. The shipped
size of 2048 sets was not tried, because its way RAMs become fakeram7 macros whose
contents ``memory_map`` would turn into about 1.3 million flops.

eqy makes one partition per net and one per register array (about 600). The
record RAM stays one word per partition, because PDR did not finish on it
as a whole. The ``slot_occupied`` partition, which holds the mutated line,
and the wide slot muxes are proved with PDR (``sby``, ``abc pdr``). The
others get SAT induction to depth 5 with a 10 s limit and PDR after it. The
partition with the mutated line is kept off SAT induction because of what
that strategy did on m41 (below), and ``prove.sh`` fails the proof unless eqy
reports that partition proved by PDR. Every other partition has the same
logic in both designs.

m41 from reset
~~~~~~~~~~~~~~

The flag is read only in ``AGE_READ2`` (``age_write``), and every path from
reset to ``AGE_READ2`` passes the ``AGE_PENDING`` to ``AGE_READ1`` step,
which clears the flag in both designs. The difference is a reset value, and
eqy could not decide it:

* With default matching the SAT strategy reported every partition
  equivalent. We do not count this, because the ``age_abandon_q`` partition
  compares the flag itself, which is 0 in one design and 1 in the other
  after a reset. A two-step ``sat`` run of the same partition with
  ``rst_n`` low in the first step shows exactly that. We did not find why the
  base case of eqy's induction misses it.
* With default matching the PDR strategy fails on the ``age_abandon_q``
  partition, which is right for that partition but says nothing about the
  outputs.
* With ``age_abandon_q`` unmatched, PDR fails on the ``age_write``
  partition. There ``age_state_q`` is a match point and so a free input in
  every cycle, and the trace goes from a reset cycle (flags 0 and 1) straight
  to ``AGE_READ2``, skipping the ``AGE_PENDING`` step that clears the flag.
  The real state register cannot do that. We found no eqy setting that
  starts a partition from reset.

The proof is therefore the miter ``sfx_filter_aging_miter.sv`` in
``aging.sby`` (prove mode, ``smtbmc yices``). ``prove.sh`` renames the
module of each side (``sfx_filter_aging_gold``, ``sfx_filter_aging_gate``),
and both copies take the same inputs. The assumptions are:

* ``rst_n`` is low in the first cycle. It is free after that, so a reset can
  come again at any time.
* In the first cycle every register (``age_state_q``, ``age_abandon_q`` and
  ``age_set_q``) holds the same value in both copies. Only ``age_set_q`` has
  no reset, but the reset is synchronous and ``age_set_q`` can load in the
  reset cycle under the state that reset then clears. Unequal power-up states
  would leave unequal sets that fail the output check, although the filter
  reads the set only after it has been loaded again in ``AGE_IDLE``. The
  reset in the first cycle then writes 0 to one flag and 1 to the other.

``age_read``, ``age_write`` and ``age_set_q`` are asserted equal in every
cycle. The induction needs two more asserts, which are proven and never
assumed: ``age_state_q`` is equal in both copies, and the flags are equal in
``AGE_READ1`` and ``AGE_READ2``. The miter covers the block in any
surroundings that assert reset first, which includes the filter.

Planted faults of the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are deliberate test bugs. ``dv/mutants/equiv/planted.py`` applies each
on top of its row's mutant in a copy under ``build/equiv/planted/`` and runs
the row's proof, which must end in ``NOT EQUIVALENT <row>: FAIL``. An error
or a time-out does not count as caught. ``make mutants`` runs it after the
table, and fails if a planted fault is missed.

.. list-table::
   :header-rows: 1
   :widths: 8 20 18 34 20

   * - row
     - planted fault
     - file
     - change
     - result
   * - m22
     - ``move_without_ok``
     - ``sfx_sharer_filter.sv``
     - ``.move_valid (move_go && move_ok)`` becomes ``.move_valid (move_go)``
     - fails on 8 of 604 partitions
   * - m22
     - ``occupied_unless_stale``
     - ``sfx_filter_pin_table.sv``
     - the mutated line's ``~|from_select`` becomes
       ``~|(from_select & slot_stale)``
     - fails on the ``slot_occupied`` partition only
   * - m41
     - ``abandon_any_set``
     - ``sfx_filter_aging.sv``
     - the ``AGE_READ1`` abandon condition drops ``acc_set == age_set_q``
     - ``age_write`` differs at step 4
   * - m41
     - ``abandon_kept``
     - ``sfx_filter_aging.sv``
     - the clear of the flag in ``AGE_PENDING`` keeps the flag instead
     - flags differ in ``AGE_READ1`` at step 3, one cycle before
       ``age_write`` reads them

The second m22 fault changes nothing but the value that the move writes into
``slot_occupied``, and only that partition fails. The second m41 fault is
found at step 3, just after reset, through the mutant's reset value of 1.

Proof results
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 12 20 48

   * - proof
     - result
     - time
     - notes
   * - ``m22_pin_default``
     - pass
     - 158 s
     - eqy with one job, 604 partitions. The largest process peaked at 0.7 GB (191 s run, ``/usr/bin/time -v``)
   * - ``m41_abandon_reset``
     - pass
     - 1 s
     - k-induction, ``smtbmc yices``

The times are from ``python3 dv/mutants/run.py --ids m22 m41 -j 2``, the
script of ``make mutants`` restricted to the two rows, which gives each proof
one job when two rows run at once. Two earlier runs of the m22 proof with
one job took 171 s and 191 s. The planted faults were run with
``planted.py``, which gives each proof two jobs, and the m22 proof took 97 to
106 s to fail there.
