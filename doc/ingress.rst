Ingress
=======

``bl_ingress`` takes the 16 AXI-Stream ingress ports, removes null bytes, cuts
each channel's byte stream into segments and writes the segment data into the
channel's region of the segment buffer, one 8-byte word at a time. Each port
owns a 16-byte compacting buffer, which is also its two-entry skid buffer, a
compaction network and a few counters. The ports share only the hold-timer
count and deadline. The write arbiters and the bank write selects live in
``bl_segbuf``.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bl_ingress``
     - the 16 ports, the hold-timer count and deadline, ``o_busy``
   * - ``bl_ingress_port``
     - buffer, fill position, word requests, open segment, hold timer,
       pending close, segment-done flags and ``TREADY`` of one port
   * - ``bl_ingress_pack``
     - the compaction network of one port

Buffer and compaction
---------------------

The buffer holds two words, called slots. Word ``k`` of the channel's region
always uses slot ``k mod 2``, so a slot holds at most one word that is waiting
to be written. The fill position is the region byte address where the next
kept byte goes (word with wrap bit, and byte). A beat accepted in cycle ``t``
is written into the buffer at the end of cycle ``t``:

#. Each kept byte ``i`` of the beat is given the destination ``(f + n) mod
   8``, where ``f`` is the fill byte and ``n`` the number of kept bytes below
   ``i``.
#. Network output ``p`` is the OR of the input bytes whose destination is
   ``p``, each ANDed with its select. At most one select is set, and an
   output that no kept byte reaches is zero.
#. Output ``p`` goes to byte ``p`` of the open word when ``p`` is at or above
   the fill byte, and to byte ``p`` of the other slot otherwise. Each of the
   16 buffer bytes therefore has one source and loads through its own
   ``bl_clock_gate``.

An accepted beat loads every buffer byte that holds nothing still needed,
whether or not a kept byte lands there: the open word from the fill byte up,
and in mid-word the other slot below the fill byte, which then holds no
waiting word. The gate enables therefore depend on TVALID and registers only,
never on TKEEP.

A word is ready for writing when it is complete, or when a segment closes
inside it. The word is written whole. Bytes after the end of a segment are
stale, and they are never read, because the next segment starts in the next
word and the reader masks each word by the segment length.

Word writes
-----------

A port writes its ready words in region order, one request at a time. The
request names the word (``o_wr_word``) and its bank, ``(k + c) mod 4`` as a
one-hot set. A request for a waiting word comes from registers and stays up
until it is granted. The bank writes the word in the cycle after the grant,
reading it from the slot, and the slot can take new bytes at the end of that
cycle.

A port with no word waiting that accepts a beat also asks, early, for the
bank of its open word (``o_wr_early``). Early requests have the lowest
priority. The grant is used only when the beat completes or closes the word,
and the port then raises ``o_wr_commit`` in the write cycle. An unused grant
costs the bank one idle cycle and no write. This way a word can be written in
the cycle after the beat that completes it, which a port needs to take a beat
every cycle in mid-word, while only TVALID and the registered ``TREADY`` reach
the arbiters from the input port. A port also asks early, from registers, in
the cycles in which the hold close of its open segment is due.

An early request that is not granted leaves its word to be written as a
waiting word.

``bl_segbuf`` answers in the same cycle. The slot that holds a port's word for
bank ``b`` is always slot ``(b - c) mod 2``, so the bank select in
``bl_segbuf`` reads each port's slot without a per-port multiplexer.

A port raises ``o_wr_urgent`` with its request when the waiting word keeps the
buffer from taking a full beat, or when the word is the last word of a closed
segment. The arbiters serve urgent requests first. Without this, 16
phase-aligned sample sources whose hold-timer closes pad differently can line
up on one bank, and a round-robin order serves some blocked ports last.

