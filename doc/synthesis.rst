Synthesis
=========

The adapter is synthesized at full size, with the register tunnel, time
transfer and low-power idle built in, by the stock OpenROAD flow on the ASAP7
PDK. ``make synth`` runs the flow's synthesis step and its pre-placement
timing report, then ``syn/report.tcl``, which prints the cell counts and the
worst setup paths recorded on this page. The flow is taken from
``$FLOW_HOME``, and every work file is written under ``build/synth``.

The flow is configured by ``syn/config.mk`` and constrained by
``syn/constraints.sdc``. The layout of each unit (Layout, below) takes its
settings from ``syn/config.mk`` through ``syn/pnr.config.mk`` and its
constraints from the same SDC.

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
``make pnr`` times the reset paths after buffering.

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
     - 17,352
     - 2,728
     - 12,500
     - 35,688
     - 0
   * - ``bl_segbuf``
     - 8,762
     - 975
     - 4,500
     - 7,150
     - 4
   * - ``bl_sched``
     - 4,819
     - 934
     - 2,000
     - 9,102
     - 0
   * - ``bl_flit_tx``
     - 20,020
     - 2,007
     - 8,000
     - 29,469
     - 1
   * - ``bl_flit_rx``
     - 8,194
     - 1,857
     - 4,200
     - 16,436
     - 0
   * - ``bl_rxbuf``
     - 19,632
     - 3,329
     - 5,500
     - 25,035
     - 9
   * - ``bl_link``
     - 546
     - 132
     - 500
     - 870
     - 0
   * - ``bl_tunnel``
     - 8,819
     - 2,108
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
     - 88,197
     - 14,071
     - target below 40,000
     - 139,445
     - 14

The total is 88,197 standard cells against the target of below 40,000, after
two area passes on every unit. Flops account for 14,071 cells and buffers
inserted by abc for 8,453. Every unit is over its budget. The receiver hands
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
     - 33.3
   * - ``bl_flit_tx``
     - 0
     - 298.5
   * - ``bl_segbuf``
     - 0
     - 315.4
   * - ``bl_ingress``
     - 0
     - 331.3
   * - ``bl_sched``
     - 0
     - 438.6
   * - ``bl_tunnel``
     - 0
     - 702.9
   * - ``bl_flit_rx``
     - 0
     - 931.7
   * - ``bl_link``
     - 0
     - 1,014.0

No data path fails. The tightest path runs from the RX buffer's port state
through its allocator to the lane binding registers, with 33.3 ps of slack. The path from one ingress
port's TVALID through the bank write arbiters to another port's registered
TREADY, which failed by 28 ps in a trial synthesis when the arbiters chose
their request class from the requests themselves, now has a slack of
331.3 ps. The worst path from ``i_rst_n`` has a slack of 228.6 ps.

Area-oriented mapping (``ABC_AREA = 1``) was tried on the design of an
intermediate stage of the revision. It came to 112,301 cells against 99,769
with the flow's default mapping, and 266 endpoints failed against 226, so it
is not used. Trial mappings of single blocks with the area script (the
transmit assembly buffer and the receiver) also came out larger.

Layout
------

``make pnr UNIT=<unit>`` takes one of the eight units, as its own top, through
the stock flow from synthesis to detailed routing and the flow's final report
(fill, parasitic extraction with the platform's RCX rules, timing at both
corners), and then runs ``syn/pnr_report.tcl``. Work files are written under
``build/pnr/<unit>``, and the summary is the log
``build/pnr/<unit>/logs/asap7/<unit>/base/7_pnr_summary.log``. Placement and
routing use three threads (``PNR_CORES``). ``make pnr`` without a unit runs the
eight units one after another and then ``make gate`` (Gate-level checks), and
fails if any of them fails.

The whole design is not laid out. At 88,197 cells it is past the 40,000 cells
up to which a block is laid out whole, and detailed routing of 60,000 ASAP7
cells took 18 GB, more than a 24 GiB machine shared with other builds can
give. The layout is therefore taken unit by unit.

