Synthesis and layout
====================

The bridge is synthesized, timed and laid out with the stock OpenROAD flow
scripts on the ASAP7 PDK. Both builds have one clock (``clk``) with a target
of 600 MHz, a period of 1667 ps. RAMs above 4,096 bits are ASAP7 fakeram and
fakeregfile macros behind the RAM wrappers, and the tracker group clock gates
are the library's ICG cell behind the clock-gate wrapper. Both are selected by
``SYNTHESIS``, which the flow's slang frontend defines.

We synthesize and time the full duo build in one piece (``make synth``), but
lay it out unit by unit (``make pnr``), because it is far above the 40,000
cells that one layout run can take on the build machines.

Flow set-up
-----------

Every run reads ``syn/config.mk`` and ``syn/constraints.sdc``. A unit config
``syn/config_<unit>.mk`` sets the top, in some cases a flat-port unit top,
reduced entry or set counts and a die size, and then includes
``syn/config.mk``, so sources, constraints and flow settings are the same for
every unit.

=========================  ================================  =================================================
setting                    value                             reason
=========================  ================================  =================================================
``VERILOG_FILES``          ``rtl/sfx_duo.f`` without         The Liberty views stand for the fakeram models.
                           ``rtl/macros/``, plus the unit    Include folders and defines come from the list,
                           top (``UNIT_WRAPPER``)            and a nested list or a library option (``-f``,
                                                             ``-F``, ``-v``, ``-y``) stops the run.
``SYNTH_HDL_FRONTEND``     ``slang``                         The RTL uses interfaces, packages and structs.
``SYNTH_SLANG_ARGS``       ``--allow-toplevel-iface-ports``  A unit top can keep interfaces that take no type
                                                             parameter as ports.
``SYNTH_ARGS``             ``-noabc``                        Adders have been seen to become slow ripple
                                                             chains without it.
``ADDER_MAP_FILE``         empty                             Adders are built by the flow's Kogge-Stone carry
                                                             map, not from full-adder cells.
``SYNTH_MEMORY_MAX_BITS``  5440                              The CompAck table's ``entry_q`` (64 x 85 bits as
                                                             Yosys counts it) is compared by the line CAM
                                                             every cycle and must stay in flops, so the limit
                                                             is exactly its size.
``ADDITIONAL_LIBS``        fakeram7_2048x39,                 The macros behind the RAM wrappers, with their
                           fakeram7_64x256,                  LEF views in ``ADDITIONAL_LEFS``.
                           fakeregfile_64x64,
                           fakeregfile_128x64
``GDS_ALLOW_EMPTY``        ``fake.*``                        The macros have no layout.
``CORNER``, ``CORNERS``    WC for mapping, WC and BC         The macro Liberty views have one corner, which is
                                                             read at both.
``CORE_UTILIZATION``       40 % when no die is set           The fabric port config sets 30 %.
``PLACE_DENSITY``          0.60
``MACRO_PLACE_HALO``       2 2
``NUM_CORES``              ``nproc``, at most 2, unless set  The build machines are shared.
=========================  ================================  =================================================

Constraints
-----------

Every port is timed against ``clk``. ``sfx_link_crc16`` has no clock and is
timed port to port against a virtual clock of the same period. The period is
a literal in ``syn/constraints.sdc`` because the flow reads it from that line.

================================  ========  ========  =====================================================
ports                             max (ps)  min (ps)  reason
================================  ========  ========  =====================================================
inputs except ``clk``, ``rst_n``  500.1     30        The fabric, the PHY adapter and the APB bridge keep
                                                      30 % of the period for their own logic and wire. The
                                                      minimum is the fastest clock-to-output of an ASAP7
                                                      flop at the fast corner (about 34 ps), rounded down.
outputs                           500.1     -10       The same 30 %. The minimum covers a receiving flop
                                                      with no logic in front of it (hold up to about 6 ps
                                                      at the fast corner).