.. list-table:: Interface to ``bl_segbuf``
   :header-rows: 1

   * - signal
     - meaning
   * - ``wr_req[c]``, ``wr_bank[c]``, ``wr_word[c]``
     - port ``c`` asks for one bank (one-hot) to write region word
       ``wr_word``. ``wr_req`` is high whenever a word waits.
   * - ``wr_urgent[c]``
     - the request is served before the requests without it. Once raised it
       stays up with the request until the grant.
   * - ``wr_early[c]``
     - high whenever no word waits, with or without a request, and low while
       a word waits. It is a decode of port registers. A request with
       ``wr_early`` high is for a word that may become ready in this cycle,
       is served after all other requests and may drop without a grant.
   * - ``wr_commit[c]``
     - in the cycle after a grant, the word is written. Low after an unused
       early grant, and the bank then does not write.
   * - ``wr_grant[c]``
     - combinational answer in the same cycle. The word is written in the
       next cycle from the port's slot.
   * - ``slot_data[c][s]``
     - the buffer of port ``c`` as stored. Bank ``b`` only reads slot
       ``(b - c) mod 2``.
   * - ``desc_push[c]``, ``desc[c]``
     - a closed segment of channel ``c``, pushed at most one per cycle into
       the channel's descriptor queue while an entry is free. Its words may
       still be unwritten.
   * - ``desc_done[c]``
     - the oldest pushed segment of channel ``c`` that was not yet done has
       all its words written, at the latest in this cycle. At most one per
       cycle, in push order. It may come in the cycle of the push.
   * - ``desc_free[c]``
     - free entries in the descriptor queue (0 to 2), registered
   * - ``region_head[c]``
     - the channel's read pointer in words, with a wrap bit

Segments
--------

Every segment starts on a word boundary, so a close inside a word moves the
fill position to the next word. The port holds the number of whole words in
the open segment, whose length is then that number followed by the fill byte,
whether the packet has had a segment closed already (for sop) and the packet's
TUSER, taken from its first beat. The limits of a beat (word complete, 56
bytes reached or passed, 48 bytes reached) follow from the carry and the low
bits of the fill byte plus the kept-byte count, and from the word count.

.. list-table::
   :header-rows: 1

   * - close
     - descriptor
   * - the open segment reaches 56 bytes
     - length 56, eop when the beat has TLAST and no bytes are left over. The
       rest of the beat opens the next segment at the word boundary that
       follows the 56th byte.
   * - TLAST below 56 bytes
     - the open segment with eop
   * - TLAST with bytes left over after a close at 56
     - a second segment of the left-over bytes with eop
   * - TLAST on a beat without kept bytes, no segment open
     - length 0 with eop, and sop when no segment of the packet was closed
   * - hold timer
     - the open segment without eop

The hold timer counts from the cycle in which the segment's first byte was
accepted. A segment holds the bytes accepted in that cycle and the following
``HOLD_CYCLES - 1`` cycles, and the hold close is made at the end of the last
of those cycles together with any beat of that cycle. A close at 56 bytes in
that cycle takes the place of the hold close, and the left-over bytes start a
new timer.

``bl_ingress`` keeps one free-running 8-bit count and computes the count plus
``HOLD_CYCLES - 1``. A port stores that sum as its deadline in the cycle of
the segment's first byte, and the hold close is due from the cycle in which
the count equals the deadline. The port keeps a flag once the two have
matched, because a close that has to wait for a descriptor entry can wait
longer than the count takes to wrap. With ``HOLD_CYCLES`` at 1 every segment
is due in the cycle of its first byte.

A close is pushed into the descriptor queue at once when an entry is free.
Otherwise, and for the second close of a beat, it becomes the port's pending
close, which is pushed first as soon as an entry is free. Its bytes are
already in place, so the port keeps accepting beats into the next segment
while the close is pending. A zero-length segment shares the last word of the
segment before it, so it waits as the pending close until that segment is
done. The pending close holds its length, sop and eop. Its TUSER is
taken from the port's TUSER register when it is pushed, which happens at the
latest in the cycle of the next accepted beat, so the register still holds
the TUSER of the close's packet.

The segment-done report needs one flag per slot. When a pushed segment still
has unwritten words, the flag of the slot that holds its last word is set, and
``desc_done`` is raised in the cycle in which that word is written. A segment
whose words were all granted in earlier cycles is pushed together with
``desc_done``. A descriptor is therefore shown to the scheduler no earlier
than the cycle after its last word was written.

