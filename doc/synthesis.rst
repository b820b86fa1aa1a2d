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
     - -20

The maximum delays leave 40% of the period to the neighbour on each side. The
minimum input delay is the fastest clock-to-q of a launching flop. The
minimum output delay is minus the 20 ps hold time of a capturing flop, so
every output must hold its value for 20 ps after the clock edge. The SDC
contains no timing exception.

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
     - 17,695
     - 2,728
     - 12,500
     - 35,688
     - 0
   * - ``bl_segbuf``
     - 8,798
     - 975
     - 4,500
     - 7,150
     - 4
   * - ``bl_sched``
     - 4,711
     - 798
     - 2,000
     - 9,102
     - 0
   * - ``bl_flit_tx``
     - 19,372
     - 2,004
     - 8,000
     - 29,469
     - 1
   * - ``bl_flit_rx``
     - 8,171
     - 1,857
     - 4,200
     - 16,436
     - 0
   * - ``bl_rxbuf``
     - 18,095
     - 3,303
     - 5,500
     - 25,035
     - 9
   * - ``bl_link``
     - 533
     - 131
     - 500
     - 870
     - 0
   * - ``bl_tunnel``
     - 8,813
     - 2,099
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
     - 86,241
     - 13,896
     - target below 40,000
     - 139,445
     - 14

The total is 86,241 standard cells against the target of below 40,000, after
two area passes on every unit. Flops account for 13,896 cells and buffers
inserted by abc for 8,141. Every unit is over its budget. The receiver hands
over unrotated pieces and the RX buffer stores segments at their payload
positions, with one output register per egress port. The three-flit assembly
buffer of ``bl_flit_tx`` is the largest single block. A two-flit buffer does
not keep line rate, because a flit is complete only about three cycles after
its last grant. ``bl_segbuf`` is larger than its first count, because the
per-bank one-hot write selects replace a write path that was shared with the
old ingress lanes.

The main blocks were sized with ``make cells MAP=asap7``, which maps one
module alone on the same libraries with the flow's abc script. A block
mapped alone has its ports as primary inputs and outputs, and the mapping of
a whole unit moves by a few hundred cells with equivalent RTL, so these
figures are estimates that do not add up exactly to the unit counts above.

.. list-table:: Main blocks (ASAP7 cells, each mapped alone)
   :header-rows: 1

   * - unit
     - blocks
     - estimate
   * - ``bl_ingress``
     - per port, times 16: 16-byte buffer with its clock gates; compaction crossbar; close, request and hold logic
     - 144 (128 flops), about 430 and about 480 (42 flops)
   * - ``bl_segbuf``
     - read window and allocator; 16 descriptor queues; four write arbiters; bank write selects, rows and enables
     - 2,907 (291 flops), 1,952 (528 flops), 1,260 and about 2,900
   * - ``bl_sched``
     - channel stage and table, rate registers with the admission check, credit classes, picker and output stage
     - see ``sched.rst``, Area
   * - ``bl_flit_tx``
     - three-flit assembly buffer with its beat read (inside the unit); CRC-32 tree; credit news; planner; replay control
     - about 11,400, 2,235, 1,460, 897 and 761
   * - ``bl_flit_rx``
     - CRC-32 tree; flit storage; peer credits; header window and walk; tunnel extraction; time registers
     - about 2,100, 1,152 flops, about 580, 1,470, 1,550 and about 330
   * - ``bl_rxbuf``
     - 16 ports with their output registers; four lanes; free list; credit counters; allocator, fetch and release queue
     - 16 x 464 (133 flops each), 4 x 1,182, 773, 515 and the rest, about 4,500
   * - ``bl_link``
     - whole unit
     - 408 (131 flops)
   * - ``bl_tunnel``
     - register file; AXI4-Lite subordinate; AXI4-Lite manager; time transfer
     - 2,101 (505 flops), 2,063 (533 flops), 1,805 (618 flops) and 2,269 (442 flops)

.. list-table:: Worst setup slack by unit (WC, before placement)
   :header-rows: 1

   * - unit
     - failing endpoints
     - worst slack (ps)
   * - ``bl_rxbuf``
     - 0
     - 262.0
   * - ``bl_flit_tx``
     - 0
     - 312.8
   * - ``bl_ingress``
     - 0
     - 330.7
   * - ``bl_segbuf``
     - 0
     - 382.6
   * - ``bl_sched``
     - 0
     - 507.2
   * - ``bl_tunnel``
     - 0
     - 696.3
   * - ``bl_flit_rx``
     - 0
     - 932.3
   * - ``bl_link``
     - 0
     - 1,066.3

No data path fails. The tightest path runs from the RX buffer's port state to
the read address of its link and metadata banks. The path from one ingress
port's TVALID through the bank write arbiters to another port's registered
TREADY, which failed by 28 ps in a trial synthesis when the arbiters chose
their request class from the requests themselves, now has a slack of
330.7 ps. The worst path from ``i_rst_n`` has a slack of 254.7 ps.

Area-oriented mapping (``ABC_AREA = 1``) was tried on the design of an
intermediate stage of the revision. It came to 112,301 cells against 99,769
with the flow's default mapping, and 266 endpoints failed against 226, so it
is not used. Trial mappings of single blocks with the area script (the
transmit assembly buffer and the receiver) also came out larger.
