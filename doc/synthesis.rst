Synthesis and layout
====================

The bridge is synthesized, timed and laid out with the stock OpenROAD flow
scripts on the ASAP7 PDK. Both builds have one clock (``clk``) with a target
of 600 MHz, which is a period of 1667 ps because ASAP7 times in picoseconds.
RAMs above 4,096 bits are ASAP7 fakeram and fakeregfile macros behind the RAM
wrappers, and the tracker group clock gates are the library's ICG cell behind
the clock-gate wrapper. Both are selected by ``SYNTHESIS``, which the flow's
slang frontend defines.

``make synth`` synthesizes and times the full-size duo build. ``make pnr``
takes units through the whole flow, because the duo build is far above the
40,000 cells that layout can take in one piece.

Flow set-up
-----------

Every run reads ``syn/config.mk`` and ``syn/constraints.sdc``. A unit run
reads ``syn/config_<unit>.mk``, which names the unit as the top, sets a die
size and includes ``syn/config.mk``, so the sources, constraints and flow
settings are the same for every unit.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - setting
     - value
     - reason
   * - ``VERILOG_FILES``
     - the files of ``rtl/sfx_duo.f``
     - The fakeram simulation models are left out, since the Liberty views
       stand for them.
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - The RTL uses interfaces, packages and structs.
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - Adders have been seen to become slow ripple chains without it.
   * - ``ADDER_MAP_FILE``
     - empty
     - Adders are built by the flow's Kogge-Stone carry map, not from
       full-adder cells.
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 5440
     - The CompAck table's entry array (64 x 85 bits as Yosys counts it) is
       compared by the line CAM every cycle and must stay in flops. Both full
       runs below used the earlier limit of 16512, set for the export snoop
       context array, which is no longer inferred as an array.
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - fakeram7_2048x39, fakeram7_64x256, fakeregfile_64x64, fakeregfile_128x64
     - The macros behind the RAM wrappers.
   * - ``CORNER``, ``CORNERS``
     - WC for mapping, WC and BC for timing
     - The fakeram Liberty views have one corner, which is read at both.
   * - ``MACRO_PLACE_HALO``
     - 2 2
     -
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The macros have no layout.
   * - ``NUM_CORES``
     - ``nproc``, at most 2
     - The build machines are shared.

Build products go to ``build/syn/`` (``results/``, ``reports/`` and ``logs/``
below ``asap7/<design>/base``). ``syn/run_synth.sh`` runs the flow, times the
result with OpenSTA in the flow's own environment and writes
``reports/asap7/<design>/base/sfx_timing.rpt``. ``syn/report_synth.py`` then
reads the Yosys statistics, the inferred memories and that timing report and
writes ``sfx_summary.txt`` beside them. It stops with an error when a section
is missing or a line does not match a known form.

Constraints
-----------

All ports are timed against ``clk``. A unit without a clock
(``sfx_link_crc16``) is timed port to port against a virtual clock of the
same period.

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 40

   * - ports
     - max (ps)
     - min (ps)
     - reason
   * - inputs except ``clk``
     - 500
     - 30
     - The neighbour keeps 30 % of the period. The minimum is the fastest
       clock-to-output of an ASAP7 flop at the fast corner (about 34 ps).
   * - outputs
     - 500
     - -10
     - The neighbour keeps 30 % of the period. The minimum covers a receiving
       flop with no logic in front of it (hold up to about 6 ps).

Inputs are driven by a ``BUFx2_ASAP7_75t_R`` and outputs carry 4 fF. There are
no false paths, multicycle paths or other timing exceptions.

``rst_n`` reaches every flop through one net until ``repair_design`` buffers it
after global placement. The timing report of ``make synth`` therefore leaves
``rst_n`` without an input delay and times the data pins only. Every flow
stage, layout included, times ``rst_n`` with the same budget as the other
inputs.

Running
-------

The two targets call ``syn/run_synth.sh``, which needs ``FLOW_HOME`` and
``openroad`` on the path.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - target
     - what it runs
   * - ``make size``
     - ``syn/size.tcl`` and ``syn/size_report.py``: Yosys generic synthesis
       of ``sfx_duo`` with the hierarchy kept, and cells, flops and flop-array
       bits of every unit in ``build/size/size.txt``. It needs ``FLOW_HOME``
       for the macro Liberty files and is not run in CI.
   * - ``make synth``
     - ``syn/run_synth.sh synth``: the flow's ``synth`` target for
       ``syn/config.mk`` (top ``sfx_duo``), then setup timing at WC and hold
       timing at BC on the unplaced netlist, with ideal clocks and no wire
       load. It fails when a report cannot be read, but not on negative slack,
       because the full design is timed to find the paths to fix.
   * - ``make pnr``
     - ``syn/run_synth.sh pnr syn/config_<unit>.mk ...``: the flow's
       ``finish`` target for each unit, then setup and hold timing at WC and
       BC with propagated clocks and extracted parasitics. It fails on any
       router DRC violation, any unrouted net, or negative setup or hold slack
       at either corner.

Layout set-up
-------------

The duo build is synthesized whole but laid out unit by unit, because it is
far above the 40,000 cells that one layout run can take on the build
machines. A unit run uses the same sources, settings and constraints as the
full build and only changes the top and the die size.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - config
     - unit
   * - ``syn/config_sfx_link_crc16.mk``
     - ``sfx_link_crc16``, the flit CRC tree, timed port to port (30 x 30 um
       die, set by its 304 pins)
   * - ``syn/config_sfx_out_alloc.mk``
     - ``sfx_out_alloc``, the outbound allocation stage (40 x 40 um die, set
       by its pins)

The larger units have configs for synthesis and timing as well. The slang
frontend runs with ``--allow-toplevel-iface-ports``, so a unit whose interface ports
take no type parameter (configuration, arbiter, search, filter and link
control) can be the top as it is. The stream interface is typed, so a unit
with stream ports gets a flat-port top in ``syn/wrap/`` that turns each
stream into ``_valid``, ``_data`` and ``_ready`` ports. In those tops the
tracker group clocks are tied to ``clk``, because the clock gates belong to
the bridge.

.. list-table::
   :header-rows: 1
   :widths: 35 30 35

   * - config
     - top
     - unit top
   * - ``syn/config_sfx_out_tracker.mk``
     - ``sfx_out_tracker_unit``
     - ``syn/wrap/sfx_out_tracker_unit.sv``
   * - ``syn/config_sfx_in_tracker.mk``
     - ``sfx_in_tracker_unit``
     - ``syn/wrap/sfx_in_tracker_unit.sv``
   * - ``syn/config_sfx_export_snoop.mk``
     - ``sfx_export_snoop_unit``
     - ``syn/wrap/sfx_export_snoop_unit.sv``
   * - ``syn/config_sfx_sharer_filter.mk``
     - ``sfx_sharer_filter``
     - none
   * - ``syn/config_sfx_link_tx.mk``
     - ``sfx_link_tx``
     - none
   * - ``syn/config_sfx_link_rx.mk``
     - ``sfx_link_rx``
     - none

These configs are used for synthesis and timing only. They set no die size,
so a layout run would size the core from ``CORE_UTILIZATION``.

Results
-------

Size of each unit
~~~~~~~~~~~~~~~~~

``make size`` elaborates ``rtl/sfx_duo.f`` with slang (``SYNTHESIS``
defined, every module kept), reads the macros and the ICG cell as blackboxes
and runs the Yosys generic synthesis (``synth -noabc``) without flattening.
``syn/size_report.py`` then adds up each unit with its submodules. Cells are
Yosys generic gates (AND, OR, XOR, MUX, flops) before technology mapping,
flops are flop bits after the flop arrays have been mapped, and array bits
are the arrays that the RTL holds in flops (counted before mapping, the same
measure as ``make elab``). The macros of the RAM wrappers are one cell each.

