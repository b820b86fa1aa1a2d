Design review
=============

The plan was reviewed twice before and during design by reviewers who had no
part in it. Each row gives the failing case, its severity, the fix and the
test or run that covers it. A cover that is not yet in place is marked as
open, and the row also stands in the known-issues list of the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - no.
     - failing case
     - severity
     - fix
     - cover
   * - 1
     - A CRC error inside a burst of 3-piece flits is followed by back-to-back
       replays that deliver two pieces per cycle to a receiver that unpacks
       one.
     - high
     - The replay buffer keeps each flit's piece count, replays count towards
       the piece debt and wait for an empty slot.
     - ``make model`` (transmit pipeline model: piece queue bound of four,
       replay with the debt rule); ``make unit-gbn`` (CRC errors inside
       three-piece bursts); ``make top`` test ``crc_three_piece``. The
       receiver asserts in every simulation that its flit queue never
       overflows.
   * - 2
     - After a one-sided reset, an ACTIVE side takes every later fresh INIT
       as a new peer reset and flushes again.
     - high
     - Three-step INIT handshake with a seen flag. Only a fresh INIT without
       seen means a peer reset.
     - ``make model`` (link model, safety and liveness); ``make top`` tests
       ``reset_a``, ``reset_b``, and ``reset_a_init`` and ``reset_b_init``
       (first INITs corrupted, the two sides leaving training at different
       times).
   * - 3
     - Tunnel tags alias after timeouts, so a late response completes a newer
       access with wrong data.
     - high
     - 8-bit tags matched only against the oldest access, unsent requests
       withdrawn, responses of a lost peer discarded.
     - ``make top`` tests ``tunnel_stale`` (a response delayed past the
       timeout while new accesses are issued) and ``tunnel_far_reset``.
   * - 4
     - After a peer-reset flush the transmit stream restarts inside a
       segment, and the receiver parses data as a header.
     - high
     - Both segment streams restart at a header. The transmitter discards the
       rest of every partly sent packet, and egress ports close open packets
       with a TKEEP-zero TLAST beat.
     - ``make top`` tests ``reset_a`` and ``reset_b`` (every packet sent after
       the link returns arrives exactly); ``make unit-rxbuf`` (flush mid-packet
       gives the TKEEP-zero TLAST beat).
   * - 5
     - Segments dropped without a slot never return their credit, and the
       channels stop one by one.
     - medium
     - Every dropped segment increments its class counter at once.
     - ``make unit-rxbuf`` (134 segments on a stalled channel, 6 dropped, all
       134 credits returned); every ``make top`` test ends with each class's
       freed count equal to the segments sent on it.
   * - 6
     - 16 phase-aligned channels at 70% load plus a TIME flit inside the burst
       take 81 cycles.
     - high
     - TIME ranks below new DATA with a bounded wait, the queueing budget is
       25 cycles, and two pipeline stages were removed.
     - ``make top`` test ``latency`` (worst beat within the target, see the
       README). Open: no frame pulse is placed in the burst yet.
   * - 7
     - Synchronized channels with equal tails all write one segment-buffer
       bank.
     - high
     - Word ``k`` of channel ``c`` lies in bank ``(k + c) mod 4``.
     - ``make unit-segbuf_alloc`` (equal tails on all 16 channels); ``make
       top`` test ``latency`` requires that no paced source sees TREADY low.
       Open: that check still fails for one or two cycles per sample period,
       because all 16 two-beat writes are requested in the same cycle.
   * - 8
     - The cell budget cannot hold the storage the plan needs when every flop
       has a hold multiplexer.
     - high
     - Wide register groups are clock-gated, link pointers move to a RAM bank
       and the free list is a bitmap.
     - ``make synth`` reports cells per unit. Open: the design is over the
       target (see the README).
   * - 9
     - Fixed lane maps cannot carry admissible rate sets such as four
       channels at 1,433 bytes per 256 cycles.
     - medium
     - Any port to any lane at both ends, and 2-entry output buffers per
       egress port.
     - ``make top`` tests ``rate_quad`` and ``rate_five``.
   * - 10
     - Sparse sources (one 4-byte sample per beat, 0.31 beats per cycle on 16
       ports) need 4.9 lane operations per cycle.
     - high
     - A lane operation takes both beats of a skid buffer.
     - ``make top`` test ``sparse_samples``.
   * - 11
     - The recovered frame pulse is off by half the path asymmetry.
     - medium
     - A programmed asymmetry correction is added to the offset.
     - ``make top`` test ``time_transfer`` at PHY latencies 8/8, 16/16 and
       8/16 with the correction programmed: every recovered pulse within one
       cycle of its ideal time.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - no.
     - failing case
     - severity
     - fix
     - cover
   * - 1
     - After a hold-timer close the next beat writes the last word of the
       closed segment, possibly in the cycle the transmitter reads it. A real
       two-port array does not define the read data, and the damage happens
       before the CRC.
     - high
     - Every segment starts on a word boundary, so a word of a closed segment
       is never written again.
     - ``bl_ram_1r1w`` asserts that a read and a write never meet on one row,
       in every simulation; ``make top`` tests with hold-timer closes
       (``sparse_samples``, ``latency``, ``random_keep``).
   * - 2
     - A retrain while only one side has reached ACTIVE leaves a resuming and
       a fresh side whose INITs never agree, or makes one side flush
       although nothing was reset.
     - high
     - A resuming side and a fresh side with seen set agree, seen is kept
       through a retrain, and both resume from the exchanged sequence numbers.
     - ``make model`` (link model: the liveness property fails without the
       rule and passes with it). Open: a top-level forced retrain during the
       handshake.
   * - 3
     - Reservations raised while the link runs take effect at a resuming
       retrain while the old pool is still occupied, so more segments can be
       in flight than there are slots.
     - high
     - Reservations, pool and caps are latched only at a fresh start and
       advertised unchanged in every resuming INIT.
     - ``make top`` test ``reserve_retrain`` (``RESERVE`` raised on both
       dies, then a forced retrain mid-traffic: no loss, no dropped
       segment).
   * - 4
     - A tunnel response queued before a peer reset answers the first read
       after it, because the tag counter restarted.
     - high
     - Every response queued or being assembled is discarded when the peer
       is lost.
     - ``bl_tunnel`` discards every queued response on a flush, checked by
       a scratch testbench only. Open: a top-level test of this exact order
       (far response queued, then the near die reset, then a new read).
   * - 5
     - With every tail at byte 4, two-beat operations of 4-byte samples keep
       straddling two words and need 4.9 bank writes per cycle.
     - high
     - When the head beat alone brings the tail to a word boundary, only that
       beat is taken.
     - ``make top`` test ``sparse_samples``.
   * - 6
     - A side in low power is not woken by received DATA and never
       acknowledges it, so the peer replays and retrains after every idle
       period.
     - high
     - Low power is left whenever an entry condition stops holding,
       including received DATA and unsent ack or credit news.
     - ``make top`` test ``lp_one_sided`` (one die with low power enabled,
       the other without: acks within 13 cycles, no replay or retrain).
