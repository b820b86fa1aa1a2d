Known issues
============

Each entry is a missed target, a test that fails, a feature or check not in
place yet, or a weakness found by reasoning. The README carries the same list.

.. list-table::
   :header-rows: 1

   * - issue
     - reason
   * - 88,197 standard cells against the target of below 40,000
       (``make synth``)
     - Two area passes took the design from 139,445 cells, but every unit
       is still over its budget (``synthesis.rst``):
       ``bl_ingress`` 17,352 against 12,500, ``bl_segbuf`` 8,762 against 4,500,
       ``bl_sched`` 4,819 against 2,000, ``bl_flit_tx`` 20,020 against 8,000,
       ``bl_flit_rx`` 8,194 against 4,200, ``bl_rxbuf`` 19,632 against 5,500,
       ``bl_link`` 546 against 500 and ``bl_tunnel`` 8,819 against 2,800.
       Area-oriented mapping made the design and single blocks larger. The
       estimated floor of the named structures is about 63,000.
   * - Setup slack before placement is +33.3 ps at the slow corner
       (``make synth``)
     - The worst path runs from an egress port's word register through the
       RX buffer's allocator to its lane binding registers. Placement and
       routing add wire delay that this figure does not hold (see the
       layout entry below).
   * - Layout is run on five units only, and every one fails
       (``make pnr UNIT=<unit>``)
     - ``bl_sched`` routes with every net routed and no router DRC
       violation, but fails setup by 271.0 ps and hold by 4.5 ps at WC.
       ``bl_link`` stops at clock tree synthesis, because every path from an
       input to a flop fails hold by up to 140 ps and the flow's hold repair
       stops at its buffer limit. ``bl_tunnel`` stops there for the same
       reason (2,254 hold buffers, 175 ps short). Run again with
       ``SKIP_CTS_REPAIR_TIMING=1 SKIP_INCREMENTAL_REPAIR=1``, it routes
       11,159 nets with none unrouted and no router DRC violation, meets
       setup (+223.2 ps at WC, +371.3 ps at BC) and fails hold by 200.1 ps
       at WC and 88.8 ps at BC on 1,299 endpoints. Every one of those paths
       starts at an input port, whose minimum delay of 50 ps counts from the
       ideal clock edge while the unit's clock reaches its flops 90 to 270
       ps later, and no path between two flops fails hold. ``bl_flit_tx``
       routes 29,536 nets with none unrouted and no router DRC violation and
       meets hold (+11.8 ps), but misses setup by 188.6 ps at WC on two
       endpoints, both paths from an input (``i_link_state``,
       ``i_tx_enable``) to ``o_rd_push``, which the SDC gives 500 ps.
       ``bl_rxbuf`` did not finish detailed routing (about 9,900 violations
       after 1 hour 31 minutes of it). After global routing, with estimated
       parasitics, it misses setup at WC by 119.7 ps on 303 paths between
       flops, from an egress port's word register through the allocator to
       the lane selects, and by 329.7 ps on 479 paths from inputs
       (``i_flush`` at the worst), and hold at BC by 61.9 ps on 231 paths
       from inputs. Layout and timing after routing have not been run on
       ``bl_flit_rx``, ``bl_segbuf`` and ``bl_ingress`` in their present
       form, because each run takes hours. The whole design is laid out
       unit by unit, not whole, because its detailed routing does not fit in
       the machine's memory.
   * - The project SDC does not fit a unit laid out as its own top
     - It gives every unit port the adapter's 1,000 ps input and output
       delays, so a path from a unit input to a unit output gets 500 ps, and
       the minimum delays are referred to the ideal clock edge. Before
       placement ``bl_sched``, ``bl_segbuf``, ``bl_ingress`` and ``bl_flit_tx``
       already fail such paths and ``bl_rxbuf`` an input-to-flop path, and
       units that pass alone would not show that the assembled design meets
       timing (``synthesis.rst``, Layout).
   * - The synthesized netlist sends unknown bytes with the PHY looped back
     - Started from X in Icarus with its own flits looped back
       (``make gate-reset GATE_RESET_ARGS=+loopback``), the second beat of
       its first INIT flit carries unknown bits in bytes 12, 20, 24 and 25
       of the beat and an unknown CRC, and ``o_phy_tx_valid`` becomes unknown. It
       can be X pessimism of the mapped beat multiplexer or a real fault.
   * - Test ``tunnel_offsets`` fails its coverage of tunnel headers at
       offsets 1 to 51
     - The transmitter opens a flit for every tunnel segment, which saves
       about 700 cells, so only offset 0 occurs on the wire between two
       instances. The receiver's extraction at every offset from 0 to 53 is
       checked by ``make unit-flit_rx_unpack``.
   * - Planted fault row 41 survives and is waived
     - It sets the tunnel request credit flag of ``bl_sched`` in the cycle
       after a reset or flush, in which the draining planner offers no
       tunnel grant, so no test can see it. Row 4 is the other waived row
       (``dv/tests/cases/mutants.tsv``).
   * - A backlogged egress port beside 15 busy ports takes under 7 beats
       in 8 cycles, the RX buffer's target. Tests ``egress_share_15`` and
       ``egress_share_13`` fail at 0.70 beats per cycle (``make top``), and
       the unit testbench of ``make unit-rxbuf`` measures 0.631 to 0.896
       over every port (seeds 101 to 112, every port in turn)
     - A streaming port keeps its lane across a segment end, so the
       boundary costs it no new binding, but its first beat still needs a
       bank read from the load bus or a prime, its fetch competes with the
       other ports' fetches, and it gives its lane up when the turn is short
       of one. Every port stays above 0.63 beats per cycle, which the unit
       testbench and ``egress_share_every_port`` check. Both tests and the
       unit seeds are listed as expected failures with their messages.
   * - The floor of 0.63 beats per cycle on every backlogged egress port
       holds with little margin
     - The unit testbench measures 0.631 (seed 104, port 10) and 0.633
       (seed 105, port 6), and the top level 0.666 at its lowest. The loss
       comes mostly from a port that gives its kept lane up to a starved
       turn and then waits about 30 cycles for another, so another seed can
       fall under the floor.
   * - The longest wait of a ready egress port with a stored segment is a
       tested figure
     - The interface states 128 cycles, and the unit testbench measures 56
       to 106 cycles over seeds 1 to 30 after every port is released at once
       (``egress_wait_all`` passes at 86 cycles at the top level). The turn
       port takes a free lane only when its first bank fits, so the bound
       does not hold by construction.
   * - The latency target holds with little margin
     - The top-level tests measure 77 to 78 cycles against 80 on their
       seeds, and ``sparse_samples`` measured 80 to 81 cycles on seed 2 in
       trial runs. Planted fault row 37 is killed only by this margin.
   * - One beat per cycle per ingress port holds only while early bank
       requests are granted
     - A beat that leaves two words waiting (for example 5 bytes, then a
       7-byte TLAST beat) drops TREADY for a cycle unless the first word's
       bank was granted in the same cycle. Only urgent requests have a
       bounded wait (under 16 cycles), and a plain request becomes urgent at
       its segment's hold-timer close.
   * - The scheduler can take about 144 cycles to see returned credit under
       full load
     - Idle channels are rescanned one per cycle and the pool estimate lags
       by up to two sweeps.
   * - The rate guarantee rests on an argument and simulation, not a proof
     - The interface states at least (n - 1) x RATE - 117 wire bytes over n
       periods under stated conditions. The rate tests check every window of
       17 periods and 128 cycles against 15 x RATE, so they would miss a
       shortfall of under about 14%.
   * - Refills cost the latency margin when every channel is rated
     - A refill takes a free scheduler cycle that the credit rescan would
       otherwise use. With all 16 channels rated, the aligned latency burst
       measured 80 cycles in a trial run, against 77 with rate zero, which
       is what the latency tests program.
   * - The go-back-N progress property is bounded at depth 36
       (``make formal``)
     - It did not close by induction within five minutes.
   * - Coverage counts procedural code only
     - Verilator places no coverage points on continuous assignments, and
       points are merged per source line, so a line of a port instance
       counts as covered when any of the 16 instances reaches it. Four cover
       points (duplicate, peer reset, tunnel timeout, TIME drop) are read
       from the design's own counters. One coverage waiver (the saturation
       of the replay timer) rests on reasoning, not on a proof.
   * - The third area pass was not built, and several review covers are
       open
     - The half-flit assembly ring, tunnel segments only at payload offset 0
       and descriptors pushed only when complete were planned to save about
       8,000 to 13,000 cells and are not in the design. The design review
       marks these covers open: the latency tests on eight or more seeds and
       the directed aligned burst (rows 19 and 24), the rewritten
       ``tunnel_offsets`` (row 20), a directed test of headers at offsets 26
       and 27 (row 22), a tunnel segment granted behind a straddling piece
       at saturation (row 25), and the rate tests with changing load, a
       ``RATE`` write while running, rate-zero channels beside rated ones
       and a blocked channel (row 18).
   * - Some corners have no test
     - No test writes ``RATE`` with partial strobes, ``RESERVE`` or
       ``LP_CTRL.DELAY`` during a handshake or an idle count, or
       ``HOLD_CYCLES`` while segments are open, and none sends an INIT flit
       within 19 cycles of a TIME flit or holds a hold close past the
       256-cycle wrap of the shared hold count. The replay testbench cannot
       see a replayed header with a stale ack.
   * - The far side of the register tunnel has no timeout of its own
     - A far subordinate that never answers blocks its slot, and later
       accesses then time out at the near side.
   * - A DATA flit that carries a tunnel request carries nothing else
     - The flit closes after the request, so that a request whose access
       ends before the flit starts can be dropped whole. Register traffic
       beside saturated streams costs up to one flit per request.
   * - ``CNT_TIME_DROPPED`` infers a lost TIME flit from a gap in frame times
     - The receiver does not report the kind of a flit with a bad CRC, so
       several lost TIME flits in a row count as one.
   * - Far frame pulses must be at least 19 cycles apart
     - A good TIME flit that arrives within 19 cycles of the previous one
       replaces it before the shared adder has updated every output.
   * - A restarted side relies on the PHY retraining both sides
     - The heard flag of an INIT is cleared when a side leaves training, so a
       PHY that stays trained through a side's reset or restart, against
       the interface's rule, would let a stale INIT through.
   * - A side whose peer never requests low power leaves its request at
       every send window
     - While the PHY has not acknowledged, the request drops for a few
       cycles in every INIT period so that a due ACK refresh can leave.
   * - The receiver's flit storage bound is checked in simulation only
     - A peer that broke the piece rule would overflow it and lose a flit
       without any error count.