The figures below were measured by ``make size`` on commit 8071941, after
the unit changes of the sections below. The run took 6 minutes. The last
column gives the cells of the run on commit 43c3654, before those changes.

.. list-table::
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - unit
     - cells
     - flops
     - array bits
     - cells on 43c3654
   * - ``sfx_in_tracker``
     - 159,759
     - 18,780
     - 17,748
     - 180,188
   * - ``sfx_export_snoop``
     - 118,194
     - 13,301
     - 4,943
     - 228,616
   * - ``sfx_out_tracker``
     - 88,378
     - 11,215
     - 4,460
     - 85,545
   * - ``sfx_sharer_filter``
     - 73,726
     - 8,197
     - 6,604
     - 69,719
   * - ``sfx_link`` (one link)
     - 47,041
     - 16,341
     - 13,828
     - 45,647
   * - ``sfx_fabric_port``
     - 36,938
     - 16,385
     - 15,040
     - 36,514
   * - ``sfx_cfg``
     - 8,134
     - 2,050
     - 568
     - 4,877
   * - ``sfx_power_mgr``
     - 3,633
     - 135
     - 0
     - 3,688
   * - ``sfx_link_switch``
     - 470
     - 10
     - 6
     - 472
   * - ``sfx_duo`` total
     - 536,279
     - 86,414
     - 63,197
     - 655,270

The architecture expects about 150,000 cells for duo. The generic count is
3.6 times that. Mapping does not bring it down: in the unit runs below the
mapped count came out close to the generic count or above it (outbound
tracker 106,056 mapped cells, link receiver 71,155 from 32,520 generic ones).
The largest parts are these:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - module
     - cells
     - main contents
   * - ``sfx_in_req_entries``
     - 67,650
     - inbound entry state, 8,112 array bits
   * - ``sfx_filter_pin_table``
     - 62,931
     - pin slots, 5,520 array bits
   * - ``sfx_export_snoop`` own logic
     - 52,698
     - the 80 snoop contexts and their per-context logic
   * - ``sfx_link_rx``
     - 33,474
     - receive queues, 11,868 array bits
   * - ``sfx_fabric_ram_fifo`` (2)
     - 22,588
     - 10,960 array bits, below the macro limit
   * - ``sfx_export_evict``
     - 20,714
     - eviction entries
   * - ``sfx_out_entry_ctrl``
     - 20,407
     - next state of the 64 outbound entries

``build/size/size.txt`` lists every unit's submodules.

Timing of each unit
~~~~~~~~~~~~~~~~~~~

Each unit was run alone as ``syn/run_synth.sh synth syn/config_<unit>.mk``
with ``NUM_CORES=2``, one unit at a time: the flow's ``synth`` target at full
size, then setup at WC and hold at BC on the unplaced netlist with ideal
clocks, data pins only. Every port carries the 500 ps budget of the
constraints above, so a path that starts at a port has 1,167 ps inside the
unit and a port-to-port path 667 ps. Inside the bridge the configuration
fields, ``link_usable`` and the search and arbiter ports come from flops of
the neighbouring unit, so these budgets are pessimistic for them.

The timing step of the first run (the outbound tracker before its changes)
stopped because the timing script read the Liberty files before the flow's
helper procedures were loaded. ``syn/run_synth.sh`` now loads them, and that
timing step was run again on the same synthesis results. For a unit with no
failing endpoint the ten worst endpoints were listed with one more
``report_checks -group_path_count 10 -endpoint_path_count 1`` on the same
netlist.

The outbound tracker and the sharer filter before their changes were run on
the RTL of commit 2bab3f4. Both link units and the inbound tracker were run
after the merge of main, which brought the split link transmitter. The
outbound tracker and the sharer filter with their changes were run last
(see Outbound tracker pipeline and Sharer filter pipeline, which also give
their ten worst endpoints).
The outbound tracker before its changes and the sharer filter were run on
the RTL of commit 2bab3f4 (the filter's files are the same on the merged
branch). The outbound tracker with its changes, both link units and the
inbound tracker were run after the merge of main, which brought the split
link transmitter. The two link rows with the latency changes were run on
those changes (see Read latency), and their ten worst endpoints come from
the same ``report_checks`` at WC.

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 14 14 22

   * - unit
     - cells
     - area (um\ :sup:`2`)
     - setup WC (ps)
     - hold BC (ps)
     - failing setup endpoints
   * - ``sfx_out_tracker`` before the changes below (2bab3f4)
     - 114,590
     - 14,941
     - -1,034.8
     - +15.3
     - 1,408
   * - ``sfx_out_tracker`` with the changes below
     - 106,056
     - 14,090
     - -151.1
     - +5.1
     - 8
   * - ``sfx_sharer_filter`` before the changes below (2bab3f4)
     - 70,404
     - 62,548
     - -304.5
     - +20.0
     - 112
   * - ``sfx_sharer_filter`` with the changes below
     - 58,950
     - 61,839
     - -116.6
     - +20.0
     - 16
   * - ``sfx_link_tx``
     - 19,547
     - 3,737
     - +68.5
     - +10.5
     - 0
   * - ``sfx_link_rx``
     - 71,155
     - 9,925
     - +479.7
     - +23.7
     - 0
   * - ``sfx_link_tx`` with the header bypass (see Read latency)
     - 19,728
     - 3,753
     - +235.2
     - +10.5
     - 0
   * - ``sfx_link_rx`` with the receive queue forward
     - 71,988
     - 10,020
     - +464.5
     - +23.7
     - 0
   * - ``sfx_in_tracker``
     - 184,746
     - 24,656
     - -875.0
     - +5.1
     - 5,491

In the sharer filter every failing endpoint starts at a port, and so do seven
of the eight in the outbound tracker. The eighth runs from a flop of the
allocation stage to ``group_req[3]``. The link units have no failing
endpoint. The inbound tracker also fails from flop to flop:
1,144 of its failing endpoints start at the state of its request entries
(worst -319 ps into the CompAck table, -315 ps into other entry groups and
-819 ps to ``group_req``), and others start at the CompAck table's pointers
and the remote snoop pointers and end at its filter and search request ports
(-446 ps and -332 ps).

The export snoop engine was run after the changes of its own section
below, which also gives its figures.

Ten worst setup endpoints
^^^^^^^^^^^^^^^^^^^^^^^^^

Slack in ps at WC, start point, then end point.

``sfx_link_tx`` (none fails; the ten worst)::

   68.5  seq_sent (output)
   370.1  replay_limit_hit (output)
   454.4  u_replay.tx.next_seq[4]
   473.5  u_replay.tx.next_seq[3]
   475.9  u_replay.tx.next_seq[6]
   487.3  pm_sent (output)
   488.7  u_replay.tx.next_seq[5]
   500.9  u_replay.u_replay_ram (fakeregfile_64x64) wdata_in[14]
   500.9  u_replay.u_replay_ram (fakeregfile_64x64) wdata_in[15]
   500.9  u_replay.u_replay_ram (fakeregfile_64x64) wdata_in[16]

``sfx_link_rx`` (none fails; the ten worst)::

   479.7  crc_error (output)
   554.7  busy (output)
   772.4  u_req_queue.out_buffer[3][60]
   772.4  u_req_queue.out_buffer[3][54]
   772.4  u_req_queue.out_buffer[3][55]
   772.4  u_req_queue.out_buffer[3][8]
   772.4  u_req_queue.out_buffer[3][14]
   772.4  u_req_queue.out_buffer[3][59]
   772.4  u_req_queue.out_buffer[3][61]
   772.4  u_req_queue.out_buffer[3][56]