``syn/pnr.config.mk`` includes ``syn/config.mk`` and changes only the top
(``DESIGN_NAME`` is the unit) and the hierarchy (the unit is flattened), so
every setting in the table of flow settings applies to every unit. The SDC is
the project's, unchanged. Its ``current_design bl_d2d`` is ignored with a
warning (STA-0347) on a unit top, and the flow's rewritten SDC names the unit.

``syn/pnr_report.tcl`` reads the final database with its extracted parasitics
and propagated clocks and fails on any of these:

* a signal net with two or more pins and no wire, or ``design_is_routed``
  false;
* a router DRC count other than zero, counted in the detailed router's
  report ``5_route_drc.rpt``;
* negative setup or hold slack at ``WC`` or ``BC``;
* a missing file (the flow's final metrics ``6_report.json``, the DRC
  report, the parasitics), a missing worst setup or hold slack in those
  metrics, or a worst slack that differs from them by more than 0.1 ps.

It prints the signal nets, the unrouted nets, the DRC count, the worst setup
and hold slack at each corner, the violating endpoints and the worst path of
each kind at each corner.

A unit as top has ports that face other units, not the adapter's
neighbours, and the SDC gives each of them the adapter's budget: 1,000 ps of
maximum input and output delay and the minimum delays of a flop on the far
side.

* A path from a unit input to a unit output gets 500 ps. In the assembled
  design the same path is the middle of a path from a flop of one neighbour
  to a flop of another, and has whatever the two neighbours leave of
  2,500 ps. A unit with such paths can fail on them alone.
* A path from a unit input to a flop, or from a flop to a unit output, gets
  1,500 ps less setup. In the assembled design the two halves of a path
  between two units share one period, so two units that pass can still fail
  together by up to 500 ps. Passing every unit does not show that the
  assembled design meets timing; ``make synth`` times the assembled design
  before placement only.
* The minimum delays are referred to the ideal clock edge at the port.
  After clock tree synthesis each flop's clock arrives later by the tree's
  insertion delay, so every path from an input to a flop fails hold by about
  that delay, and the flow inserts hold buffers on every such path. In the
  assembled design the launching flop's clock has a similar delay.

.. list-table:: Layout runs (``make pnr UNIT=<unit>``, 2,500 ps, WC and BC)
   :header-rows: 1

   * - unit
     - cells after synthesis
     - result
   * - ``bl_link``
     - 522
     - stopped at clock tree synthesis. The clock reaches the flops behind
       the unit's clock gate 187 ps (WC) and 96 ps (BC) after the port, so
       every path from an input to a flop (131 endpoints) fails hold by up to
       140 ps (WC) and 47 ps (BC). The flow's hold repair stops at its buffer
       limit (RSZ-0060) after 166 buffers.
   * - ``bl_sched``
     - 4,577
     - fails on timing. All 7,504 signal nets are routed with no router DRC
       violation. The worst setup slack is -271.0 ps at WC (18 endpoints, on
       the paths from the descriptor inputs to ``o_desc_pop``, which the SDC
       gives 500 ps) and +142.1 ps at BC. The worst hold slack is -4.5 ps at
       WC (one endpoint, from ``i_desc_head`` to a flop) and +16.7 ps at BC,
       after the flow inserted 1,056 hold buffers (7,203 instances in all).
       The run took 1 hour 55 minutes, 1 hour 23 minutes of it in detailed
       routing, which peaked at 2.9 GB.
   * - ``bl_tunnel``
     - 8,979
     - stopped at clock tree synthesis like ``bl_link``: the hold repair
       reached its buffer limit after 2,254 buffers with the worst hold slack
       at -175 ps, on the AXI4-Lite address registers behind their clock
       gates. Run with ``SKIP_CTS_REPAIR_TIMING=1 SKIP_INCREMENTAL_REPAIR=1``,
       which leave out the timing repair after clock tree synthesis and
       global routing, it routes all 11,159 signal nets with no router DRC
       violation. The worst setup slack is +223.2 ps at WC and +371.3 ps at
       BC. The worst hold slack is -200.1 ps at WC (1,299 endpoints) and
       -88.8 ps at BC (1,239), every one on a path from an input port. No
       path between two flops fails hold. Detailed routing took 57 minutes
       and peaked at 4.6 GB.
   * - ``bl_flit_tx``
     - 18,245
     - fails on timing. All 29,536 signal nets are routed with no router DRC
       violation, after 89 hold buffers at clock tree synthesis and 25 after
       global routing. The worst setup slack is -188.6 ps at WC (two
       endpoints, the paths from ``i_link_state`` and ``i_tx_enable`` to
       ``o_rd_push``, which the SDC gives 500 ps) and +177.8 ps at BC. No
       path between two flops fails. The worst hold slack is +11.8 ps. The
       run took 4 hours 5 minutes, 3 hours 38 minutes of it in detailed
       routing, which peaked at 9.9 GB.
   * - ``bl_rxbuf``
     - 19,841
     - stopped in detailed routing, with about 9,900 violations left in its
       third pass after 1 hour 31 minutes (3 hours 54 minutes in all). The timing repair after clock tree synthesis
       took 77 minutes and left hold unrepaired at the RAM write data. After
       global routing, with estimated parasitics, the worst setup slack at
       WC is -119.7 ps between flops (303 endpoints, from an egress port's
       word register through the allocator to the lane selects, the path
       with +33.3 ps before placement) and -329.7 ps from inputs (479
       endpoints, ``i_flush`` at the worst). The worst hold slack is -61.9
       ps at BC (231 endpoints, from the piece data inputs to the RAM write
       data), and no path between two flops fails hold.
   * - ``bl_flit_rx``, ``bl_segbuf``, ``bl_ingress``
     -
     - not run in their present form

