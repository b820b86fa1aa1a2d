Known issues
============

Each entry is a missed target, a test that fails, a feature or check not in
place yet, or a weakness found by reasoning. The README carries the same list.

.. list-table::
   :header-rows: 1

   * - issue
     - reason
   * - 131,252 standard cells against the target of below 40,000
       (``make synth``)
     - The ingress lanes and per-port planners, the transmit assembly ring,
       the receive buffer's output buffers and lane selects, and the
       receiver's piece rotation each need several times their budget. No
       area reduction has been made yet.
   * - Nine setup endpoints fail by up to 55.6 ps at the slow corner before
       placement (``make synth``)
     - The write allocator's priority pointer drives the rotation of all 16
       requests, and the grant returns into the ingress request registers in
       the same cycle. The allocator was reworked once (from -1,235 ps) and a
       second attempt, precomputing both outcomes in every port, was dropped
       because it cost 5,400 cells and timed worse before buffering. No
       layout has been run.
   * - Test ``latency`` fails its check that no paced source ever sees TREADY
       low
     - When all 16 paced sources present in the same cycle, every port asks
       for its two-beat write at once and half of them wait one or two
       cycles. A third skid entry per port would remove it at about 1,300
       flops. The worst beat latency, 74 cycles, is within the target.
   * - Only 5 of the 30 planted faults run in CI
     - The other 25 need a top-level build each and run with ``make
       mutants-all``, which has not been run in full. A partial run on an
       earlier revision found row 4 (a tunnel path of ``bl_sched``) surviving
       its listed test.
   * - No proof of credit conservation. The go-back-N progress property is
       bounded at depth 36
     - The credit proof spans three units and was not written yet. The
       progress property did not close by induction within five minutes.
   * - Coverage is not measured
     - The coverage target is not set up yet.
   * - Low-power idle can hang the link after a lost credit return
     - The ACK refresh does not run in low power, so if the last ACK carrying
       a credit return is corrupted just before entry, a peer waiting on that
       credit never requests low power and the side in low power never
       resends. Found by reasoning, with no test yet.
   * - ``LP_CTRL.DELAY`` must be at least the PHY's one-way latency
     - A shorter delay lets a flit in flight reach a receiver that the
       low-power acknowledgement has already disabled. Nothing enforces it.
   * - The far side of the register tunnel has no timeout of its own
     - A far subordinate that never answers blocks its slot, and later
       accesses then time out at the near side.
   * - A read accepted behind a write address waits for that write's data
     - A manager that holds back W until a read completes deadlocks the
       subordinate port.
   * - ``CNT_TIME_DROPPED`` infers a lost TIME flit from a gap in frame times
     - The receiver does not report the kind of a flit with a bad CRC, so
       several lost TIME flits in a row count as one.
   * - Design review rows marked open in ``doc/design_review.rst``
     - Their directed tests are not written yet.