``sfx_link_tx`` with the header bypass (none fails; the ten worst)::

   235.2  tx_rsp_valid -> seq_sent (output)
   331.9  replay_limit[1] -> replay_limit_hit (output)
   444.1  ctl.peer_replay_seq[1] -> u_replay.ack_timer[0]
   444.1  ctl.peer_replay_seq[1] -> u_replay.ack_timer[1]
   444.1  ctl.peer_replay_seq[1] -> u_replay.ack_timer[2]
   444.1  ctl.peer_replay_seq[1] -> u_replay.ack_timer[3]
   444.1  ctl.peer_replay_seq[1] -> u_replay.ack_timer[4]
   444.1  ctl.peer_replay_seq[1] -> u_replay.ack_timer[5]
   444.1  ctl.peer_replay_seq[1] -> u_replay.ack_timer[6]
   455.3  tx_rsp_valid -> u_replay.tx.next_seq[6]

``sfx_link_rx`` with the receive queue forward (none fails; the ten
worst)::

   464.5  in_flit[174] -> crc_error (output)
   525.8  u_rsp_queue.write_ptr[2] -> rx_rsp_valid (output)
   535.2  u_rsp_queue.write_ptr[2] -> busy (output)
   558.3  u_req_queue.write_ptr[1] -> rx_req_valid (output)
   569.2  accept_valid -> rx_snp[31] (output)
   569.2  accept_valid -> rx_snp[16] (output)
   569.2  accept_valid -> rx_snp[17] (output)
   569.2  accept_valid -> rx_snp[18] (output)
   569.2  accept_valid -> rx_snp[19] (output)
   569.2  accept_valid -> rx_snp[20] (output)

``sfx_in_tracker``::

   -875.0  cfg.socket_id[0] -> group_req[3]
   -871.1  cfg.socket_id[0] -> group_req[0]
   -862.0  cfg.socket_id[0] -> group_req[1]
   -852.4  cfg.socket_id[0] -> group_req[7]
   -845.9  cfg.socket_id[0] -> group_req[6]
   -839.9  cfg.socket_id[0] -> group_req[2]
   -801.3  cfg.socket_id[0] -> group_req[5]
   -799.0  cfg.socket_id[0] -> link_rsp_data[61]
   -798.5  cfg.socket_id[0] -> link_rsp_data[50]
   -797.3  cfg.socket_id[0] -> group_req[4]

Outbound tracker pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~

The outbound tracker was the first unit timed. Its failing paths, and the
changes made for them, are these:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - path
     - change
   * - search request, CAM compare, hit entry's state, take, entry update
       and group clock request (-1,035 ps to ``group_req``, -315 ps to the
       entry flops)
     - The take is decided in the search cycle and acts one cycle later
       (see Crossing-snoop search below).
   * - every event, next state of all entries, compare with the current
       state and group clock request
     - A group's clock request comes from the decoded events and the drain
       conditions of its entries. Each event is decoded once from its entry
       index, and every entry reads its own bit.
   * - CompAck, writeback data, link responses and link data, the state
       check of their entry and group clock request (-437 ps from
       ``link_rsp_in``), and link data through the state check to the
       writeback FIFO pop, which yields the buffer's write port to link
       data (-364 ps once the paths above were fixed)
     - These inputs request the clock of their entry's group from the raw
       entry index (writeback data from every entry that waits for it),
       without the state check, and the writeback FIFO head requests its
       entry's clock whether or not it pops. A refused message or a held
       pop only runs one group clock for one cycle.
   * - retirement choice, hand-over fields of the chosen entry, owner
       resolution of the allocation and entry update (-5 ps, entry to entry)
     - The retiring entry is chosen one cycle ahead. The allocation of the
       choosing cycle, which may join the chosen entry's list, is applied to
       the registered hand-over fields.
   * - lowest free entry and allocation
     - The lowest free entry is found one cycle ahead from this cycle's free
       entries less the allocated one and plus the retired one, so one
       allocation per cycle is kept.
   * - ``cfg.socket_id``, ``cfg.isolated`` and ``link_usable``, dead
       entries, sends and group clock request (-362 ps once the search
       paths were fixed)
     - The reachable sockets are registered, so entries see a lost link or
       isolation one cycle late. The senders still gate their queue heads
       with the link status of the current cycle, so nothing is offered to
       a link after it falls.
   * - ``arb.valid`` to ``arb.pop`` (-204 ps, 16 endpoints)
     - The arbiter takes the lowest request at or above its pointer, else
       the lowest request, as two one-hot picks made straight from the
       request vector. The grant order is the same as before, and the pop
       no longer waits for a rotation and an index adder.

Crossing-snoop search
^^^^^^^^^^^^^^^^^^^^^

The search classifies every entry from its registered state as busy,
holding data or sent, and ANDs the classes with the CAM match lines. The
answer is registered as before, and so is the take, which acts on the entry
one cycle after the search. Between the search and the take, three events
could change what the answer should have been:

- A pull (LRSP_WB_PULL) that acts in the search cycle. The entry counts as
  sent, because a take in the next cycle would reach an entry that already
  sends its data to the home. The Sfax-SCB interface specification
  (Ordering and crossing rules) does not order a pull and a search that
  meet in one cycle, and the unit testbench accepts either answer in that
  cycle. A pull in the cycle after the search meets the take
  in one cycle, and the take wins as before.
- A take still in flight. Its entry counts as stale, so a second search of
  the line finds nothing to take.
- A dead link, ErrComp or completion that drains the entry to the done state
  in the search cycle. The entry still answers with its data, as it did when
  the take acted in the search cycle, and the take marks it in the done
  state. The retirement choice skips an entry with a take in flight, so the
  entry cannot retire before it owes the snoop data.

The snoop destination RAM is written from the registered take. An earlier
version that registered link responses and link data at the port instead
was timed at 53 failing endpoints, but failed ``filter_stale_tag`` (seed 6)
of the system tests and ``link_fatal`` and ``socket1_link_fatal`` of
``dv/out_tracker``. It was not kept, and those failures were not traced.
The version above keeps the link ports unregistered and passes every gate
test of ``dv/out_tracker`` and ``dv/sys``.

Results
^^^^^^^

Each figure comes from ``syn/run_synth.sh synth syn/config_sfx_out_tracker.mk``
with ``NUM_CORES=2``, on the unplaced netlist as described in Timing of each
unit.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 12 12 14

   * - RTL
     - cells
     - area (um\ :sup:`2`)
     - setup WC (ps)
     - hold BC (ps)
     - failing setup endpoints
   * - before the changes above (2bab3f4)
     - 114,590
     - 14,941
     - -1,034.8
     - +15.3
     - 1,408
   * - with the event decode, retirement and free-entry changes
     - 106,600
     - 14,088
     - -555.2
     - +2.3
     - 990
   * - with the search, input clock request and arbiter changes
     - 105,991
     - 14,090
     - -361.8
     - +2.3
     - 26
   * - with the reachable sockets registered
     - 106,666
     - 14,142
     - -363.6
     - +5.1
     - 8
   * - with the writeback FIFO head's clock request
     - 106,056
     - 14,090
     - -151.1
     - +5.1
     - 8

Seven of the eight endpoints left are group clock requests reached from
the entry index of link data or of a link response, through the raw entry
decode and the OR of every clock request of a group (worst -151.1 ps). These
are port-to-port paths, for which the 500 ps budgets at both ends leave
667 ps. In the bridge, link data and link responses come from the link
receiver's queue flops and ``group_req`` goes to the group's clock gate, so
there they have most of the period. Only a full-size duo timing run can
confirm that, and none has finished. The eighth starts at the allocation
stage's same-line flag and reaches ``group_req[3]`` through the wake-list
join (-40.2 ps).

Ten worst setup endpoints, slack in ps at WC, start point, then end point.

