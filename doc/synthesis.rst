Synthesis
=========

The adapter is synthesized at full size, with the register tunnel, time
transfer and low-power idle built in, by the stock OpenROAD flow on the ASAP7
PDK. ``make synth`` runs the flow's synthesis step and its pre-placement
timing report, then ``syn/report.tcl``, which prints the cell counts and the
worst setup paths recorded on this page. The flow is taken from
``$FLOW_HOME``, and every work file is written under ``build/synth``.

The flow is configured by ``syn/config.mk`` and constrained by
``syn/constraints.sdc``. The layout flow uses the same two files.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - reads the SystemVerilog sources, packages included, as listed in
       ``rtl/bl_d2d.f``
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - the generic synthesis pass skips its own abc run, so logic is mapped
       once, by the flow's abc run against the liberty files
   * - ``VERILOG_DEFINES``
     - ``-DSYNTHESIS -DBL_ASAP7_MACROS -DBL_ASAP7_CELLS``
     - the RAM wrappers instantiate the PDK macros and ``bl_clock_gate``
       instantiates ``ICGx1_ASAP7_75t_R``
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeregfile_128x64``, ``fakeram7_64x256``
     - the two SRAM macros
   * - ``DONT_USE_CELLS``
     - platform list without ``ICGx1``
     - the platform excludes every ICG cell, which would leave the clock-gate
       wrapper without its cell
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - synthesis maps to the slow corner, and timing is reported at both
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - corner libraries plus the macro libraries
     - the macros have one liberty view, used at both corners
   * - ``SYNTH_HIERARCHICAL``, ``SYNTH_KEEP_MODULES``,
       ``SYNTH_MINIMUM_KEEP_SIZE``
     - ``1``, the eight units, ``1000000000``
     - the units stay netlist modules and everything below them is
       flattened into its unit, so cells can be counted per unit
   * - ``ADDER_MAP_FILE``
     - empty
     - adders are mapped by abc with the rest of the logic
   * - ``MACRO_PLACE_HALO``, ``GDS_ALLOW_EMPTY``, ``CORE_UTILIZATION``
     - ``2 2``, ``fake.*``, ``40``
     - used from floorplanning on

yosys-slang names every elaborated module after its instance path (for
example ``bl_ingress$bl_d2d.u_ingress``), so ``SYNTH_KEEP_MODULES`` lists those
names. A unit that is renamed or moved in ``bl_d2d`` must be renamed there as
well. ``syn/report.tcl`` stops with an error when a unit has no netlist module
of its own.

Keeping the unit boundaries stops abc from optimizing across them. The total
can therefore be slightly higher than that of a flat netlist.

Constraints
-----------

The single clock ``i_clk`` has a period of 2,500 ps (400 MHz). Every other
port is constrained against it, on the assumption that the neighbouring block
registers the port in the same clock domain.

.. list-table::
   :header-rows: 1

   * - constraint
     - ports
     - value (ps)
   * - ``set_input_delay -max``
     - all inputs except ``i_clk``
     - 1000
   * - ``set_input_delay -min``
     - all inputs except ``i_clk``
     - 50
   * - ``set_output_delay -max``
     - all outputs
     - 1000
   * - ``set_output_delay -min``
     - all outputs
     - 20

The maximum delays leave 40% of the period to the neighbour on each side. The
minimum delays are the fastest clock-to-q of a launching flop and the hold
time of a capturing flop. The SDC contains no timing exception.

Until placement the reset net ``i_rst_n`` is unbuffered, because the flow
buffers high-fanout nets only during placement. The summary therefore
reports the worst path from ``i_rst_n`` on a line of its own and then sets a
false path from ``i_rst_n`` in its own timing session, so the list of worst
paths contains data paths only. The exception is never written to the SDC, so
the layout flow times the reset paths after buffering.

Counting
--------

Cells are counted in the flow's statistics report (``synth_stat.txt``). A
unit's count includes everything below it. The glue row is the top module's
own cells. Instances of ``fakeregfile_128x64`` and ``fakeram7_64x256`` are
counted apart and are not standard cells. The summary fails when the cell
lines of a module do not add up to the totals printed by yosys, when a unit is
missing, when the flow's timing report is missing, or when fewer than ten
endpoints are timed.

Results
-------

All figures are from ``make synth`` on the RTL with replay, the register
tunnel and low-power idle built, before time transfer was added. Setup slack
is taken at the ``WC`` corner before placement, with ideal clocks and no wire
parasitics.

.. list-table:: Standard cells by unit (SRAM macros excluded)
   :header-rows: 1

   * - unit
     - cells
     - flops
     - budget
     - SRAM macros
   * - ``bl_ingress``
     - 35,386
     - 4,268
     - 11,500
     - 0
   * - ``bl_segbuf``
     - 7,122
     - 951
     - 2,000
     - 4
   * - ``bl_sched``
     - 9,130
     - 1,245
     - 2,000
     - 0
   * - ``bl_flit_tx``
     - 29,354
     - 2,718
     - 6,000
     - 1
   * - ``bl_flit_rx``
     - 16,592
     - 2,632
     - 4,000
     - 0
   * - ``bl_rxbuf``
     - 25,174
     - 4,122
     - 8,500
     - 9
   * - ``bl_link``
     - 870
     - 216
     - 500
     - 0
   * - ``bl_tunnel``
     - 7,571
     - 1,684
     - 3,000
     - 0
   * - ``bl_d2d`` glue
     - 53
     - 1
     -
     - 0
   * - total
     - 131,252
     - 17,837
     - target below 40,000
     - 14

The total is 131,252 standard cells against the target of below 40,000, so
the target is missed by a factor of about 3.3. Flops account for 17,837 cells
and buffers inserted by abc for 13,439. Every expected macro is present (13
``fakeregfile_128x64`` and one ``fakeram7_64x256``). The four largest units
carry most of the excess: the ingress lanes and per-port planners, the
transmit assembly ring with its byte-wide write selects, the receive buffer's
per-port output buffers and lane selects, and the receiver's 56-byte piece
rotation.

.. list-table:: Worst setup slack by unit (WC, before placement)
   :header-rows: 1

   * - unit
     - failing endpoints
     - worst slack (ps)
   * - ``bl_ingress``
     - 9
     - -55.6
   * - ``bl_flit_tx``
     - 0
     - 13.5
   * - ``bl_rxbuf``
     - 0
     - 170.1
   * - ``bl_flit_rx``
     - 0
     - 939.2
   * - ``bl_tunnel``
     - 0
     - 1,004.7
   * - ``bl_segbuf``
     - 0
     - 1,080.6
   * - ``bl_link``
     - 0
     - 1,089.0
   * - ``bl_sched``
     - 0
     - 1,141.8

Nine endpoints fail, with a total negative slack of -299.6 ps. All start at
the write allocator's priority pointer (``u_segbuf/u_wr_alloc.priority_r``),
which selects the rotation of every request, and end at the request registers
of ingress ports 0, 10, 12 and 13. The worst path from ``i_rst_n`` has a
slack of 24.3 ps. The tightest passing path is the transmitter's TIME stamp,
a 64-bit increment in one cycle.

An earlier run, with the CRC written as a loop of single-bit steps and the
write allocator as a 32-step greedy chain, failed 2,354 endpoints with a
worst slack of -2,529 ps. Rewriting the CRC as one balanced parity tree per
output bit closed both CRC paths, and the grouped lookahead allocator took
the ingress loop from -1,235 ps to -55.6 ps.