``rst_n``                         500.1     30        Not constrained before placement, see below.
================================  ========  ========  =====================================================

Every input except the clock is driven by a ``BUFx2_ASAP7_75t_R``, and every
output carries 4 fF. There are no false paths, multicycle paths or other
timing exceptions.

The port delays are taken from the clock arrival at one flop of the unit that
``clk`` drives directly (``-reference_pin``), not from the ideal clock edge.
In the bridge the flop on the other side of a port sits on the same clock
tree. Taken from the ideal edge, every input would have to cover the whole
insertion delay of the unit's tree in hold after clock tree synthesis, and
every output would gain it as setup margin. Before clock tree synthesis the
arrival is zero, so the synthesis timing does not change. The constraints
stop with an error when ``clk`` drives no flop directly.

``rst_n`` reaches every flop through one net until ``repair_design`` buffers
it after global placement, so its delay means nothing before then. The
pre-placement timing of ``syn/run_synth.sh synth`` sets
``sfx_before_placement``, which leaves ``rst_n`` without an input delay, and
times the data pins only. Every flow stage, layout included, times ``rst_n``
with the budget of the data inputs.

With these budgets a path from an input port has 1,167 ps inside a unit and a
port-to-port path 667 ps. Inside the bridge most unit ports face a flop of the
neighbouring unit (configuration fields, ``link_usable``, the search and
arbiter ports), so the unit figures are pessimistic for paths through them.

Running
-------

``make synth`` and ``make pnr`` call ``syn/run_synth.sh``, which needs
``FLOW_HOME`` and ``openroad`` on the path. It takes a lock on
``build/syn/.lock`` and stops if another flow run holds it, because runs share
the flow folders. Every run starts with the flow's ``clean_all``, so no stage
of an earlier run is reused. A unit is run with its config as an argument, for
example ``syn/run_synth.sh pnr syn/config_sfx_link_tx.mk``. With several
configs each one runs even after an earlier one failed, and the script fails
if any of them did. None of these targets runs in CI.

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - target
     - what it runs
     - fails on
   * - ``make size``
     - ``syn/size.tcl`` elaborates ``rtl/sfx_duo.f`` with slang
       (``SYNTHESIS`` defined, every module kept, macros and ICG cell as
       blackboxes) and runs ``synth -noabc`` without flattening.
       ``syn/size_report.py`` adds up each unit with its submodules into
       ``build/size/size.txt``. It needs ``FLOW_HOME`` for the Liberty
       files.
     - a missing or empty statistics file, a unit module not found exactly
       once, a latch
   * - ``make synth``
     - the flow's ``synth`` target on ``syn/config.mk`` (top ``sfx_duo``),
       then setup and hold at WC and at BC on the unplaced netlist with ideal
       clocks
     - a missing or unreadable report or section, an unparsed line or an
       unmapped cell, never negative slack, because the full design is timed
       to find the paths to fix
   * - ``make pnr``
     - the flow's ``finish`` target for every unit config of the table in
       Unit configs, smallest first, then setup and hold at WC and at BC with
       propagated clocks and the extracted parasitics of ``6_final``
     - a missing or unreadable report or section, an unparsed line, a
       router DRC violation, an unrouted net, missing or negative setup or
       hold slack (an endpoint listed at 0.0 ps included), or any
       ``check_setup`` finding, such as an unconstrained endpoint or an
       unclocked flop

In ``make size`` cells are Yosys generic gates before technology mapping, and
each macro counts as one cell. Flops are flop bits after the flop arrays have
been mapped. Array bits are the arrays that the RTL holds in flops, counted
before mapping (the same measure as ``make elab``).

Unit configs
~~~~~~~~~~~~

