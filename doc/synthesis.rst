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

All figures are from ``make synth`` on the full build (replay, the register
tunnel, time transfer and low-power idle). Setup slack is taken at the ``WC``
corner before placement, with ideal clocks and no wire parasitics. The
column "first" is the first full synthesis with every feature built, before
the area revision.

.. list-table:: Standard cells by unit (SRAM macros excluded)
   :header-rows: 1

   * - unit
     - cells
     - flops
     - budget
     - first
     - SRAM macros
   * - ``bl_ingress``
     - 23,020
     - 3,008
     - 12,500
     - 35,688
     - 0
   * - ``bl_segbuf``
     - 9,431
     - 1,135
     - 4,500
     - 7,150
     - 4
   * - ``bl_sched``
     - 4,210
     - 785
     - 2,000
     - 9,102
     - 0
   * - ``bl_flit_tx``
     - 18,807
     - 2,004
     - 8,000
     - 29,469
     - 1
   * - ``bl_flit_rx``
     - 16,441
     - 2,632
     - 4,200
     - 16,436
     - 0
   * - ``bl_rxbuf``
     - 25,213
     - 4,122
     - 5,500
     - 25,035
     - 9
   * - ``bl_link``
     - 677
     - 218
     - 500
     - 870
     - 0
   * - ``bl_tunnel``
     - 9,209
     - 2,296
     - 2,800
     - 15,642
     - 0
   * - ``bl_d2d`` glue
     - 53
     - 1
     -
     - 53
     - 0
   * - total
     - 107,061
     - 16,201
     - target below 40,000
     - 139,445
     - 14

The total is 107,061 standard cells against the target of below 40,000.
Flops account for 16,201 cells and buffers inserted by abc for 10,559. Every
unit is over its budget. ``bl_flit_rx`` and ``bl_rxbuf`` still have their
first structure (the 56-byte piece rotation and two-entry egress buffers),
because their rework raised the worst latency past 80 cycles and was not
taken in. ``bl_segbuf`` grew, because the plan's per-bank one-hot write
selects (four 16-way selects of 64 bits) replace a write path that was
shared with the ingress lanes.

The main blocks of the reworked units were sized by synthesizing each alone,
so these figures are estimates that do not add up exactly to the unit counts
above. Generic counts come from ``make cells``, and ASAP7 estimates from a
Yosys mapping of the unit alone on the same libraries.

.. list-table:: Main blocks of the reworked units
   :header-rows: 1

   * - unit
     - block
     - estimate
   * - ``bl_ingress``
     - per port: 16-byte buffer with its clock gates, compaction network,
       close and request logic
     - 144, 200 and 650 generic cells (128, 0 and 60 flops), times 16
   * - ``bl_segbuf``
     - four bank write selects with rows and enables; read allocator; 16
       descriptor queues; four write arbiters
     - 9,100, 2,825, 1,664 and 1,188 generic cells
   * - ``bl_sched``
     - shared channel stage; rate registers and admission check; pool and
       tunnel credit classes; picker; output stage and tunnel data
     - 1,270, 600, 340, 90 and 960 ASAP7 cells
   * - ``bl_flit_tx``
     - three-flit assembly buffer; shared CRC-32 tree; credit news; planner;
       replay control; flit choice, header and PHY register
     - 10,500, 2,700, 970, 700, 510 and 1,000 ASAP7 cells
   * - ``bl_tunnel``
     - register file with its read select; AXI4-Lite subordinate; AXI4-Lite
       manager; time transfer
     - 2,307, 2,115, 1,805 and 2,424 ASAP7 cells (503, 571, 618 and 603
       flops)

.. list-table:: Worst setup slack by unit (WC, before placement)
   :header-rows: 1

   * - unit
     - failing endpoints
     - worst slack (ps)
   * - ``bl_ingress``
     - 0
     - 67.4
   * - ``bl_rxbuf``
     - 0
     - 169.7
   * - ``bl_segbuf``
     - 0
     - 171.1
   * - ``bl_flit_tx``
     - 0
     - 336.1
   * - ``bl_sched``
     - 0
     - 402.9
   * - ``bl_tunnel``
     - 0
     - 668.3
   * - ``bl_flit_rx``
     - 0
     - 938.6
   * - ``bl_link``
     - 0
     - 1,070.6

No data path fails. The tightest path runs from one ingress port's TVALID
through the bank write arbiters to another port's registered TREADY. The
worst path from ``i_rst_n`` has a slack of 187.8 ps.

Area-oriented mapping (``ABC_AREA = 1``) was tried on the design of an
intermediate stage of the revision. It came to 112,301 cells against 99,769
with the flow's default mapping, and 266 endpoints failed against 226, so it
is not used.