Before the changes (2bab3f4)::

   -1034.8  search.req_addr[37] -> group_req[5]
   -1034.7  search.req_addr[37] -> group_req[1]
   -1028.2  search.req_addr[37] -> group_req[4]
   -1028.2  search.req_addr[37] -> group_req[6]
   -1024.1  search.req_addr[17] -> group_req[0]
   -1022.4  search.req_addr[37] -> group_req[2]
   -1021.2  search.req_addr[37] -> group_req[7]
   -1020.5  search.req_addr[37] -> group_req[3]
   -353.1  cfg.socket_id[0] -> u_out_tracker.u_datapath.link_header[268]$_DFFE_PP_/D
   -350.7  cfg.socket_id[0] -> u_out_tracker.u_datapath.link_header[264]$_DFFE_PP_/D

With the event decode, retirement and free-entry changes::

   -555.2  search.req_addr[41] -> group_req[6]
   -524.6  search.req_addr[41] -> group_req[5]
   -520.6  search.req_addr[41] -> group_req[2]
   -510.3  search.req_addr[12] -> group_req[3]
   -477.8  search.req_addr[12] -> group_req[7]
   -448.9  cfg.isolated -> group_req[1]
   -444.9  search.req_addr[41] -> group_req[4]
   -437.2  link_rsp_in_data[5] -> group_req[0]
   -204.3  arb.valid[3] -> arb.pop[0]
   -204.3  arb.valid[3] -> arb.pop[10]

With the search, input clock request and arbiter changes::

   -361.8  cfg.socket_id[0] -> group_req[4]
   -351.7  cfg.socket_id[0] -> group_req[2]
   -337.6  cfg.socket_id[0] -> group_req[0]
   -304.2  cfg.socket_id[0] -> group_req[1]
   -296.8  cfg.socket_id[0] -> group_req[7]
   -281.8  cfg.socket_id[0] -> group_req[6]
   -274.6  cfg.socket_id[0] -> group_req[5]
   -249.3  cfg.socket_id[0] -> group_req[3]
   -13.2  cfg.socket_id[0] -> u_out_tracker.u_datapath.link_header[267]$_DFFE_PP_/D
   -5.2  cfg.socket_id[0] -> u_out_tracker.u_datapath.link_header[268]$_DFFE_PP_/D

With the reachable sockets registered (all eight failing endpoints)::

   -363.6  link_dat_in_data[259] -> group_req[3]
   -336.2  link_dat_in_data[260] -> group_req[0]
   -302.7  link_dat_in_data[259] -> group_req[6]
   -246.4  link_dat_in_data[259] -> group_req[7]
   -231.0  link_dat_in_data[260] -> group_req[1]
   -209.0  link_dat_in_data[260] -> group_req[5]
   -189.5  link_dat_in_data[259] -> group_req[2]
   -149.9  link_dat_in_data[260] -> group_req[4]

With the writeback FIFO head's clock request::

   -151.1  link_dat_in_data[262] -> group_req[5]
   -123.7  link_dat_in_data[262] -> group_req[7]
   -118.6  link_dat_in_data[262] -> group_req[2]
   -102.3  link_dat_in_data[262] -> group_req[1]
   -74.9  link_rsp_in_data[6] -> group_req[4]
   -72.3  link_rsp_in_data[6] -> group_req[6]
   -55.1  link_dat_in_data[262] -> group_req[0]
   -40.2  u_out_tracker.u_alloc.s2_same_line$_SDFF_PN0_/Q -> group_req[3]
   17.3  link_rsp_in_data[4] -> u_out_tracker.u_search.take_entry[2]$_DFFE_PP_/D
   17.4  link_rsp_in_data[4] -> u_out_tracker.u_search.take_entry[4]$_DFFE_PP_/D

The home's pull tag and the destination tag and meta of data taken by a
crossing snoop are written by one event and read only when a message is
built, so they are held in 1R1W RAM wrappers (64 x 8 bits twice, 64 x 10
bits) and read at the pick. A WbCancel is queued one cycle after its pick,
and its queue is one entry deeper for that. The line address, opcode,
requester and home socket are still held in flops, because the CAM, the
writeback data match (requester node and tag) and the dead-link check read
them in every entry each cycle, and a RAM copy for message building would
need one read port per sender.

The entry count is the parameter ``ENTRIES`` of ``sfx_out_tracker`` (64, the
only shipped size). The CAM and wake-list proof of
``dv/formal/sfx_out_track.sby`` runs at 4 entries (task ``cam4``, one entry in
each of the first four clock groups) and passes to a bounded depth of 12
cycles. With the changes above it took 184 s on a shared,
loaded machine, against 56 s before them and the 300 s limit of
``dv/formal/run.sh``. With the allocation stage's same-line bypass removed in
a copy (``owner_valid = s2_hit;`` in ``sfx_out_alloc.sv``, a deliberate test
bug) it fails ``a_one_owner`` at step 6. A run to depth 16
before these changes passed step 12 after 8.5 minutes and was stopped by its
15-minute limit in step 13. Task ``cam8`` (8 entries, depth 10) is set up but
was not run.

Two faults were found while the proof was first run at four entries. A
writeback beat that the agent repeated, or a cancel after the data, still
matched its entry while the first beat waited in the FIFO, and
when it left the FIFO it revived a retired entry. An agent that reused a tag
made two entries match and the OR of their indices named a third entry.
Beats are now checked against the beats already taken from the agent, and the
lowest matching entry is taken, so both cases are logged as errors instead.

Export snoop engine
~~~~~~~~~~~~~~~~~~~

The export snoop engine holds 80 contexts (64 self-snoops indexed by inbound
entry and 16 foreign snoops) and 32 eviction entries. In the first version
every context evaluated every event in its own next-state logic, and every
context that waited on an eviction compared the eviction's line with its
own through a 32-way multiplexer each cycle. The duo build with that
version did not get through ABC mapping.

We changed the following and kept every entry count, feature and throughput
of the specification:

- Each event that names one context is decoded once from its index: snoop
  acceptance, filter grant and response, link snoop grant, holder response
  and data, self-snoop data, answer, data job, data done, report and
  eviction service. What a filter response writes is worked out once from
  the responding context and the response. The decoded bit only selects the
  context that takes it.
- The line address, opcode, home node and home tag are loaded into their
  flops by the acceptance, and the hit way, owner and eviction index by the
  filter response. A context's next-state logic carries only its control
  state (state, masks, pending count, holders left, flags and backoff).
- An eviction entry keeps its line until it is free again, so a waiter no
  longer compares lines. It becomes ready when its entry has answered or is
  free, and it stays ready until it is served.
- The waiter to serve is picked one cycle ahead, and the pick leaves out the
  waiter being served. This takes the choice out of the path through the
  eviction take into the context and eviction entry flops.
- The eviction entries pick their snoop, WbReq and data job with a rotating
  mask instead of a loop that indexed the entries from the pointer.

The loaded fields stay in flops and not in a 1R1W RAM wrapper. Each of
them is read by more than one port (the home node and tag by the answer,
data job and report ports, the line address by the filter, link, answer and
search ports and by the bound checker), and the wrapper keeps arrays of up to 4,096 bits in flops. A RAM
copy per reader would therefore add flops and a registered pick to each
port without removing a multiplexer.

The foreign snoop entry count and the eviction entry count are the
parameters ``FOREIGN_ENTRIES`` and ``EVICTION_ENTRIES`` of
``sfx_export_snoop``, passed on to its parts. The defaults are
``XSNP_ENTRIES`` (16) and ``EVICT_ENTRIES`` (32) of ``sfx_pkg``, the only
shipped sizes. Elaboration stops on a foreign count above the filter's
foreign pin slots, on an eviction count that is not a power of two, and on
sizes for which the data buffer would not be 64 or 128 rows deep, the
depths that the RAM wrapper maps to a macro.

Size
^^^^