``make pnr`` lays out every unit config below in this order. A unit is laid
out at its full size unless its config passes smaller entry counts to the top
as parameters (``VERILOG_TOP_PARAMS``). A config does that only when
``syn/run_synth.sh`` runs in its ``pnr`` mode, so ``make synth`` with a unit
config still times the full size. The smaller counts are the smallest that
the unit and the RAM wrappers accept with every group clock gate in use. The
filter is laid out at its full size, because fewer sets put its ways in flops
and double its cells (104,446 at 16 sets).

Three units set a die size, because their pins need more perimeter than their
cells give: the CRC tree (30 x 30 um, 304 pins), the allocator (40 x 40 um,
about 700 pins) and the link switch (130 x 130 um, 4,916 pins). The fabric
port takes a core utilization of 30 %, because global routing around its
eight FIFO macros overflows at 40 %. Every other unit takes 40 %.

======================  ==============================================  =======  =======
config                  layout size                                     cells    commit
======================  ==============================================  =======  =======
``sfx_link_crc16``      full                                            1,063    ed42c6b
``sfx_phy_beat``        full                                            1,512    c4fee62
``sfx_power_mgr``       full, with the 16 tracker clock gates           2,436    c4fee62
``sfx_out_alloc``       full                                            2,300    989f308
``sfx_link_switch``     full, three links                               7,603    b703cd4
``sfx_cfg``             full, the duo's error event counts              9,753    13eed01
``sfx_link_tx``         full, with the 5 replay buffer macros           19,452   80507a6
``sfx_link_rx``         full                                            31,009   61d6d13
``sfx_fabric_port``     full, with the 8 FIFO macros                    40,224   be767b6
``sfx_out_tracker``     8 entries (``ENTRIES``), one per group, with    53,437   13eed01
                        the 8 group clock gates
``sfx_sharer_filter``   full, with the 16 way macros                    50,092   62fa61b
``sfx_in_tracker``      8 request entries, 8 CompAck slots, 16 remote   80,102   80507a6
                        snoop entries, with the 8 group clock gates
``sfx_export_snoop``    8 foreign and 16 eviction entries               123,730  80507a6
``sfx_link_quad``       full, the unit has no size parameter            62,130   80507a6
======================  ==============================================  =======  =======

