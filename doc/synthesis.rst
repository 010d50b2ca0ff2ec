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
     - 16512
     - The export snoop context array (see below) must stay in flops.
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

The figures below were measured by ``make size`` on commit 43c3654 (the
outbound tracker changes below, merged with main). The run took 19 minutes.
On commit 2bab3f4, before those changes, the outbound tracker had 91,783
cells, 10,426 flops and 2,957 array bits.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - unit
     - cells
     - flops
     - array bits
   * - ``sfx_export_snoop``
     - 228,616
     - 11,275
     - 13,727
   * - ``sfx_in_tracker``
     - 180,188
     - 20,725
     - 19,750
   * - ``sfx_out_tracker``
     - 85,545
     - 11,233
     - 4,690
   * - ``sfx_sharer_filter``
     - 69,719
     - 7,681
     - 6,236
   * - ``sfx_link`` (one link)
     - 45,647
     - 16,342
     - 13,828
   * - ``sfx_fabric_port``
     - 36,514
     - 16,385
     - 15,040
   * - ``sfx_cfg``
     - 4,877
     - 1,181
     - 568
   * - ``sfx_power_mgr``
     - 3,688
     - 145
     - 7
   * - ``sfx_link_switch``
     - 472
     - 10
     - 0
   * - ``sfx_duo`` total
     - 655,270
     - 84,977
     - 73,846

The architecture expects about 150,000 cells for duo. The generic count is
4.4 times that. Mapping does not bring it down: in the unit runs below the
mapped count came out close to the generic count or above it (outbound
tracker 106,600 mapped cells from 85,545 generic ones, link receiver 71,155
from 32,520). The largest parts are these:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - module
     - cells
     - main contents
   * - ``sfx_export_snoop`` own logic
     - 199,717
     - the 128 snoop contexts and their per-context logic
   * - ``sfx_in_req_entries``
     - 92,788
     - inbound entry state, 10,794 array bits
   * - ``sfx_filter_pin_table``
     - 58,974
     - pin slots, 5,152 array bits
   * - ``sfx_link_rx``
     - 32,520
     - receive queues, 11,868 array bits
   * - ``sfx_fabric_ram_fifo`` (2)
     - 22,168
     - 10,960 array bits, below the macro limit
   * - ``sfx_out_entry_ctrl``
     - 20,727
     - next state of the 64 outbound entries
   * - ``sfx_export_evict``
     - 19,100
     - eviction entries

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
     - 106,600
     - 14,088
     - -555.2
     - +2.3
     - 990
   * - ``sfx_out_tracker`` with the search fix (not committed)
     - 108,376
     - 14,390
     - -464.3
     - +30.5
     - 53
   * - ``sfx_sharer_filter``
     - 70,404
     - 62,548
     - -304.5
     - +20.0
     - 112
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

In the outbound tracker and the sharer filter every failing endpoint starts
at a port, and the link units have none. The inbound tracker also fails from
flop to flop:
1,144 of its failing endpoints start at the state of its request entries
(worst -319 ps into the CompAck table, -315 ps into other entry groups and
-819 ps to ``group_req``), and others start at the CompAck table's pointers
and the remote snoop pointers and end at its filter and search request ports
(-446 ps and -332 ps).

Units not run:

- ``sfx_export_snoop``: not started. Its flattened netlist is larger than the
  inbound tracker's, and in the full-size duo run of the same flow the ABC
  mapping of its module alone had run for more than 2 hours, far beyond
  the 40 minutes allowed for one unit here.

Ten worst setup endpoints
^^^^^^^^^^^^^^^^^^^^^^^^^

Slack in ps at WC, start point, then end point.

``sfx_out_tracker`` before the changes (2bab3f4)::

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

``sfx_out_tracker`` with the changes::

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

``sfx_sharer_filter``::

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
     - The clock request no longer waits for the next-state compare (next
       row), which leaves -555 ps. The fix below was built and timed but is
       not committed, because tests failed with it.
   * - every event, next state of all entries, compare with the current
       state and group clock request
     - A group's clock request comes from the decoded events and the drain
       conditions of its entries. Each event is decoded once from its entry
       index, and every entry reads its own bit.
   * - retirement choice, hand-over fields of the chosen entry, owner
       resolution of the allocation and entry update (-5 ps, entry to entry)
     - The retiring entry is chosen one cycle ahead. The allocation of the
       choosing cycle, which may join the chosen entry's list, is applied to
       the registered hand-over fields.
   * - lowest free entry and allocation
     - The lowest free entry is found one cycle ahead from this cycle's free
       entries less the allocated one and plus the retired one, so one
       allocation per cycle is kept.
   * - ``cfg.socket_id`` and ``link_usable``, dead entries, link data engine
       pick and header (-353 ps), link request and response queues (-47 ps)
     - Not changed. In the bridge these start at configuration and link
       status registers, where the 500 ps port budget does not apply. Only
       a full-size duo timing run can confirm that, and none has finished.
   * - ``arb.valid`` to ``arb.pop`` (16 endpoints)
     - Not changed. This is the port-to-port path of the allocation arbiter,
       which in the bridge runs from the fabric port's request queues back
       to their pop inputs.

