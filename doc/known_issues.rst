Known issues
============

Each entry is a missed target, a test that fails, a feature or check not in
place yet, or a weakness found by reasoning. The README carries the same list.

.. list-table::
   :header-rows: 1

   * - issue
     - reason
   * - 86,241 standard cells against the target of below 40,000
       (``make synth``)
     - Two area passes took the design from 139,445 cells, but every unit
       is still over its budget (``synthesis.rst``):
       ``bl_ingress`` 17,695 against 12,500, ``bl_segbuf`` 8,798 against 4,500,
       ``bl_sched`` 4,711 against 2,000, ``bl_flit_tx`` 19,372 against 8,000,
       ``bl_flit_rx`` 8,171 against 4,200, ``bl_rxbuf`` 18,095 against 5,500,
       ``bl_link`` 533 against 500 and ``bl_tunnel`` 8,813 against 2,800.
       Area-oriented mapping made the design and single blocks larger.
   * - Test ``tunnel_offsets`` fails its coverage of tunnel headers at
       offsets 1 to 51
     - The transmitter opens a flit for every tunnel segment, which saves
       about 700 cells, so only offset 0 occurs on the wire between two
       instances. The receiver's extraction at every offset from 0 to 53 is
       checked by ``make unit-flit_rx_unpack``.
   * - Tests ``rate_weights`` and ``rate_weights_eight`` fail: programmed
       rates are not met when every channel is backlogged
     - Each backlogged channel gets an equal share whatever its rate. With
       RATE 1,400 on channels 0 and 1 and 200 on the other 14, every channel
       delivers about 410 bytes per 256 cycles. With channels 0 to 7 only,
       1,433 on channel 0 and 500 on the others, every channel delivers
       about 836. A visit ends when the channel's two-entry descriptor queue
       runs dry, and its unused budget is dropped, so every visit carries
       about two segments whatever the rate.
   * - Planted fault row 33 survives and is waived
     - It inverts the visit budget check of ``bl_sched``, which only the
       rate weighting tests can see, and they fail on the design itself.
       Row 4 is the other waived row (``dv/tests/cases/mutants.tsv``).
   * - A backlogged egress port beside 15 busy ports with random stalls
       takes 0.63 to 0.86 beats per cycle against 7 in 8
       (``make unit-rxbuf``, seeds 101 to 112)
     - Its segment boundaries cost cycles, because its last beat, its next
       fetch and its next lane binding each compete with the other ports.
       Keeping the lane across segments reached 0.84 to 0.90 but failed
       timing at the RX buffer's link and metadata read address. The seeds
       that run this phase alone are listed as known failures, and seeds 1
       to 12 run every other phase.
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
       by up to two sweeps. A channel programmed below 59 bytes per 256
       cycles gets one segment per visit, which is more than its rate.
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
   * - A read accepted behind a write address waits for that write's data
     - A manager that holds back W until a read completes deadlocks the
       subordinate port.
   * - ``CNT_TIME_DROPPED`` infers a lost TIME flit from a gap in frame times
     - The receiver does not report the kind of a flit with a bad CRC, so
       several lost TIME flits in a row count as one.
   * - Far frame pulses must be at least 19 cycles apart
     - A good TIME flit that arrives within 19 cycles of the previous one
       replaces it before the shared adder has updated every output.
   * - A side whose peer never requests low power leaves its request at
       every send window
     - While the PHY has not acknowledged, the request drops for a few
       cycles in every INIT period so that a due ACK refresh can leave.
   * - The receiver's flit storage bound is checked in simulation only
     - A peer that broke the piece rule would overflow it and lose a flit
       without any error count.