Cells are those of the flow's synthesis at the layout size, the first stage
of ``make pnr``. The filter's figure is that of its full-size unit run in
Timing of each unit, because it has not been laid out. The inbound tracker,
the export snoop engine and the quad link were run only to the end of that
synthesis stage (the flow's ``synth`` target with ``SFX_FLOW_MODE=pnr``).

No size between full and these fits the RAM wrappers, because 16 entries of
either tracker would need a 32-row buffer, for which ``sfx_ram_1r1w`` has no
macro. Most of the outbound tracker does not scale with its entries. At 8
entries the outbound tracker's beat buffer and the inbound tracker's request
buffer are at or below 4,096 bits, so they are flops and not macros.

The sharer filter and the link units take the unit itself as the top. The
stream interface is typed, so the outbound tracker, the inbound tracker and
the export snoop engine get a flat-port top in ``syn/wrap/``
(``sfx_<unit>_unit``) that turns each stream into ``_valid``, ``_data`` and
``_ready`` ports. The tracker tops also contain the 8 group clock gates with
the enables of the power manager, so the entry flops are clocked through the
ICG cells as in the bridge.

Reports and checks
~~~~~~~~~~~~~~~~~~

A flow run writes ``results/``, ``reports/`` and ``logs/`` below
``build/syn``, each under ``asap7/<nickname>/base``, where the nickname is
``sfx_duo`` or the unit name. After the flow, ``syn/run_synth.sh`` times the
result with OpenSTA in the flow's own environment and writes
``sfx_timing.rpt`` into the reports folder. It holds the worst endpoint, every
failing endpoint and the three worst paths for setup and for hold at WC and at
BC, the ``check_setup`` findings, and after layout whether every net is routed
and the count and area of cells and macros, tap and fill cells not counted.
``syn/report_synth.py`` reads it, writes ``sfx_summary.txt`` beside it and
checks the following:

- Every line of the Yosys statistics and of the timing report matches a known
  form, and every section is present, or the script exits with an error.
- The worst slack agrees with the failing list. A listed endpoint at 0.0 ps
  passes this check, because slack is printed with one decimal, but fails a
  layout.
- After synthesis no cell may be left unmapped. The summary gives cells,
  area, sequential area, the count of each macro, every array above 4,096
  bits held in flops (from ``mem.json``), and the failing endpoints grouped
  by start and end unit with the 20 worst.
- After layout it counts the violations in ``5_route_drc.rpt``, whose lines
  must match a known form too, gives the cells after synthesis and after
  layout, and fails as given in the table above.

Results
-------

Each table holds the latest figure of each run, and a new run replaces its
row. Earlier figures are in the history of this file. Where the commit of a
run was not recorded, the commit that added the figure is given instead.

Size of each unit
~~~~~~~~~~~~~~~~~

The latest ``make size`` ran on commit fdae457. The earlier figures are those
of commit 663e677, before the pipeline registers of the unit timing work. The
duo total is 3.4 times the plan's estimate of about 150,000 cells.

==========================  =======  ======  ==========  =======  =================
unit                        cells    flops   array bits  commit   cells on 663e677
==========================  =======  ======  ==========  =======  =================
``sfx_in_tracker``          178,309  19,757  17,815      fdae457  167,040
``sfx_export_snoop``        122,870  14,169  4,879       fdae457  121,769
``sfx_out_tracker``         91,049   11,550  4,460       fdae457  91,049
``sfx_sharer_filter``       57,296   5,378   2,884       fdae457  57,280
``sfx_link`` (one link)     32,746   8,212   5,804       fdae457  32,339
``sfx_fabric_port``         18,962   6,689   5,280       fdae457  17,827
``sfx_cfg``                 8,134    2,050   568         fdae457  8,134
``sfx_power_mgr``           3,633    135     0           fdae457  3,633
``sfx_link_switch``         470      10      6           fdae457  470
``sfx_duo`` total           513,475  67,950  41,696      fdae457  499,547
==========================  =======  ======  ==========  =======  =================

The largest parts in the 663e677 run are these:

==================================  ======  ===================================================
module                              cells   main contents
==================================  ======  ===================================================
``sfx_in_req_entries``              74,238  inbound entry state and the registered port picks
``sfx_filter_pin_table``            46,540  slot set and way flops for the probe, pointer selects
``sfx_export_contexts``             35,465  the 80 snoop contexts and their next-state logic
``sfx_out_entry_ctrl``              22,387  next state of the 64 outbound entries
``sfx_export_snoop`` own logic      21,118  port picks and registered ports
``sfx_in_ack_table``                20,047  the CompAck table, compared by the line CAM
``sfx_export_evict``                20,195  eviction entries
==================================  ======  ===================================================

The link receive queues above 4,096 bits write the headers of one flit as one
row of a ``sfx_ram_1r1w`` macro, and the fabric port's RAM FIFOs above that
limit keep whole entries in the macro. The pin table keeps each pin's set, way
and tag in a 128-row record RAM, and a move swaps two slot pointers instead of
copying a slot. The inbound request entries and the export snoop contexts are
still in flops. Their fields are read by several ports, each at the entry it
picks, so a ``sfx_ram_1r1w`` would need a copy per reader or a port pick one
more cycle ahead.

Timing of each unit
~~~~~~~~~~~~~~~~~~~

Each unit was run alone as ``syn/run_synth.sh synth syn/config_<unit>.mk``,
the script of ``make synth`` with a unit config, at full size on the commit
given. Slack is before placement, at WC
for setup and at BC for hold, data pins only. Most of these runs shared an
8-core machine with simulation jobs at a load average of 20 to 30, which
changes the run time but not the figures. The quad link config takes the
link with the quad build's parameters (4 sockets, two-cycle flit slots, the
receive hold queue), and the link switch config has three links.