The counts below come from ``syn/size.tcl`` and ``syn/size_report.py`` with
``SIZE_TOP=sfx_export_snoop_unit``, ``--unit-parent sfx_export_snoop_unit``
and ``--allow-toplevel-iface-ports`` added to the slang call in a copy of
``syn/size.tcl``, so that the unit top elaborates. They are generic cells,
as in the ``make size`` table above, which was taken on an older commit with
the unit inside the duo build.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - part
     - first version (1287ff6)
     - events decoded once (2426065)
     - eviction pick ahead
   * - ``sfx_export_snoop`` own logic
     - 176,566
     - 52,792
     - 52,903
   * - ``sfx_export_evict``
     - 24,477
     - 20,704
     - 20,702
   * - ``sfx_export_answer``
     - 18,591
     - 18,591
     - 18,591
   * - ``sfx_export_filter_port``
     - 11,513
     - 11,518
     - 11,518
   * - ``sfx_export_search``
     - 6,329
     - 6,316
     - 6,316
   * - ``sfx_export_link_port``
     - 4,874
     - 4,874
     - 4,874
   * - ``sfx_export_data``
     - 3,476
     - 3,476
     - 3,476
   * - unit total
     - 245,826
     - 118,271
     - 118,380
   * - flops in the total
     - 16,028
     - 13,293
     - 13,301

Timing
^^^^^^

The unit was run as ``syn/run_synth.sh synth syn/config_sfx_export_snoop.mk``
with ``NUM_CORES=2`` and the set-up of the unit timing above. The first
version was not run, because in the full-size duo run its module alone had
been in ABC mapping for more than 2 hours, so it has no figures.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13
Sharer filter pipeline
~~~~~~~~~~~~~~~~~~~~~~

The failing paths of the sharer filter started at a client's way number
(``it.req_way``), went through the pinned-way check of a write into the
grant, and from the grant through the choice of client into the RAM address
(-304.5 ps). The client is now picked from the request bits and the
registered preference alone, and the pinned-way check only gates the grant.
A write refused because its way is still waking retries in the next cycle,
and the preference turns whenever both clients ask, granted or not, so a
refused write does not hold off the other client. Reads are never refused,
so the RAM enable and the aging and write-queue priorities do not wait for
the check either. One array access and one pin move per cycle are kept.

Two more changes touch the same unit:

- The pin table decodes each event (commit, release, move source and
  destination) once into a slot vector, and its reads select with one-hot
  vectors. Set, way and tag are read only at the slot of a checked write and
  at a move's source, and the other ports read the valid bit only.
- The client ports are driven by ``sfx_sharer_filter`` alone, with the
  arbiter and the response stage on plain ports. Since the arbiter and the
  response stage were split out of the filter, both took the client
  interfaces, and the synthesis frontend (slang with ``--keep-hierarchy``,
  as the flow runs it) gave each of them every output of the modport, so
  278 client output bits had two drivers, and a unit run of that RTL tied
  them to zero. ``make elab`` did not report them. The unit run of 2bab3f4
  predates the split and is not affected.

The set count is the parameter ``SETS`` of ``sfx_sharer_filter`` (2048 from
``FILTER_SETS``, the only shipped size), a power of two from 2 to
``FILTER_SETS``. The clients keep the entry of the shipped size. With fewer
sets, the line bits between the two set widths are stored as low tag bits,
so the RAM entry grows by those bits and each way needs a RAM of that shape
(the wrapper holds up to 4,096 bits in flops). The unit testbench runs the
shipped size only, because the ports of the bound checker have the shipped
widths, so a reduced build is not covered by a committed test.

Results
^^^^^^^

The figures come from ``syn/run_synth.sh synth syn/config_sfx_sharer_filter.mk``
with ``NUM_CORES=2``. The pin table alone was counted as Yosys generic gates
(``syn/size.tcl`` with ``sfx_filter_pin_table`` as the top and four read
ports).

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 12 12 14

   * - RTL
Inbound tracker pipeline
~~~~~~~~~~~~~~~~~~~~~~~~

The inbound tracker was timed next (table above, -875.0 ps). Its failing
paths, and the changes made for them, are these:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - path
     - change
   * - ``cfg.socket_id`` through the usable sockets and the requester's
       remote index, to ``group_req`` (-875.0 ps) and ``link_rsp_data``
       (-799.0 ps)
     - The socket map (which sockets are remote, and their remote indexes) is
       registered from the configuration. The usable sockets are registered
       from it, ``link_usable`` and ``cfg.isolated``, so a link that fails
       is seen one cycle later, as if it had failed then.
   * - request entry state, next state of every entry, compare with the
       current state and group clock request (-819 ps)
     - A group's clock request comes from the decoded events and the drain
       conditions of its entries. Each event is decoded once from its entry
       index, and the entry flops load on the same condition. The bound
       checker still checks that every change of an entry is covered.
   * - request entry state, lowest free entry, allocation and entry update of
       other groups (-315 ps)
     - The lowest free entry is found one cycle ahead from this cycle's free
       entries less the allocated one and plus the retired one, so one
       allocation per cycle is kept.
   * - CompAck table pointers to the filter request port (-446 ps), remote
       snoop pointers to the search request port (-332 ps)
     - Each port takes the first requesting entry at or after its pointer
       with a mask and one priority encoder, instead of adding the pointer
       to every index.
   * - request entry state to the CompAck table (-319 ps)
     - Not changed.

The unit was run again with these changes on commit 04f659c, in the same
way as the first run (``syn/run_synth.sh synth syn/config_sfx_in_tracker.mk``,
``NUM_CORES=2``), and neither run meets 600 MHz:

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 14 14 22

   * - ``sfx_in_tracker``
     - cells
     - area (um\ :sup:`2`)
     - setup WC (ps)
     - hold BC (ps)
     - failing setup endpoints
     - Yosys run time
   * - first version (1287ff6)
     - not run
     - not run
     - not run
     - not run
     - not run
     - over 2 hours in ABC
   * - events decoded once (2426065)
     - 151,467
     - 18,634
     - -399.7
     - -12.8
     - 1,896
     - 27 minutes
   * - eviction pick ahead
     - 150,875
     - 18,660
     - -294.6
     - -12.8
     - 1,514
     - 31 minutes

The run times include ABC mapping and were taken on a shared machine with
about three times as many jobs as cores. In the second run
``syn/report_synth.py`` stopped at an endpoint listed as failing with a
slack that prints as 0.0 ps (below zero before rounding), so the figures of
that row were read from ``sfx_timing.rpt`` and ``synth_stat.txt``.

At 2426065 two groups of flop-to-flop paths failed: 123 endpoints from the
eviction entries into the context flops (worst -156.1 ps) and 64 within the
eviction entries (-152.4 ps). Both ran from an eviction entry's state
through the choice of the waiter to serve, its eviction index and line and
the take into the flops. With the pick a cycle ahead no flop-to-flop path
fails, and the worst one has +295.6 ps (the served waiter to an eviction
entry).

The failing setup endpoints that are left all start or end at a port:

.. list-table::
   :header-rows: 1
   :widths: 50 15 15

   * - start and end
     - endpoints
     - worst (ps)
   * - ``filter.rsp_pin`` to the context flops and the lookup count
     - 1,264
     - -105.8
   * - ``link_dat_in`` to ``err``
     - 45
     - -294.6
   * - context flops and port pointers to ``link_snp``, ``filter.req_*``,
       ``fab_rsp_out`` and ``self_snoop_done`` data
     - 203
     - -170.8
   * - ``link_dat_in`` to the eviction entries
     - 2
     - -31.7

These were not changed. The filter drives ``rsp_pin`` from a flop, so in
the bridge the first group passes if that flop's clock-to-output and the
wire stay below 394 ps. The ``err`` group is the unit's error output, which
is left as it is. The output paths spend up to 1,338 ps inside the unit. A registered filter
request was built (picked a cycle ahead, held until taken, one request per
cycle). With it ``random_writeback`` (seed 707) stops at cycle 25,805 on the
filter checker's ``a_count_range``. In socket 1 an inbound writeback check
(pin 19) and a foreign snoop (pin 107) had both pinned the same valid entry
(set 21, way 11), which the crossing rules allow, and both wrote it invalid,
so the way's valid count was decremented twice. The registered request is
left out until the filter counts such writes once, and the output paths
are only timed in a full duo run.