Flow control
------------

``o_s_axis_tready`` is registered and is low while ``i_rst_n`` is low. It is
high in the next cycle when all of the following hold after the current
cycle, counting a word granted in the current cycle as written:

* the buffer can take 8 bytes at the fill position. With the fill on a word
  boundary at most one word may be waiting, otherwise none.
* the region has room for the words the fill position and 8 more bytes
  reach, counted from ``region_head``
* any close that the next beat can cause can be placed. Without a pending
  close this needs a free descriptor entry only when the open segment has
  48 bytes or more, because only then can a beat close two segments. With a
  pending close it needs a free entry, an open segment below 48 bytes and a
  pending close of nonzero length.

A beat is accepted only when ``TREADY`` was high, so every accepted beat has
buffer, region and descriptor room. A close on the hold timer that finds
neither a free entry nor a free pending close is deferred, and since
``TREADY`` is then low, no bytes join the segment meanwhile.

A port sustains one beat per cycle while its early requests are granted. It
then stalls only for a full region or a full descriptor queue with a close
waiting. A beat that leaves two words waiting at once (a close just after a
completed word, with bytes in both) stalls the port for at least one cycle,
because the second word cannot be requested before it is in the buffer.

``o_busy`` is high while any port has a waiting word, a write in flight, an
open segment, a pending close or an unreported segment end.

Timing
------

Inputs arrive late in the cycle, so the port keeps the logic behind them
shallow. TKEEP enters the control only through the kept-byte count and one
4-bit add with the fill byte, whose carry and low bits decide every limit. The
region check picks one of three comparisons made from registers by that carry
and those low bits. TVALID reaches the write arbiters through the early
request, and the grant returns to the waiting counter and the ``TREADY``
register. The compaction network is the destination count (the fill byte
plus a prefix count of TKEEP), a 3-bit compare per select and one AND-OR
level, and it ends at the buffer bytes. The clock-gate enables come from
TVALID and registers only. The bank select in ``bl_segbuf`` starts at the
registered grant.

The path from TVALID of one port through the arbiters to the ``TREADY``
register of another port is the tightest of the design, because early
requests of several ports compete in one bank's round-robin order. It is
reported by ``make synth`` (``synthesis.rst``).

Area
----

.. list-table:: ASAP7 cells (``make cells MAP=asap7``), full build
   :header-rows: 1

   * - part
     - cells
     - flops
   * - ``bl_ingress`` in all
     - 17,111
     - 2,728
   * - ``bl_ingress_port``, one instance mapped alone
     - 1,054
     - 170
   * - buffer bytes and their clock gates, per port
     - 144
     - 128
   * - compaction network, per port
     - about 430
     - 0
   * - fill position, open segment, pending close, hold deadline, requests,
       segment-done flags and ``TREADY``, per port
     - about 480
     - 42

The network and control rows come from mapping the port with and without the
network. The budget of the unit is 12,500 cells, about 780 a port, so the unit
is about 4,600 cells over it. The buffer and the network alone take about 570
of the 780. The network is an AND-OR crossbar rather than a log-depth network
of 2:1 stages because the mapping merges the stages of such a network and took
about 600 cells a port for it. Equivalent forms of the port RTL map to totals
for the unit that differ by up to about 300 cells, so smaller differences
between versions are not significant.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - module
     - assertion
   * - ``bl_ingress``
     - a grant only for a request, one bank per request
   * - ``bl_ingress_port``
     - at most two words waiting, at most one when a beat is accepted and
       none when it is accepted in mid-word, the region never overfilled, a
       push only with a free entry, every close of an accepted beat placed, a
       second close always pushed first, the open segment at most six whole
       words, at most one done report per cycle, pushed lengths at most 56
       and zero only with eop

Verification
------------

The unit testbench ``tb_ingress`` drives ``bl_ingress`` with ``bl_segbuf``
through the wiring harness ``bl_ingress_pair``. It was written from the
specification by a verifier who has not read this RTL, and it runs on every
``make unit``. The top-level tests exercise the unit in every stream test.