============================  =======  ==========  =======  =======  =======  =======
unit                          cells    area (um²)  setup    hold     failing  commit
                                                   WC (ps)  BC (ps)  setup,
                                                                     hold
============================  =======  ==========  =======  =======  =======  =======
``sfx_in_tracker``            190,560  25,230      +115.8   +19.5    0, 0     606ce0b
``sfx_export_snoop``          151,811  18,815      +98.4    -2.0     0, 256   606ce0b
``sfx_out_tracker``           113,331  14,929      +50.2    +19.5    0, 0     2b92553
``sfx_sharer_filter``         50,092   60,431      +57.0    -1.9     0, 38    62fa61b
``sfx_fabric_port``           40,224   7,198       +296.5   -12.3    0, 400   5b3ebfe
``sfx_link_tx``               19,616   3,743       +119.5   +10.5    0, 0     f056210
``sfx_link_rx``               31,877   6,225       +509.0   +7.5     0, 0     39d4715
``sfx_power_mgr``             2,355    300         +280.8   +14.4    0, 0     4657bb4
``sfx_cfg``                   9,581    1,474       +277.9   +23.7    0, 0     e96c518
``sfx_link``, quad            62,039   12,199      +400.9   -1.9     0, 248   39d4715
``sfx_link_switch``, 3 links  7,603    720         +223.5   +38.0    0, 0     6c10a89
``sfx_phy_beat``              1,508    218         +513.4   +31.6    0, 0     6c10a89
============================  =======  ==========  =======  =======  =======  =======

These runs replace the failing groups of the earlier ones. The filter
response of the export snoop engine is registered before it is decoded into
the contexts, the eviction create and the search (it reached 1,175 context
flops at -108.2 ps). The inbound tracker registers its input messages and the
filter move grant before any entry sees them, and picks its remote snoop and
CompAck table ports a cycle ahead (-51.6 ps into the entry flops and
``group_req``, -46.4 ps to ``link_rsp_data``). The fabric port registers the
decoded request before the queue write, and the power manager decodes the
link wake from that register (-296.7 ps and -209.7 ps in the last full run).
The pin table's record RAM read enable compares pins instead of the two
selected records (-9.0 ps from ``xs.move_valid``).

Every hold failure left runs into the write data pins of a macro, whose hold
time is 50 ps:

=================  ======  =========  ===================================================
unit               worst   endpoints  start and end
                   (ps)
=================  ======  =========  ===================================================
fabric port        -12.3   330        ``fab_dat_in`` into the data FIFO macro
fabric port        -10.7   70         ``fab_snp_in`` into the self-snoop FIFO macro
sharer filter      -1.9    38         the registered set and tag into the record RAM
export snoop       -2.0    256        the registered link data into the data buffer
quad link          -1.9    248        the receiver's payload flops into the hold queue
=================  ======  =========  ===================================================

A register in front of a macro still leaves a flop-to-macro path of about -2
ps, so these are left for the hold repair after placement. With propagated
clocks the skew to the macro clock pins adds to it (see Unit layout). The
fabric port's input paths have only the 30 ps minimum input delay in front of
the macro.

A few unit outputs stay combinational on purpose, and the full run must show
that they pass with their real neighbours: the fabric port's egress ready
outputs, the link switch (the read path crosses it four times), the beat
adapter's transmit valid (a fall of ``phy_link_up`` stops the transmitter in
that cycle), the link receiver's forward path (a cycle of the read), and the
inbound tracker's filter request (a 64-entry select of registered picks,
because a registered request would halve the filter port's rate).

Full duo synthesis
~~~~~~~~~~~~~~~~~~

The latest complete ``make synth`` ran on commit f056210, with ``NUM_CORES=4``
on a machine shared with simulation and unit runs at a load average of 10 to
30 for most of the run. It predates the pipelining of the unit table above
(the registered filter responses, input messages and fabric request), which
has not been timed in a full run.