The 256 failing hold endpoints are the link data bits that go from the
``link_dat_in`` port straight to the write data pins of the data buffer
macros (-12.8 ps at BC with the 30 ps minimum input delay). Hold is not
repaired before placement, so they are left to the layout flow.

Ten worst setup endpoints, slack in ps at WC, start point, then end point.

Events decoded once (2426065)::

   -399.7  u_unit.pointer_q[1][1]$_DFFE_PP_ -> link_snp_data[61]
   -393.0  u_unit.pointer_q[1][1]$_DFFE_PP_ -> link_snp_data[51]
   -385.7  u_unit.pointer_q[1][1]$_DFFE_PP_ -> link_snp_data[55]
   -385.7  u_unit.pointer_q[1][1]$_DFFE_PP_ -> link_snp_data[56]
   -384.7  u_unit.pointer_q[1][1]$_DFFE_PP_ -> link_snp_data[21]
   -384.4  u_unit.pointer_q[1][1]$_DFFE_PP_ -> link_snp_data[59]
   -384.4  u_unit.pointer_q[1][1]$_DFFE_PP_ -> link_snp_data[32]
   -384.4  u_unit.pointer_q[1][1]$_DFFE_PP_ -> link_snp_data[38]
   -384.4  u_unit.pointer_q[1][1]$_DFFE_PP_ -> link_snp_data[40]
   -384.4  u_unit.pointer_q[1][1]$_DFFE_PP_ -> link_snp_data[45]

Eviction pick ahead::

   -294.6  link_dat_in_data[260] -> err[48]
   -294.6  link_dat_in_data[260] -> err[50]
   -279.5  link_dat_in_data[260] -> err[0]
   -279.5  link_dat_in_data[260] -> err[10]
   -279.5  link_dat_in_data[260] -> err[11]
   -279.5  link_dat_in_data[260] -> err[12]
   -279.5  link_dat_in_data[260] -> err[13]
   -279.5  link_dat_in_data[260] -> err[14]
   -279.5  link_dat_in_data[260] -> err[15]
   -279.5  link_dat_in_data[260] -> err[16]

Ten worst hold endpoints at BC, the same in both runs::

   -12.8  link_dat_in_data[0] -> u_unit.u_data.u_buffer.g_macro.g_column[0].g_128x64.u_macro/wdata_in[0]
   -12.8  link_dat_in_data[10] -> u_unit.u_data.u_buffer.g_macro.g_column[0].g_128x64.u_macro/wdata_in[10]
   -12.8  link_dat_in_data[11] -> u_unit.u_data.u_buffer.g_macro.g_column[0].g_128x64.u_macro/wdata_in[11]
   -12.8  link_dat_in_data[12] -> u_unit.u_data.u_buffer.g_macro.g_column[0].g_128x64.u_macro/wdata_in[12]
   -12.8  link_dat_in_data[13] -> u_unit.u_data.u_buffer.g_macro.g_column[0].g_128x64.u_macro/wdata_in[13]
   -12.8  link_dat_in_data[14] -> u_unit.u_data.u_buffer.g_macro.g_column[0].g_128x64.u_macro/wdata_in[14]
   -12.8  link_dat_in_data[15] -> u_unit.u_data.u_buffer.g_macro.g_column[0].g_128x64.u_macro/wdata_in[15]
   -12.8  link_dat_in_data[16] -> u_unit.u_data.u_buffer.g_macro.g_column[0].g_128x64.u_macro/wdata_in[16]
   -12.8  link_dat_in_data[17] -> u_unit.u_data.u_buffer.g_macro.g_column[0].g_128x64.u_macro/wdata_in[17]
   -12.8  link_dat_in_data[18] -> u_unit.u_data.u_buffer.g_macro.g_column[0].g_128x64.u_macro/wdata_in[18]
   * - before (2bab3f4)
     - 70,404
     - 62,548
     - -304.5
     - +20.0
     - 112
   * - after
     - 58,950
     - 61,839
     - -116.6
     - +20.0
     - 16

All 16 failing endpoints are the write enables of the way macros, reached
from a client's request valid through the choice between a client read and
a write-queue drain. Eight logic cells take 237 ps after the 500 ps input
budget. A buffer of 306 ps and an OR3 of 591 ps, which drive heavy loads
that timing before placement does not repair, make up most of the rest.
This path was not changed.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - ``sfx_filter_pin_table``
     - generic cells
     - flops
     - array bits
   * - before
     - 63,182
     - 5,880
     - 5,520
   * - after
     - 57,863
     - 5,880
     - 5,520

