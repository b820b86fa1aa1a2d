Design review
=============

The plan was reviewed twice before and during design by reviewers who had no
part in it. Each row gives the failing case, its severity, the fix and the
test or run that covers it. A cover that is not yet in place is marked as
open, and the known-issues list names it.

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
       receiver asserts in every simulation that its flit storage never
       overflows.
   * - 2
     - After a one-sided reset, an ACTIVE side takes every later fresh INIT
       as a new peer reset and flushes again.
     - high
     - Three-step INIT handshake with a seen flag. Only a fresh INIT without
       seen means a peer reset. A heard flag, cleared on every training,
       keeps a side that was reset or restarted from completing on, or
       taking credit counts from, an INIT of its peer's previous epoch, and
       a fresh side takes no credit counts.
     - ``make model`` (link model, safety and liveness; it fails without the
       heard rule or with credit counts taken while fresh); ``make top``
       tests ``reset_a``, ``reset_b``, and ``reset_a_init`` and
       ``reset_b_init`` (first INITs corrupted, the two sides leaving
       training at different times).
   * - 3
     - Tunnel tags alias after timeouts, so a late response completes a newer
       access with wrong data.
     - high
     - 8-bit tags matched only against the oldest access, unsent requests
       withdrawn, responses of a lost peer discarded. A request counts as
       sent only when its DATA flit starts, so one that waits in the
       transmitter across a retrain is dropped there once its access has
       ended, and its credit passes to the next request.
     - ``make top`` tests ``tunnel_stale`` (a response delayed past the
       timeout while new accesses are issued) and ``tunnel_far_reset``.
       Open: a top-level test that drops the link while a request waits in
       the transmitter and keeps it down past the timeout.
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
     - ``make top`` tests ``latency`` (worst beat within the target, see the
       README) and ``latency_time`` (frame pulses swept through the bursts, so
       that TIME flits fall between the burst's DATA flits).
   * - 7
     - Synchronized channels with equal tails all write one segment-buffer
       bank.
     - high
     - Word ``k`` of channel ``c`` lies in bank ``(k + c) mod 4``.
     - ``make unit-ingress`` (16 ports at one beat per cycle, 16 sparse
       sources); ``make top`` test ``latency`` requires that no paced source
       sees TREADY low.
   * - 8
     - The cell budget cannot hold the storage the plan needs when every flop
       has a hold multiplexer.
     - high
     - Wide register groups are clock-gated, link pointers move to a RAM bank
       and the free list is a bitmap.
     - ``make synth`` reports cells per unit. Open: the design is over the
       target (see the README and the area revision below).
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
       rule and passes with it); ``make top`` test ``retrain_one_active`` at
       PHY latencies 8/8 and 16/16 (training dropped while one side is
       ACTIVE and the other still in INIT: no loss, no peer reset counted).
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
     - ``make top`` test ``tunnel_rsp_before_reset`` (the far response is
       released while the near die is in reset, and the first read after
       the reset completes with its own data).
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
   * - 7
     - A low-power request hangs the link when the ACK that returns a credit
       is lost just before entry, because the peer's data waits on that
       credit and the requesting side has stopped sending.
     - high
     - Until the PHY acknowledges, the requesting side drops its request for
       a few cycles in every INIT period and lets a due ACK refresh leave, and
       a side with data blocked on credit counts as busy.
     - ``make top`` tests ``lp_lost_credit_ab`` and ``lp_lost_credit_ba``
       (every byte delivered without a replay-limit retrain).
   * - 8
     - A low-power entry delay shorter than the PHY latency lets a flit in
       flight reach a side that has seen the acknowledgement.
     - medium
     - The PHY acknowledges low power only after delivering every beat in
       flight (a rule of the PHY interface in ``interface.rst``).
     - The PHY model obeys the rule and the testbench asserts that no beat
       arrives while the acknowledge is high; ``make top`` test
       ``lp_short_delay`` at PHY latencies 8/8 and 16/16.

Area revision
-------------