================================  =====================================================================
item                              ``make synth``, commit f056210
================================  =====================================================================
run time, peak memory             3 h 1 min, 2.5 GB
cells                             573,406
area                              133,909.5 um², of which 23,155.6 um² sequential
macros                            16 x fakeram7_2048x39, 17 x fakeregfile_128x64, 21 x fakeregfile_64x64
arrays in flops over 4,096 bits   ``u_in_tracker.u_ack_table.entry_q``, 64 x 85
setup at WC                       +12.5 ps, no failing endpoint
hold at BC                        -12.8 ps, 698 failing endpoints
================================  =====================================================================

The worst setup path runs from ``fab_req_in`` through the fabric port's
decode into the request queue slots, which the registered decode of commit
5b3ebfe now takes off the input ports. Every hold failure runs into the write
data pins of a macro: ``fab_dat_in`` and ``fab_snp_in`` into the fabric port's
FIFOs (330 and 70 endpoints, -12.8 ps), the export snoop engine's registered
link data into its data buffer (256, -1.9 ps) and the filter's registered set
and tag into the pin record RAM (42, -1.9 ps). Hold repair after placement is
expected to fix them. One flop of the link's error strobes
(``u_link.err[144]``) has a constant input and is reported unconstrained.

The cell count is 3.8 times the plan's estimate of about 150,000.

Unit layout
~~~~~~~~~~~

Each unit was run alone as ``syn/run_synth.sh pnr syn/config_<unit>.mk``, the
script of ``make pnr`` with one config, with ``NUM_CORES`` at 2 or 3 on an
8-core machine shared with other runs. Slack is after routing, with extracted
parasitics and propagated clocks. Cells and area after layout count logic
cells, port buffers, clock tree and hold buffers, not tap and fill cells. The
area does not include the macros.

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 8 6 8 8 8 8 5 6 11

   * - unit
     - cells after synthesis
     - cells after layout
     - area (um²)
     - macros
     - setup WC (ps)
     - setup BC (ps)
     - hold WC (ps)
     - hold BC (ps)
     - DRC
     - unrouted nets
     - commit
   * - ``sfx_link_crc16``
     - 1,063
     - 1,367
     - 197.4
     - 0
     - +173.2
     - +438.3
     - +167.7
     - +88.4
     - 0
     - 0
     - ed42c6b
   * - ``sfx_phy_beat``
     - 1,512
     - 2,212
     - 272.3
     - 0
     - +427.4
     - +553.0
     - +55.1
     - +42.1
     - 0
     - 0
     - c4fee62
   * - ``sfx_power_mgr``
     - 2,436
     - 3,066
     - 362.3
     - 0
     - +281.9
     - +321.9
     - +7.7
     - +1.1
     - 0
     - 0
     - c4fee62
   * - ``sfx_out_alloc``
     - 2,300
     - 2,908
     - 323.8
     - 0
     - +28.0
     - +406.6
     - +48.2
     - +38.1
     - 0
     - 0
     - 989f308
   * - ``sfx_cfg``
     - 9,753
     - 11,364
     - 1,667.3
     - 0
     - +132.2
     - +459.6
     - +22.3
     - +26.5
     - 0
     - 0
     - 13eed01
   * - ``sfx_link_tx``
     - 19,452
     - 21,246
     - 2,809.4
     - 5
     - +64.8
     - +403.7
     - +35.1
     - +7.4
     - 0
     - 0
     - 80507a6
   * - ``sfx_link_rx``
     - 31,009
     - 31,046
     - 4,522.0
     - 8
     - +78.9
     - +397.0
     - +16.5
     - +13.0
     - 0
     - 0
     - 61d6d13
   * - ``sfx_out_tracker``
     - 53,437
     - 53,544
     - 7,536.3
     - 0
     - +89.7
     - +398.4
     - +57.7
     - +39.7
     - 0
     - 0
     - 13eed01