Gate-level checks
-----------------

``make gate`` runs two checks on the netlist of ``make synth``
(``build/synth/results/asap7/bl_d2d/base/1_2_yosys.v``, or the netlist named by
``GATE_NETLIST``). Neither synthesizes. The netlist's SRAM macros are
simulated by ``dv/gate/bl_gate_macros.v``, which follows the pins of the
platform's macro views and the behaviour of the RAM wrappers.

``make gate-top`` builds ``tb_top`` in Verilator with the netlist in place of
the RTL of both instances, the platform's combinational cell models and, for
the flops and the clock gate, ``dv/gate/bl_gate_seq_vlt.v`` (the platform's
sequential models clock their data through specify blocks, which Verilator
ignores), and runs the tests named by ``GATE_TESTS`` (``one_channel``) with
no known-issue list.

``make gate-reset`` runs ``dv/gate/tb_gate_reset.sv`` in Icarus Verilog with
the platform's cell models, so every flop and macro row starts unknown. The
adapter is held in reset for 16 cycles and released with its inputs idle and
a PHY that grants training and low power but has no peer. Every valid, ready,
request and interrupt output, the link state and the remote frame pulse must
be known from the last reset cycle to 400 cycles after it. With
``GATE_RESET_ARGS=+loopback`` the die receives its own flits.

.. list-table:: Gate-level runs
   :header-rows: 1

   * - check
     - result
   * - ``make gate-reset``
     - passes. 1,280 data output bits are unknown in the first cycle, and
       every control output is known from the last reset cycle on. The link
       ends in ``LINK_INIT``, waiting for a peer.
   * - ``make gate-reset GATE_RESET_ARGS=+loopback``
     - fails. The second beat of the first INIT flit carries unknown bits in
       bytes 12, 20, 24 and 25 of the beat (zero in an INIT flit) and an
       unknown CRC, and ``o_phy_tx_valid`` is unknown from 10 cycles after reset.
       The cause is not found: it can be X pessimism of the mapped beat
       multiplexer, whose other sources (the assembly bytes and the replay
       RAM) start unknown, or a real fault.
   * - ``make gate-top``
     - ``one_channel`` (seed 1) passes, ending at cycle 3,444 with no error.
