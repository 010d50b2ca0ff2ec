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

Only a unit with flat ports can be a top, because the slang frontend refuses
an unconnected interface port on the top module. The following units have
interface ports and cannot be laid out alone until they get flat-port
wrappers or the duo top gets parameters for reduced tracker and filter sizes:
``sfx_cfg``, ``sfx_export_data``, ``sfx_export_snoop``, ``sfx_fabric_port``,
``sfx_fabric_req_queues``, ``sfx_in_alloc``, ``sfx_in_data``,
``sfx_in_rsnp``, ``sfx_in_tracker``, ``sfx_link``, ``sfx_link_rx``,
``sfx_link_switch``, ``sfx_link_tx``, ``sfx_out_datapath``,
``sfx_out_msg_send``, ``sfx_out_search``, ``sfx_out_tracker``,
``sfx_power_mgr`` and ``sfx_sharer_filter``.

Results
-------

Full duo synthesis
~~~~~~~~~~~~~~~~~~

The figures below come from the flow's ``synth`` target with
``syn/config.mk``, the step that ``make synth`` runs first. The file list was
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

Not yet run
-----------

- A full duo synthesis to a netlist, so there is no cell count, area, macro
  list or timing for ``sfx_duo``, and no list of paths that miss 600 MHz.
- The ``sfx_out_alloc`` layout, which is set up in
  ``syn/config_sfx_out_alloc.mk`` and is the second unit of ``make pnr``.
- Layout of every unit with interface ports (listed above).
- The gate-level top-level test of the synthesized netlist and the check that
  it leaves reset with every control output known.