Every unit in the table passes. The CRC tree has no
clock and is timed port to port against the virtual clock, so its figures
come from the port budgets alone. The outbound tracker is the one unit laid
out with its group clock gates driving entry flops. Its run took 2 h 8 min,
1 h 38 min of it in detailed routing, which peaked at 17.0 GB while a
clean-clone test run shared the machine, and the link transmitter took 41 min
and 7.6 GB. The outbound tracker and the configuration block were laid out
again at commit 13eed01 for the drained-read error event, which adds a flag
to each outbound entry, a flop and an error event to the tracker and an event
input to the configuration block. The configuration block took 27 min and
4.2 GB. The drain of commit 088ae82 adds a flop per outbound entry that
records a read request offered to the link. A layout of the tracker at that
commit was stopped in detailed routing, when the machine ran short of memory
beside a clean-clone test run, so the tracker's layout in the table is still
that of 13eed01.

The power manager meets hold at BC by 1.1 ps on ``ot_group_clk[3]``, one of
its 16 gated clock outputs (``ot_group_clk``, ``it_group_clk``). The output
budget (a minimum delay of -10 ps from the clock arrival at a unit flop) asks
each of them to leave the unit at least 10 ps after the clock reaches the
unit's flops, and a clock gate's output leaves about that much after, so the
margin depends on placement: the run of commit 989f308, with the same
constraint, missed it by 0.6 ps on 14 of them. In the bridge these clocks
drive the tracker entry flops and are balanced with the rest of the tree by
clock tree synthesis, and in the tracker tops the gates drive their own flops.

The link switch has no routed result. After global routing, with estimated
parasitics, it missed setup at WC by 69.2 ps on 781 endpoints, mostly wire
between the pins spread around its die (worst ``rx_dat_valid[1]`` to
``xs_dat_in_data[52]``). Its forward paths are combinational by design, so
they need registers before the unit can pass. The runs that reached detailed
routing were stopped for memory, because other layouts shared the machine.

The link receiver takes a hold repair margin of 10 ps in its config. In its
run with no margin (commit 3e14345, the same RTL) three address pins of the
response queue's macros came out of routing 1.0 ps short at BC, because the
repair works on estimated parasitics. Its run with the margin took 2 h 30 min,
62 min of it held behind the outbound tracker's detailed routing, and 11.4 GB
at its peak.

The fabric port has no finished layout. At 30 % utilization it routes
globally with no overflow, with setup +19.4 ps and no hold violation in the
flow's own report with estimated parasitics (be767b6), and its detailed
routing had not finished.

The macro Liberty views have one corner, so they ask for 50 ps of hold at BC
as at WC, and the clock tree synthesis builds a separate tree for the macros,
which reaches them later than the flops at BC. The flow's hold repair fixes
the write pins of the replay macros in the link transmitter (221 hold buffers
at clock tree synthesis and 23 after global routing).

Read latency
------------

``sys/lat_read`` measures the unloaded cross-socket read on duo. A caching
agent of socket 0 reads a line homed at socket 1, first a line that the
filter holds with socket 0 as its only sharer, so the self-snoop is answered
from the filter, and then a line that needs a filter allocation. The time
runs from ``fab_req_in_valid`` at socket 0 to the last data beat on its
``fab_dat_out_valid``. The PHY model takes 12 cycles each way and the home
agent model 40 cycles.

=======================  ======  ======  =============  ================================
test                     cycles  budget  target         commit
=======================  ======  ======  =============  ================================
``sys/lat_read``         130     86      ``make test``  not recorded, added in e04522e
``sys/lat_read_active``  99      86      ``make test``  not recorded, added in 8051704
=======================  ======  ======  =============  ================================

