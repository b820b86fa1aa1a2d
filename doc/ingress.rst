Ingress
=======

``bl_ingress`` takes the 16 AXI-Stream ingress ports, cuts each channel's byte
stream into segments and writes them into the channel's region of the segment
buffer. Each port has a two-entry skid buffer and the state of its open
segment. Four shared write lanes remove null bytes, move the kept bytes to the
channel's byte tail and write them into the banks. The lane allocator that
matches ports to lanes lives in ``bl_segbuf``. The interfaces are specified in
the microarchitecture page.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bl_ingress_port``
     - skid buffer, byte tail, open segment, hold timer, operation planner,
       descriptor pipeline and ``TREADY`` of one port
   * - ``bl_ingress_lane``
     - one write lane: port selection, null-byte compaction, rotation and the
       mapping of the written words onto banks
   * - ``bl_ingress``
     - the ports and lanes, the merge of the lane writes onto the bank write
       registers, ``o_busy``

Pipeline
--------

A beat accepted in cycle 0 enters a skid entry at the end of that cycle. The
planner of the port computes the next lane operation from the state the port
will have after the current cycle, so ``o_wr_req`` and ``o_wr_banks`` for the
new beat are presented in cycle 1. In the cycle of a grant the lane registers
the operation's control (port, head entry, whether both entries are taken,
byte tail and word), and the port updates its tail and segment state at once.
In the next cycle the lane reads the two skid entries of that port directly.
They still hold the data, because a freed entry can be refilled no earlier
than the end of the cycle after the grant. The lane result goes to the bank
write registers, and the write is presented one cycle later.

.. list-table::
   :header-rows: 1

   * - cycle
     - activity
   * - 0
     - beat accepted into a skid entry, kept-byte count stored with it
   * - 1
     - request and bank set from registers, grant from ``bl_segbuf``, lane
       control registered, port tail and segment state updated
   * - 2
     - lane reads the entries, compacts, rotates and maps the bytes to banks
   * - 3
     - ``bank_wr_*`` presented; a descriptor closed by the operation is
       pushed in the same cycle

A close is decided in the cycle of the operation that causes it, or in a cycle
of its own for a hold-timer close. The descriptor then passes two pipeline
registers, so it is pushed together with the last bank write of its segment
and never before it. With a grant in the first cycle of the request, a
segment closed by TLAST is pushed three cycles after its last beat was
accepted.

Lane operation
--------------

An operation takes the head beat of the port, or both skid entries when both
are valid. It takes the head beat alone when the head beat has TLAST, or when
its kept bytes bring the byte tail exactly to a word boundary. A head beat
without kept bytes is merged with the second beat.

A head beat that is alone in the skid buffer and would leave the tail inside a
word waits for a partner. A partner accepted up to four cycles after it joins
the operation, and otherwise the beat is requested alone in the fifth cycle
after its acceptance. Without the wait, sources that present one 4-byte sample
every 3.26 cycles never have two beats in the skid buffer, and 16 of them need
one bank write per beat, 4.9 per cycle. The wait does not apply to TLAST
beats or to beats that align the tail.

The wait is kept when the hold timer of the open segment is about to expire.
A lone beat written just before the close leaves the tail in mid-word, and
the beat behind it then aligns the tail and goes alone as well, so the pair
costs two bank writes instead of one. If the close comes first, the waiting
beat opens the next segment and its wait is credited to that segment's timer
(see Segments).

The lane computes each entry's kept-byte count and, for each kept byte, the
number of kept bytes below it. Each kept byte goes to position
``(offset + kept bytes below it) mod 8`` of the entry's rotated word, where the
offset is the byte tail for the head beat and the byte tail plus the head
beat's count for the second beat. The two rotated words cover byte ranges of
at most 8 bytes each in a span of up to 24 bytes (three words). For each bank
the lane picks the span word that falls into it, ``(bank - word - channel)
mod 4``, and builds the byte mask and data from the two ranges. The lane
outputs of the four lanes are ORed onto the bank write registers, which is
correct because the allocator never gives one bank to two lanes.

An operation with no kept bytes does not use a lane. It is executed locally by
the port without a request and only pops its beats and, with TLAST, closes the
segment.

Segments
--------

Every segment starts on a word boundary. The port holds the byte tail
(word pointer with wrap bit and byte offset) and the length of the open
segment, and at every close the tail is rounded up to the next word. The bytes
of a closed segment are therefore never written again.

.. list-table::
   :header-rows: 1

   * - close
     - descriptor
   * - operation with TLAST, segment below 56 bytes
     - length, eop
   * - operation that reaches 56 bytes
     - length 56. The remaining bytes of the operation open the next segment,
       which starts at a word boundary because 56 bytes are exactly 7 words.
   * - operation with TLAST that passes 56 bytes
     - length 56 in the cycle of the operation, then the remainder with eop in
       the next cycle. The port makes no other request in that cycle.
   * - beat without kept bytes with TLAST, segment open
     - the open segment with eop
   * - beat without kept bytes with TLAST, no segment open
     - length 0 with eop, and sop when no segment of the packet was closed
   * - hold timer
     - the open segment without eop