The pin table is still held in flops. Its slot state was not moved into a
1R1W RAM wrapper: the tag and the occupied bit are read at two slots in one
cycle (the checked write and a move's source) and written at two (a commit
and a move's destination), and a move reads and writes in the cycle it is
accepted. Most of the remaining cells are the two 120-slot selects of set,
way and tag and the slot write multiplexers.

Ten worst setup endpoints, slack in ps at WC, start point, then end point.

Before the changes (2bab3f4)::

   -304.5  it.req_way[0] -> g_way[0].u_ram.g_macro.g_column[0].g_2048x39.u_macro/addr_in[0]
   -304.5  it.req_way[0] -> g_way[0].u_ram.g_macro.g_column[0].g_2048x39.u_macro/addr_in[2]
   -304.5  it.req_way[0] -> g_way[0].u_ram.g_macro.g_column[0].g_2048x39.u_macro/addr_in[7]
   -304.5  it.req_way[0] -> g_way[10].u_ram.g_macro.g_column[0].g_2048x39.u_macro/addr_in[0]
   -304.5  it.req_way[0] -> g_way[10].u_ram.g_macro.g_column[0].g_2048x39.u_macro/addr_in[2]
   -304.5  it.req_way[0] -> g_way[10].u_ram.g_macro.g_column[0].g_2048x39.u_macro/addr_in[7]
   -304.5  it.req_way[0] -> g_way[11].u_ram.g_macro.g_column[0].g_2048x39.u_macro/addr_in[0]
   -304.5  it.req_way[0] -> g_way[11].u_ram.g_macro.g_column[0].g_2048x39.u_macro/addr_in[2]
   -304.5  it.req_way[0] -> g_way[11].u_ram.g_macro.g_column[0].g_2048x39.u_macro/addr_in[7]
   -304.5  it.req_way[0] -> g_way[12].u_ram.g_macro.g_column[0].g_2048x39.u_macro/addr_in[0]

After the changes::

   -116.6  it.req_valid -> g_way[0].u_ram.g_macro.g_column[0].g_2048x39.u_macro/we_in
   -116.6  it.req_valid -> g_way[10].u_ram.g_macro.g_column[0].g_2048x39.u_macro/we_in
   -116.6  it.req_valid -> g_way[11].u_ram.g_macro.g_column[0].g_2048x39.u_macro/we_in
   -116.6  it.req_valid -> g_way[12].u_ram.g_macro.g_column[0].g_2048x39.u_macro/we_in
   -116.6  it.req_valid -> g_way[13].u_ram.g_macro.g_column[0].g_2048x39.u_macro/we_in
   -116.6  it.req_valid -> g_way[14].u_ram.g_macro.g_column[0].g_2048x39.u_macro/we_in
   -116.6  it.req_valid -> g_way[15].u_ram.g_macro.g_column[0].g_2048x39.u_macro/we_in
   -116.6  it.req_valid -> g_way[1].u_ram.g_macro.g_column[0].g_2048x39.u_macro/we_in
   -116.6  it.req_valid -> g_way[2].u_ram.g_macro.g_column[0].g_2048x39.u_macro/we_in
   -116.6  it.req_valid -> g_way[3].u_ram.g_macro.g_column[0].g_2048x39.u_macro/we_in
   * - before the changes (first run above)
     - 184,746
     - 24,656
     - -875.0
     - +5.1
     - 5,491
   * - with the changes (04f659c)
     - 184,550
     - 24,554
     - -460.4
     - +15.3
     - 5,817

The configuration no longer appears in a failing path. More endpoints fail,
but by less. The worst paths now start at request entry state and end at
``group_req`` (-460.4 ps) through a port pick and its event decode, at the
filter move port (-380.8 ps), at the CompAck table (-187.3 ps) and at the
entry flops of every group (-191.1 ps). Each goes through a port pick that is
still made in the cycle it acts. Port-to-port paths from ``link_rsp_in`` to
``err`` fail by up to -355.3 ps. The CompAck table no longer fails into the
filter request port, and the remote snoop entries fail only into
``fab_snp_out_data`` (-63.6 ps).

Ten worst setup endpoints after the changes (slack in ps at WC, start point,
then end point)::

   -460.4  u_req_entries.g_group[5].group_q[1][124] -> group_req[3]
   -459.8  u_req_entries.g_group[7].group_q[0][372] -> group_req[2]
   -450.8  u_req_entries.g_group[5].group_q[1][124] -> group_req[1]
   -414.1  u_req_entries.g_group[7].group_q[0][372] -> group_req[0]
   -393.5  u_req_entries.g_group[5].group_q[1][124] -> group_req[5]
   -393.5  u_req_entries.g_group[2].group_q[1][125] -> group_req[6]
   -380.8  u_req_entries.g_group[2].group_q[1][125] -> filter.move_addr[29]
   -380.8  u_req_entries.g_group[2].group_q[1][125] -> filter.move_addr[13]
   -378.4  u_req_entries.g_group[2].group_q[1][125] -> filter.move_addr[30]
   -377.8  u_req_entries.g_group[2].group_q[1][125] -> filter.move_addr[1]

The ten worst before the changes are those of ``sfx_in_tracker`` in the list
above.

We did not move request entry state into RAM. The fields that are read at
one index at a time (the requester's tag, the self-snoop result, the home's
grant and tags, the CompAck table index) are read by up to three ports in
the same cycle, each at the entry it picks in that cycle. A 1R1W RAM needs the
pick one cycle ahead and a copy for each reader, and none of the port picks
other than the free entry is made ahead yet. The filter and search request
ports are not registered either. What was removed is state that no path
needs: two beat flags that were written and never read, the 39-bit filter
entry that a writeback check kept, and the requester's remote index, which
now comes from the socket map. A writeback check keeps only the holders and
the owner, in the fields of the self-snoop result, which a writeback never
uses.

``make size`` on commit 04f659c gives the inbound tracker 160,128 cells,
18,780 flops and 17,748 array bits, and ``sfx_in_req_entries`` alone 67,787
cells and 8,112 array bits. The figures in the size table above (180,188 and
92,788 cells, 10,794 array bits) were measured on the older commit 43c3654.
The mapped cell count of the unit run barely moved (184,746 to 184,550).

The entry count, the CompAck table size and the remote snoop entry count are
the parameters ``ENTRIES``, ``ACK_SLOTS`` and ``SNOOP_ENTRIES`` of
``sfx_in_tracker`` (64, 40 and 32, the only shipped sizes). Tags, pin slots
and the buffer macros are laid out for these sizes, so elaboration stops on a
larger value or on one that the clock groups or the snoop buffer cannot take.
Only the shipped sizes are tested.

Full duo synthesis
~~~~~~~~~~~~~~~~~~

``make synth`` has completed twice for the full-size duo build, both times
with ``NUM_CORES=2`` on a machine shared with simulation jobs. The first run
was made on commit 1287ff6, before the unit changes described above. The
second was made on commit 68c8b08, after the export snoop engine, inbound
tracker, outbound tracker and filter changes, the strap flop and the filter
port fix below, but before the read latency bypasses and the later fixes.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - item
     - first run (1287ff6)
     - second run (68c8b08)
   * - synthesis time, peak memory
     - 69 min, 2.6 GB
     - 74 min, 2.7 GB
   * - cells, area (um\ :sup:`2`)
     - 519,917, 71,666.6
     - 662,204, 142,673.5
   * - sequential area (um\ :sup:`2`)
     - 24,579.0
     - 29,675.0
   * - macros
     - 16 x fakeregfile_128x64, 5 x fakeregfile_64x64 (filter macros missing)
     - 16 x fakeram7_2048x39, 16 x fakeregfile_128x64, 5 x fakeregfile_64x64
   * - arrays in flops above 4,096 bits
     - ``u_in_tracker.u_ack_table.entry_q``, 64 x 85
     - ``u_in_tracker.u_ack_table.entry_q``, 64 x 85
   * - worst setup slack at WC, data pins
     - -1,069.1 ps, 15,397 failing endpoints
     - -768.1 ps, 10,514 failing endpoints
   * - worst hold slack at BC, data pins
     - -1.9 ps, 94 failing endpoints
     - -1.9 ps, 99 failing endpoints

The macro list of the first run is wrong, and its figures must not be read as
the size of the bridge. ``make elab`` finds 16 x fakeram7_2048x39 for the filter,
but the netlist has none. In that commit the filter's arbiter and response
stage both took the server modport of the client interfaces, and the slang
frontend of the flow gave each of them every output of the modport, so the
client outputs had two drivers. A unit run of the filter showed them resolved
to zero, which leaves the RAM outputs unused, and that is the likely reason
why synthesis removed the macros. Only the filter's top module drives those
ports now, and the second run has the 16 filter macros. ``make elab``
flattens before its checks and did not see the double driver.

The worst setup paths of the first run start at the ``socket_id`` strap (-1,069 ps
into the power manager's group count, -962 ps into the outbound tracker's
link header), at the inbound tracker's remote snoop search pointer through
the outbound tracker's CAM into its entries (-817 ps), and at
``fab_req_in`` into the request queues (-515 ps). The strap is now sampled
into a flop in the configuration block. The hold failures run from the link
receiver's payload flops straight into the export snoop data buffer macro
(-1.9 ps) in both runs. Hold repair after placement is expected to fix them,
but no layout of the bridge has been run.

In the second run every failing endpoint starts at a flop except 99 from
``fab_req_in`` (-296.7 ps into the request queues and the fabric port's error
port, -209.7 ps into the power manager's wake). The failing groups are these:

.. list-table::
   :header-rows: 1
   :widths: 45 15 15 25

   * - path
     - endpoints
     - worst (ps)
     - proposed change
   * - export snoop filter port pick (``pointer_q``) through the filter
       arbiter into the macro address
     - 208
     - -768.1
     - the export snoop engine now registers its filter request a cycle
       after the pick (after the second run, not yet timed). The change had
       failed ``sys/random_writeback`` before the filter count fix (RR-10)
   * - inbound request entries into other entries, the CompAck table, the
       pin table and the power manager
     - 9,441
     - -299.7
     - make the remaining picks a cycle ahead, as the free-entry pick
   * - export snoop filter port pick into its own contexts and the filter's
       check registers
     - 534
     - -277.4
     - the registered filter request of the first row
   * - ``fab_req_in`` into the request queues
     - 99
     - -296.7
     - register the decoded request before the queue write
   * - inbound remote snoop entries into the outbound tracker's search
     - 18
     - -209.1
     - register the search request at the inbound tracker

The ten worst setup endpoints of the second run are all
``u_export_snoop.pointer_q[0][4]`` to ``addr_in[5]`` (-768.1 ps) and
``addr_in[10]`` (-762.8 ps) of the 16 filter macros. In the first run they were
``socket_id[0]`` into the power manager's group count (-1,069.1 ps to
-965.4 ps) and into the outbound tracker's link header and pull tag RAM
(-961.9 ps to -938.5 ps). ``make synth`` writes the full list of failing
groups into ``sfx_summary.txt`` beside the reports.

Unit layout
~~~~~~~~~~~

``syn/run_synth.sh pnr syn/config_sfx_link_crc16.mk``, the first unit of
``make pnr``, ran through the whole flow. Timing is taken after routing with
extracted parasitics and propagated clocks.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - item
     - ``sfx_link_crc16``
   * - cells after synthesis
     - 1,063 (XOR and XNOR cells), 175.2 um\ :sup:`2`
   * - cells after layout, without fill cells
     - 1,367 logic cells and port buffers and 258 tap cells,
       205 um\ :sup:`2`, 26 % of the core
   * - router DRC violations
     - 0
   * - unrouted nets
     - none
   * - worst setup slack at WC
     - +173.2 ps (``message[223]`` to ``crc[11]``)
   * - worst hold slack at BC
     - +88.4 ps (``message[257]`` to ``crc[3]``)

The CRC tree meets 600 MHz at the slow corner inside the 667 ps that the port
budgets leave it. In the link it sits between flops and gets the whole period.

Read latency
------------

``sys/lat_read`` (run by ``make test``) measures the unloaded cross-socket
read on duo. A caching agent of socket R (socket 0) reads a line homed at
socket H (socket 1), first a line that the filter holds with R as its only
sharer, so the self-snoop is answered from the filter, and then a line that
needs a filter allocation. The time runs from the read at R's fabric port
(``fab_req_in_valid``) to the last data beat at R's fabric port
(``fab_dat_out_valid``). The PHY model takes 12 cycles each way and the home
agent model 40 cycles.

Both reads now take 130 cycles, down from 133. The test leaves the link idle
for 200 cycles before each read, which is longer than the default
``STANDBY_IDLE`` of 64, so every measured read finds the link in standby and
waits 31 cycles for the PHY model's standby exit of 32 cycles. The other 99
cycles are the read itself. The budget of 86 cycles assumes an active link.
``sys/lat_read_active`` runs the same reads with ``CTRL.pm_enable`` cleared
on both sockets, so the link stays active, and measures 99 cycles for both.

Stages
~~~~~~

We took the stage times from a waveform dump of ``sys/lat_read`` (seed 1),
before and after the changes below. The table follows the filter-hit read,
and the allocation read has the same times. Each stage ends where the next
one starts, and the cycles are counted at the first beat of a line except in
the last row.

.. list-table::
   :header-rows: 1
   :widths: 30 40 10 10 10

   * - stage
     - ends when
     - budget
     - before
     - now
   * - fabric ingress and request queue
     - the allocation arbiter takes the request (``arb.pop``)
     - 4
     - 1
     - 1
   * - outbound allocation
     - the entry's link request is picked for sending
     -
     - 3
     - 3
   * - outbound send
     - the request is offered to the link switch
     -
     - 1
     - 1
   * - link wake from standby
     - the link is active again
     - none
     - 31
     - 31
   * - link transmit queue and packing
     - the control flit leaves on ``phy_tx_flit``
     - 16
     - 2
     - 2
   * - PHY
     - the flit arrives on ``phy_rx_flit`` at H
     -
     - 12
     - 12
   * - link receive and unpack
     - the request leaves H's link receiver
     -
     - 3
     - 2
   * - link switch
     - the request is offered to the inbound tracker
     -
     - 0
     - 0
   * - inbound allocation
     - the proxy request is offered to the fabric port
     - 3
     - 3
     - 3
   * - proxy request out of the fabric port
     - ``fab_req_out_valid`` at H
     -
     - 1
     - 1
   * - home agent
     - the first data beat arrives on ``fab_dat_in_valid``
     - 42
     - 41
     - 41
   * - data into the inbound tracker
     - the beat is offered to the inbound tracker
     - 18
     - 3
     - 1
   * - inbound tracker
     - the beat is offered to the link switch
     -
     - 7
     - 7
   * - data out over the link
     - the first data flit leaves on ``phy_tx_flit``
     -
     - 4
     - 4
   * - PHY
     - the flit arrives at R
     -
     - 12
     - 12
   * - link receive
     - the beat leaves R's link receiver
     -
     - 2
     - 2
   * - outbound tracker
     - the beat is offered to the fabric port
     - 3
     - 5
     - 5
   * - delivery beats
     - the second beat leaves on ``fab_dat_out_valid``
     -
     - 2
     - 2
   * - total
     -
     - 86
     - 133
     - 130

A budget stands beside the first stage of its group, and the group runs to
the next budget. Without the wake the groups take
5, 16, 4, 41, 26 and 7 cycles against budgets of 4, 16, 3, 42, 18 and 3.

The home agent snoops the bridge in the cycle after the proxy request. The
self-snoop reaches the export snoop engine one cycle after it arrives (three
before), the engine looks up the filter and answers in five cycles, and the
answer leaves one cycle later, so it is answered 33 cycles before the data
and does not add to the read.

Changes
~~~~~~~

These changes shortened the read:

- The fabric port's RAM FIFOs (the data ingress and the self-snoop queue)
  hand a push that finds them empty, with no read in flight, straight to
  their three-entry output stage. The RAM write and read are skipped, which
  saves two cycles.
- A receive queue that is empty offers the first header of a flit in the
  cycle it is written and keeps it only when it is not taken, which saves
  one cycle for requests, snoops and responses.
- A header offered to the transmitter while all three header queues are
  empty goes into the control flit of that cycle, in the slot of its VC,
  instead of waiting one cycle in its queue. A back-invalidation alone
  still waits for a full flit or its time-out. This saves one cycle on an
  active link. In ``sys/lat_read`` the request waits in the queue for the
  link's wake anyway, so the saving does not show there.

The link units still meet 600 MHz before placement: ``sfx_link_tx`` at
+235.2 ps and ``sfx_link_rx`` at +464.5 ps of setup slack at WC (see the
timing table). The worst path of the transmitter now runs from an offered
header through the flit choice to ``seq_sent``. The efficiency tests keep
their targets: ``sys/eff_fresh`` 100.00 %, ``sys/eff_evicting`` 85.72 % and
``sys/eff_max_latency`` 97.83 %.

We also tried checking a received flit in its arrival cycle, with the
receiver's accept register as the first flop behind the PHY input. It saved
one more cycle in each direction and met timing (``sfx_link_rx`` at
+373.7 ps, the CRC path from ``phy_rx_flit`` to the expected sequence
number being the worst), but together with the receive queue forward it made
the ``link_order`` proof of ``make formal`` run ten times as long as before
(203 s against 20 s on the same machine), close to the proof's 300 s
limit. It is left out, and the receiver keeps its input register.

The remaining stages above their budget sit in the trackers. The inbound
tracker takes 7 cycles from the first data beat to the link, because it
writes both beats into its buffer and starts the link job only after the
second. The outbound tracker takes 5 cycles from the first link beat to
the fabric port, for the same reason. Outbound allocation takes 4 cycles
where 3 remain in its budget, and inbound allocation with the proxy request
4 where 3 are budgeted.

Not yet run
-----------

- The ``sfx_out_alloc`` layout, which is set up in
  ``syn/config_sfx_out_alloc.mk`` and is the second unit of ``make pnr``.
- Layout of every unit with interface ports. The unit tops of
  ``syn/wrap`` serve synthesis and timing and have no die size.
- Unit timing of the units not listed in the timing table.
- The outbound tracker's address, opcode, requester and home socket are not
  in a RAM (see Outbound tracker pipeline).
- The gate-level top-level test of the synthesized netlist and the check that
  it leaves reset with every control output known.