Both reads of a test take the same time. ``sys/lat_read`` leaves the link
idle for 200 cycles before each read, longer than the default
``STANDBY_IDLE`` of 64, so every read finds the link in standby and waits 31
cycles for the PHY model's standby exit of 32 cycles. The 86-cycle budget
assumes an active link. ``sys/lat_read_active`` clears ``CTRL.pm_enable`` on
both sockets, so the link stays active.

Stages
~~~~~~

We took the stage times from a waveform dump of ``sys/lat_read`` (seed 1).
The table follows the filter-hit read, and the allocation read has the same
times. Each stage ends where the next one starts, and cycles are counted at
the first beat of a line except in the last row. A budget stands beside the
first stage of its group, and the group runs to the next budget.

=====================================  ======  ======  ======================================================
stage                                  budget  cycles  ends when
=====================================  ======  ======  ======================================================
fabric ingress and request queue       4       1       the allocation arbiter takes the request (``arb.pop``)
outbound allocation                            3       the entry's link request is picked for sending
outbound send                                  1       the request is offered to the link switch
link wake from standby                 none    31      the link is active again
link transmit queue and packing        16      2       the control flit leaves on ``phy_tx_flit``
PHY                                            12      the flit arrives on ``phy_rx_flit`` at socket 1
link receive and unpack                        2       the request leaves the link receiver of socket 1
link switch                                    0       the request is offered to the inbound tracker
inbound allocation                     3       3       the proxy request is offered to the fabric port
proxy request out of the fabric port           1       ``fab_req_out_valid`` at socket 1
home agent                             42      41      the first data beat arrives on ``fab_dat_in_valid``
data into the inbound tracker          18      1       the beat is offered to the inbound tracker
inbound tracker                                7       the beat is offered to the link switch
data out over the link                         4       the first data flit leaves on ``phy_tx_flit``
PHY                                            12      the flit arrives at socket 0
link receive                                   2       the beat leaves the link receiver of socket 0
outbound tracker                       3       5       the beat is offered to the fabric port
delivery beats                                 2       the second beat leaves on ``fab_dat_out_valid``
total                                  86      130
=====================================  ======  ======  ======================================================

Without the wake the groups take 5, 16, 4, 41, 26 and 7 cycles against
budgets of 4, 16, 3, 42, 18 and 3.

The stages still above their budget sit in the trackers. The inbound tracker
writes both data beats into its buffer and starts the link job only after the
second, which takes 7 cycles, and the outbound tracker takes 5 cycles to the
fabric port for the same reason. Outbound allocation takes 4 cycles where 3
remain in its budget, and inbound allocation with the proxy request takes 4
where 3 are budgeted.

The home agent snoops the bridge in the cycle after the proxy request. That
snoop is answered 33 cycles before the data and does not add to the read.

Not yet run
-----------

- Synthesis, timing, size and layout of the quad build. Its own units (the
  beat adapter, the link switch with three links and the quad link) are timed
  alone above.
- Layout of the sharer filter (50,092 cells with its 16 way macros), the
  inbound tracker, the export snoop engine and the quad link. The last three
  stay above 60,000 cells at their smallest sizes, and the outbound tracker
  at 51,909 cells already took 17.4 GB of the 24 GB of the build machine, so
  they need sub-unit tops, which are not written. Most ports between their
  submodules face logic rather than a flop, so such tops need port budgets
  of their own.
- A full duo synthesis of the pipelined RTL (after f056210).
- The gate-level test of the synthesized netlist, and the check that it
  leaves reset with every control output known.
- The outbound tracker proof at 8 entries (task ``cam8`` of
  ``dv/formal/sfx_out_track.sby``, depth 10), which is set up.

The unit tests leave two cases open. The Sfax-SCB interface specification
(Ordering and crossing rules) does not order a pull (LRSP_WB_PULL) and a
crossing-snoop search that meet in one cycle, and the outbound tracker's
testbench accepts either answer in that cycle. Apart from the filter at 16
sets (``filter/small_sets``), only the shipped entry, table and set counts are
tested.
