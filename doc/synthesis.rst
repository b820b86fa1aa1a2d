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

All figures are from ``make synth``. Setup slack is taken at the ``WC`` corner
before placement, with ideal clocks and no wire parasitics.

.. list-table:: Standard cells by unit (SRAM macros excluded)
   :header-rows: 1

   * - unit
     - cells
     - budget
     - SRAM macros
   * - ``bl_ingress``
     - 35,854
     - 11,500
     - 0
   * - ``bl_segbuf``
     - 5,427
     - 2,000
     - 4
   * - ``bl_sched``
     - 9,364
     - 2,000
     - 0
   * - ``bl_flit_tx``
     - 30,272
     - 6,000
     - 0
   * - ``bl_flit_rx``
     - 17,034
     - 4,000
     - 0
   * - ``bl_rxbuf``
     - 24,869
     - 8,500
     - 9
   * - ``bl_link``
     - 634
     - 500
     - 0
   * - ``bl_tunnel``
     - 3,302
     - 3,000
     - 0
   * - ``bl_d2d`` glue
     - 51
     -
     - 0
   * - total
     - 126,807
     - target below 40,000
     - 13

The total is 126,807 standard cells against the target of below 40,000, so
the target is missed. Flops account for 16,454 cells and buffers inserted by
abc for 13,127. The replay buffer is not in the count. Its RAM has no read
path yet, so yosys removes the ``fakeram7_64x256`` instance and the count was
not taken with every feature built in.

.. list-table:: Ten worst setup endpoints (WC, before placement)
   :header-rows: 1

   * - startpoint
     - endpoint
     - slack (ps)
   * - ``i_phy_rx_data[1]``
     - ``u_flit_rx/crc_r[18]``
     - -2529.1
   * - ``i_phy_rx_data[1]``
     - ``u_flit_rx/crc_r[24]``
     - -2517.7
   * - ``i_phy_rx_data[1]``
     - ``u_flit_rx/crc_r[26]``
     - -2514.9
   * - ``i_phy_rx_data[1]``
     - ``u_flit_rx/crc_r[27]``
     - -2509.2
   * - ``i_phy_rx_data[1]``
     - ``u_flit_rx/crc_r[17]``
     - -2502.3
   * - ``i_phy_rx_data[1]``
     - ``u_flit_rx/crc_r[6]``
     - -2502.3
   * - ``i_phy_rx_data[1]``
     - ``u_flit_rx/crc_r[8]``
     - -2498.3
   * - ``i_phy_rx_data[1]``
     - ``u_flit_rx/crc_r[21]``
     - -2496.2
   * - ``i_phy_rx_data[1]``
     - ``u_flit_rx/crc_r[15]``
     - -2492.9
   * - ``i_phy_rx_data[1]``
     - ``u_flit_rx/crc_r[19]``
     - -2489.5

.. list-table:: Worst setup path and failing endpoints by unit
   :header-rows: 1

   * - unit
     - failing endpoints
     - worst slack (ps)
     - worst path
   * - ``bl_flit_rx``
     - 32
     - -2529.1
     - ``i_phy_rx_data[1]`` to ``crc_r[18]``
   * - ``bl_flit_tx``
     - 1,831
     - -1853.3
     - ``u_replay.acked_r[0]`` to ``o_phy_tx_data[251]``
   * - ``bl_ingress``
     - 486
     - -1187.0
     - ``g_port[1].u_port.o_wr_banks[0]`` through the ``bl_segbuf`` write
       allocator to ``g_port[13].u_port.o_wr_banks[0]``
   * - ``bl_segbuf``
     - 5
     - -63.7
     - ``u_flit_tx/beat1_r`` to ``u_rd_alloc.word_r[17]``
   * - ``bl_sched``
     - 0
     - 21.6
     -
   * - ``bl_rxbuf``
     - 0
     - 138.4
     -
   * - ``bl_tunnel``
     - 0
     - 1034.6
     -
   * - ``bl_link``
     - 0
     - 1075.5
     -

In all, 2,354 endpoints fail setup, with a total negative slack of
-425,798 ps. The worst path from ``i_rst_n`` has a slack of 30.2 ps.

The two CRC paths are long chains of XOR cells. The receiver computes its CRC
from ``i_phy_rx_data`` in the cycle in which the beat arrives, after the
1,000 ps input delay. The transmitter computes the CRC field of beat 1 in the
cycle in which the beat is selected. The ingress path is a round trip through
the write allocator within one cycle.