With the committed changes every failing setup endpoint starts at a port
of the unit (the search request, ``cfg``, ``link_rsp_in`` or ``arb.valid``),
and no path from flop to flop fails.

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
cycles in 56 s. With the allocation stage's same-line bypass removed in a copy
(``owner_valid = s2_hit;`` in ``sfx_out_alloc.sv``, a deliberate test bug) it
fails ``a_one_owner`` at step 6. A run to depth 16 passed step 12 after 8.5
minutes and was stopped by its 15-minute limit in step 13, so the proof holds
to depth 12 in the regular run and to depth 13 in that one. Task ``cam8`` (8
entries, depth 10) is set up but was not run.

The search fix decides the take in the search cycle and applies it one
cycle later, and registers link responses and link data at the port, so a
pull and a take still meet in one cycle and the take wins as before. The
answer counts the take and the link response that act in the search cycle.
Timed before the merge of main and without the guard described below, it
cut the unit's failing setup endpoints from 990 to 53 (table above). It is not committed, for these
reasons:

- On the branch before the merge of main, it passed the 30 gate tests of
  ``dv/out_tracker``, and ``filter_stale_tag`` (seed 6) stopped at cycle
  38,267 on the export snoop checker's ``a_victim_not_pinned`` (an eviction
  victim pinned by a snoop context). This was not traced to its cause.
- Reading it showed a hole: an entry drained to the done state in the cycle
  its take acts could retire before the snoop data leaves. With the retirement
  choice also skipping an entry whose take is in flight, and on the merged
  main, all 21 system gate tests passed, but ``link_fatal`` and
  ``socket1_link_fatal`` of ``dv/out_tracker`` ended with snoop data owed.

Two faults were found while the proof was first run at four entries. A
writeback beat that the agent repeated, or a cancel after the data, still
matched its entry while the first beat waited in the FIFO, and
when it left the FIFO it revived a retired entry. An agent that reused a tag
made two entries match and the OR of their indices named a third entry.
Beats are now checked against the beats already taken from the agent, and the
lowest matching entry is taken, so both cases are logged as errors instead.

Full duo synthesis
~~~~~~~~~~~~~~~~~~

The figures below describe the first full-size run. They come from the
flow's ``synth`` target with ``syn/config.mk``, the step that ``make synth``
runs first. The file list was
``rtl/sfx_duo.f`` with ``rtl/sfx_in_req_entries.sv`` added, because the list
did not yet name that file.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - item
     - result
   * - elaboration with slang (``SYNTHESIS`` defined)
     - passed, no errors
   * - arrays in flops above 4,096 bits
     - one: ``u_bridge.u_export_snoop.ctx_q``, 128 x 129 = 16,512 bits
       (``rtl/sfx_export_snoop.sv``, line 78)
   * - generic gates handed to ABC for mapping
     - 591,314
   * - ABC mapping
     - not finished after 40 minutes, run stopped
   * - Yosys time and memory up to the stop
     - 81 minutes on one core, 2.6 GB peak
   * - cell count, area, macro list, timing
     - not measured (the netlist was not written)

With the flow's default limit of 4,096 bits the run stops at its memory check
on ``ctx_q``. The array holds the state of every export snoop context, and
every context reads its own entry each cycle, so it cannot move into a RAM
macro. ``SYNTH_MEMORY_MAX_BITS`` is raised to exactly its size so that any
other large array still stops the run.

The 591,314 generic gates are about four times the 150,000 cells that the
architecture expects for duo. They are AND, OR, XOR and multiplexer primitives
before mapping, and mapping to ASAP7 cells will merge some of them, but the
gap is large enough that the size of each unit must be found before a full
duo synthesis can finish in a normal run. The ABC input netlist names no
instances, so this run cannot tell which unit holds the gates.

A second full-size run, ``make synth`` on commit 2bab3f4 with
``SYNTH_HIERARCHICAL=1`` (``SYNTH_MINIMUM_KEEP_SIZE=1000``) and
``NUM_CORES=2``, keeps the modules and maps each one with ABC on its own.
After 2 hours 33 minutes it was still in ABC mapping, with no netlist, so it
gives no cell count, area, macro list or timing. ABC had mapped the first
eight modules in name order (the address decoders, ``sfx_cfg``,
``sfx_cfg_err_log``, the ``sfx_duo`` top level, ``sfx_export_evict`` and
``sfx_export_search``) and had been mapping ``sfx_export_snoop`` for 2 hours
11 minutes (1 hour 30 minutes of CPU time). The flow's log prints no gate counts
in this mode. The ABC input file of ``sfx_export_snoop`` holds 204,685 gates.

That run uses the timing script from before the fix, so its timing step will
stop on the missing helper procedures unless it is run again with the script
of ``syn/run_synth.sh``.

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

- A full duo synthesis to a netlist, so there is no cell count, area, macro
  list or timing for ``sfx_duo``, and no list of paths that miss 600 MHz.
- The ``sfx_out_alloc`` layout, which is set up in
  ``syn/config_sfx_out_alloc.mk`` and is the second unit of ``make pnr``.
- Layout of every unit with interface ports. The unit tops of
  ``syn/wrap`` serve synthesis and timing and have no die size.
- Unit timing of the units not listed in the timing table, and a timing run
  of the outbound tracker with its search fix after the guard and the merge.
- The outbound tracker's address, opcode, requester and home socket are not
  in a RAM (see Outbound tracker pipeline).
- The gate-level top-level test of the synthesized netlist and the check that
  it leaves reset with every control output known.