The sop bit of a descriptor is set when no earlier segment of its packet was
closed. The TUSER of a packet is taken from its first beat when that beat
leaves the skid buffer and is carried by every descriptor of the packet.

The hold timer starts in the cycle after the grant of the operation that
carries the segment's first byte. When that byte is in the head beat, the
timer is credited with the cycles the beat waited at the head, up to five.
A hold-timer close leaves the head beat in place and does not clear that
count, so a beat that waited across the close of the previous segment keeps
its credit. The segment is closed as a local action when the timer reaches
``HOLD_CYCLES - 1``, so the descriptor is pushed no earlier than
``HOLD_CYCLES + 1`` cycles after the first byte was accepted. A first byte
that waited longer than the credit, behind another beat or for the allocator,
makes the close later by the excess. While the timer has expired the port requests no
further operation until the close has been made.

Flow control
------------

A close needs a free descriptor entry. ``desc_free`` is registered in
``bl_segbuf`` and does not show a push until the next cycle, so each port
counts the closes it has decided but whose push ``desc_free`` does not yet
reflect. The planner allows an operation whose closes fit into
``desc_free`` minus that count minus the close of the current cycle, and an
operation that closes nothing needs no entry. A close that does not fit is
deferred, and the bytes behind it wait in the skid buffer. The descriptor loop
(decision, two pipeline registers, ``desc_free`` update) limits one channel to
about two closes in five cycles when its segments are very short.

An operation is requested only when the words it writes, counted from
``region_head``, stay within the channel's 32 words. ``region_head`` only
advances, so the value seen one cycle early is safe.

``o_s_axis_tready`` is registered and is forced low while ``i_rst_n`` is low.
It is high in the next cycle when, after the current cycle, the skid buffer
has a free entry and the bytes held in the skid buffer plus one further full
beat fit into the region from the current tail. Both conditions are computed
from the port's next state and the current ``region_head``, so a beat that is
accepted always has an entry. A full descriptor queue does not lower
``TREADY`` directly. It defers the next close, the beats behind the close wait
in the skid buffer, and ``TREADY`` drops when both entries are taken.

Note that a port whose skid buffer fills (two beats waiting for a grant or for
a partner) drops ``TREADY`` for at least one cycle even when the region has
room, because the lane reads both entries in the cycle after the grant. A
paced source is not stalled by this as long as the grant comes at least one
cycle before its next beat. With 16 phase-aligned sources of one 4-byte sample
every 3.26 cycles this does not hold for every port. All 16 ports request
their pair in the same cycle, four of them on each bank, and with a gap of
three cycles between samples only two of the four can be granted in time. The
others drop ``TREADY`` for one to two cycles when their next sample arrives.
Removing these stalls needs a third skid entry per port, which does not fit
the area budget.

``o_busy`` is high while any skid entry, open segment, pending eop close,
descriptor in the pipeline, lane operation or bank write exists.

Timing
------

The longest path runs from the allocator grant in ``bl_segbuf`` through the
choice between the executed and the idle next state of a port and the planner
(two small additions for the byte count and span, the bank rotation and the
region comparison) to the request registers. Should it fail at 400 MHz, the
planner can be evaluated on both next states in parallel and the grant used
only as the final select, at about 200 cells per port. The lane stage holds a
16-input AND-OR port selection, a 3-bit prefix count, the one-hot rotation
and a four-lane OR. Neither path has been through static timing analysis.

Area
----

The storage per port is two skid entries of 82 bits (data, TKEEP, TLAST,
TUSER and kept-byte count), each behind its own ``bl_clock_gate``. The
segment state, plan and descriptor pipeline add 79 flops per port. The lanes
hold only 15 flops each because they read the skid entries in place.

.. list-table:: Generic Yosys synthesis mapped by abc to ASAP7 RVT cells, full build
   :header-rows: 1

   * - part
     - cells
     - flops
   * - ``bl_ingress_port``, one instance
     - 822
     - 243
   * - ``bl_ingress_lane``, one instance
     - 3,423
     - 15
   * - ``bl_ingress`` in all
     - 27,041
     - 4,268

The result is far above the 11,500 cells in the budget. By estimate, in each lane the
16-input selection of the two skid entries (144 bits) costs about 1,500 cells
and the compaction, rotation and bank mapping about 1,900. In each port the
planner, next-state logic and ``TREADY`` computation cost about 580 cells.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - module
     - assertion
   * - ``bl_ingress``
     - ``TREADY`` low in reset, a grant only for a request, no bank written by
       two lanes, no bank granted to two ports, each lane writes exactly the
       banks its port requested
   * - ``bl_ingress_port``
     - acceptance only into a free entry, a planned request and a local
       action never together, an operation only on valid entries, the write
       stays inside the region, the tail never more than 32 words ahead of
       ``region_head``, no push with ``desc_free`` at zero, closes in flight
       at most two, pushed lengths at most 56 and zero only with eop, the tail
       on a word boundary when no segment is open, the segment length and
       byte tail agree, an eop close pending alone
   * - ``bl_ingress_lane``
     - one port per lane, the byte span within three words, the two beats'
       byte ranges disjoint