The plan was revised for area after the first full synthesis, and the
revision was reviewed by a reviewer who had no part in it, with a small cycle
model and trial mappings.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - no.
     - failing case
     - severity
     - fix
     - cover
   * - 12
     - With one bank per read entry per cycle, a flit of seven words of one
       segment completes seven cycles after its first read, so a small
       assembly buffer cannot keep line rate.
     - high
     - The entry at the head of the read allocator's rotating order takes
       every bank of its next four words.
     - ``make formal`` (read-allocator proof) and the assertion
       ``a_top_full`` in ``bl_segbuf_rd_alloc``; ``make top`` tests
       ``efficiency`` and ``latency`` with the three-flit assembly buffer.
   * - 13
     - Two-entry egress buffers, the 16-way bank write selects and a
       three-flit assembly buffer overrun the units' budgets by about 9,000
       cells.
     - high
     - One output register per egress port, with a refused beat dropped and
       read again from its slot, and budgets stated beside a bottom-up
       estimate.
     - ``make synth`` (cells per unit); ``make top`` tests
       ``egress_stall_all`` (random stalls on every port at full rate) and
       ``one_channel_rate`` (one port at a beat per cycle); ``make
       unit-rxbuf`` (16 ports with random stalls, drops with credit return).
       The units stay over their budgets (see the known issues).
   * - 14
     - Without the receiver's rotator, a tunnel segment is not realigned for
       ``bl_tunnel``.
     - medium
     - The receiver extracts a tunnel segment with a word select and one
       funnel shift.
     - ``make unit-flit_rx_unpack`` (stream and tunnel headers at every
       offset from 0 to 53, from its own model). At the top level only
       offset 0 occurs, because the transmitter opens a flit for every
       tunnel segment, so ``make top`` test ``tunnel_offsets`` fails its
       coverage of the other offsets (a known issue).
   * - 15
     - A replay of two three-piece flits raises the piece debt to one, and an
       already planned three-piece flit would raise it to two.
     - high
     - Any flit, new or replayed, that would raise the debt above one waits
       for one empty slot.
     - ``make top`` test ``debt_replay`` (the wire monitor checks the debt
       after every flit) with the transmitter's assertion on the debt and the
       receiver's assertion on its flit storage.
   * - 16
     - One beat closes a segment at 56 bytes and a second at TLAST while
       only one descriptor entry is free, and the eop is lost.
     - high
     - A close waits for a free descriptor entry, and the bytes behind it
       stay in the port's buffer.
     - ``make unit-ingress`` (the exact case, and full descriptor queues);
       ``make top`` test ``close_two_blocked`` (the channel's credit blocked).

Third area pass and rate scheduling
-----------------------------------

After the second area pass the RTL and the synthesis figures were studied for
structural savings, and the scheduler and the top-level results were read
against the requirements. The plan for a third area pass and the revised
scheduler were then reviewed again (rows 22 to 25). The third area pass was
not built, so the rows on its structures describe the design as it stands.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - no.
     - failing case
     - severity
     - fix
     - cover
   * - 17
     - The structures the design needs (ingress ports with skid buffers,
       compaction and close logic, egress output registers, the 256-bit
       flit path and the other units) come to an estimated floor of about
       63,000 cells. Below 40,000 would need per-port datapaths shared in
       time, which one beat per cycle per port and a stalled port stopping
       only its own channel rule out.
     - high
     - None. The target stays missed at about 86,000 cells. The last
       structural pass of the plan (half-flit assembly ring with headers
       merged at the read, descriptors pushed when complete, credit news
       from free strobes) was not built, and the design keeps the three-flit
       assembly buffer, descriptors pushed at the close and dirty-bit credit
       news. A 4-byte alignment of segment headers was rejected, because it
       spends two points of the efficiency margin and changes the wire
       format.
     - ``make synth`` (cells per unit) and ``make cells MAP=asap7`` (main
       blocks, see Synthesis, Results). Open: the floor account in
       Synthesis.
   * - 18
     - RATE 1,400 on channels 0 and 1 and 200 on the other 14, all
       backlogged: every channel delivers about 410 bytes per 256 cycles,
       because a visit ended when the channel's two-entry descriptor queue
       ran dry and its leftover budget was dropped.
     - high
     - Deficits refilled by time (RATE per 256-cycle period, the kept
       deficit capped at 59), charged the wire bytes of each grant and kept
       across an empty queue. Picks go first to eligible channels with a
       positive deficit, then to every eligible channel without a charge.
     - ``make top`` tests ``rate_weights`` and ``rate_weights_eight``, and
       ``rate_quad``, ``rate_five`` and ``one_channel_rate``. Open: top-level
       tests with changing load, a ``RATE`` write while running, rate-zero
       channels beside rated ones and a channel whose credit is blocked.
   * - 19
     - The latency tests measured 77 to 78 cycles on their seeds, but
       ``sparse_samples`` measured 80 and 81 cycles on another seed, so a
       figure from one seed does not show the target met.
     - high
     - Not taken. ``latency``, ``latency_time`` and ``sparse_samples`` still
       run one seed each in the top-level test list.
     - Open: the three tests on at least eight seeds each, with the worst
       over all seeds as the figure.
   * - 20
     - ``tunnel_offsets`` requires tunnel headers at offsets 1 to 51, but the
       transmitter opens a flit for every tunnel segment, so only offset 0
       occurs on the wire, while the receiver keeps its extraction at every
       offset (about 1,550 cells).
     - medium
     - Not taken. The interface specification still allows a tunnel segment
       at any header offset, so the receiver keeps its extraction and no
       offset counts as a protocol error.
     - ``make unit-flit_rx_unpack`` (tunnel headers at every offset from 0
       to 53). Open: ``tunnel_offsets`` was not rewritten and still fails its
       coverage of offsets 1 to 51 (a known issue).
   * - 21
     - A manager sends AW, then AR, and holds W until the read returns, which
       AXI4-Lite allows. The subordinate queued the write on its address and
       held the read behind it, so neither completed.
     - medium
     - AW and W are taken on their own handshakes, and a write is queued
       only once both halves are held. The last free access goes to a write
       only when AW and W were both left waiting in the previous cycle, so a
       write address alone never takes it from a read. The ready outputs
       come from registers only.
     - ``make top`` tests ``tunnel_hold_w_one`` and ``tunnel_hold_w_four`` (W
       held until the read's R handshake, with one and with four write
       addresses), ``tunnel_aw_first`` and ``tunnel_last_access``.
   * - 22
     - In the half-flit ring of the plan, a segment header at payload offset
       26 or 27 listed only in half 0 sends its bytes past offset 27 in beat
       1 as old store bytes, and the CRC, computed after the merge, passes
       them.
     - high
     - None needed while the ring is not built. Headers are written into the
       three-flit assembly buffer in the grant cycle and the beat read port
       only reads the buffer, so a header across the beat boundary goes out
       whole.
     - Open: a directed top-level test with headers at offsets 26 and 27,
       and a transmit unit test over every header offset.
   * - 23
     - A backlogged channel's region is full and its port waits to write
       word 0. Segments A (words 0 to 3) and B (word 4) are both in the read
       window and B finishes first. A head loaded with B's end frees A's
       words, and the port overwrites them before A is sent.
     - high
     - None needed. An entry is ready only when no older entry of its
       channel is in the window, so the segments of a channel are read in
       push order, and ``region_head`` advances only by the words read or
       discarded.
     - ``make formal`` (read-allocator proof, at most one ready entry per
       channel) and the assertion ``a_in_order`` in ``bl_segbuf_rd_alloc``
       (every read starts at the region head) in every simulation.
   * - 24
     - 16 phase-aligned paced channels close 44-byte segments together, 752
       wire bytes in 14 flits. They queue for 27 cycles against the budget
       of 25, and the egress lanes can add one more. The estimate of 78 to
       81 cycles matches the 80 and 81 measured on another seed of
       ``sparse_samples``.
     - high
     - Not taken. The fixed pipeline stages were not shortened.
     - Open: a directed top-level test of this burst, and the latency tests
       on a set of seeds. ``latency`` runs every source on one phase and
       measures 77 cycles on its one seed.
   * - 25
     - Flit N ends with B's header at offset 41 and 30 bytes of B planned
       into flit N+1 when a tunnel segment T is granted. Placed after B's
       tail, T would break the offset-0 rule of the plan, and left waiting at
       saturation it could outlast its timer.
     - medium
     - None needed. A waiting tunnel segment closes the open flit, here
       after B's tail, and opens the next flit buffer at offset 0, so T waits
       only for the flits planned ahead of it. A flit with a tunnel request
       carries nothing else, and the receiver takes a tunnel segment at any
       offset.
     - The assertion ``new_flit_at_zero`` in ``bl_flit_tx_plan`` (every
       tunnel header written at offset 0) in every simulation. Open: a
       directed top-level test that grants a tunnel segment at saturation
       while a straddling piece is planned.
