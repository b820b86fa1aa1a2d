Known issues
============

Each entry is a missed target, a test that fails, a feature or check not in
place yet, or a weakness found by reasoning. The README carries the same list.

.. list-table::
   :header-rows: 1

   * - issue
     - reason
   * - 107,061 standard cells against the target of below 40,000
       (``make synth``)
     - The area revision took the design from 139,445 cells, but every unit
       is still over its budget (``synthesis.rst``): ``bl_ingress`` 23,020
       against 12,500, ``bl_segbuf`` 9,431 against 4,500, ``bl_sched`` 4,210
       against 2,000, ``bl_flit_tx`` 18,807 against 8,000, ``bl_flit_rx``
       16,441 against 4,200, ``bl_rxbuf`` 25,213 against 5,500, ``bl_link``
       677 against 500 and ``bl_tunnel`` 9,209 against 2,800 (after two
       passes). Area-oriented mapping made the design larger.
   * - The reworked receiver and RX buffer are not in the design
     - Storing segments at their payload positions, with lanes bound to a
       port for a segment and one output register per port, cuts about
       16,000 cells, but it serves one new egress segment per cycle. 16
       phase-aligned channels then reach 89 to 91 cycles of latency (tests
       ``sparse_samples``, ``latency`` and ``latency_time``), so that rework
       is kept out until the serialization is removed.
   * - Test ``one_channel_rate`` fails
     - One egress port with TREADY always high takes 0.78 beats per cycle
       from the present RX buffer. The receiver then holds 34 of the
       channel's 36 slots and ingress backs up. The RX buffer rework reaches
       1.00 beats per cycle but is not in the design.
   * - Test ``tunnel_offsets`` fails its coverage of tunnel headers at
       offsets 1 to 51
     - The transmitter opens a flit for every tunnel segment, which saves
       about 700 cells, so only offset 0 occurs on the wire between two
       instances. The receiver's extraction at the other offsets is checked
       by the receiver rework's unit testbench, which is not in the design
       yet.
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
   * - Tests ``rate_weights`` and ``rate_weights_eight`` fail: rates are
       not met when the backlogged channels ask for more than the link
     - Every backlogged channel gets an equal share whatever its rate. With
       RATE 1,400 on channels 0 and 1 and 200 on the other 14, every channel
       delivers about 410 bytes per 256 cycles. With channels 0 to 7 only,
       1,433 on channel 0 and 500 on the others, every channel delivers
       about 836.
   * - Planted fault rows 27 and 33 survive, so ``make mutants`` fails
     - Row 27 sets the flag that latches the local limits in ``bl_link``,
       and no test observes which limits the peer uses after a ``RESERVE``
       or ``POOL_CAP`` change before a fresh start. Row 33 inverts the visit
       budget check of ``bl_sched``, which only the rate weighting tests
       can see, and they fail on the design itself.
   * - The go-back-N progress property is bounded at depth 36
       (``make formal``)
     - It did not close by induction within five minutes.
   * - Coverage is not measured
     - The coverage target is not set up yet.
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
