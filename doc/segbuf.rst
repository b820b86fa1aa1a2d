Segment buffer
==============

``bl_segbuf`` holds the transmit data of every stream channel between
``bl_ingress`` and ``bl_flit_tx``. It contains four RAM banks, a write arbiter
and a one-hot word select per bank, a descriptor queue per channel, and the
read window with its allocator. The ingress side of the interface is
described on the ingress page, and the scheduler and transmitter sides on the
microarchitecture page.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bl_segbuf``
     - the four banks, the bank write selects, one descriptor queue per
       channel, the read-write hazard assertions
   * - ``bl_segbuf_wr_arb``
     - the round-robin write arbiter of one bank
   * - ``bl_segbuf_rd_alloc``
     - read window of four entries, bank allocation, region heads, read tags
   * - ``bl_segbuf_desc_queue``
     - two-entry descriptor queue of one channel, with its shown count and the
       start word of its head

Banks and layout
----------------

The buffer is 4 KiB in four banks of 128 words of 64 bits. Each bank is a
``bl_ram_1r1w`` with a bit write mask, which the unit builds from the last
byte index of the written word. Each channel owns a circular region of 32
words. Word ``k`` of channel ``c`` is placed in bank ``(k + c) mod 4`` at row
``c * 8 + k / 4``.

Every segment starts on a word boundary and a segment of ``L`` bytes uses
``ceil(L / 8)`` words. Two words of one row lie in different banks, so a bank
sees a read and a write of one row only when both touch the same word. A read
only touches words from ``region_head`` up to the end of the last segment
shown to the scheduler, and ingress only writes words beyond that point, so
the collision cannot occur. The assertions ``a_read_in_use`` and ``a_write_free`` check both
halves of this argument on every bank and every cycle.

Descriptor queues
-----------------

Each channel has a queue of two ``seg_desc_t`` entries. The head entry always
sits in the same register, so ``desc_head`` and ``desc_word`` come straight
from flops. A pop moves the second entry forward, and a push and a pop in the
same cycle are accepted even when the queue is full. Each entry is loaded
through its own ``bl_clock_gate``.

An entry holds only ``seg_desc_t`` (length, sop, eop and tuser). The start
word of the head, ``desc_word``, is kept once per channel. It is word 0 after
reset, and each pop advances it by ``ceil(L / 8)`` words of the popped
segment (a zero-length segment does not move it). ``desc_free`` is ``2``
minus the entry count, taken from registers.

Ingress pushes a descriptor when the segment closes, which can be before its
last word is written, and reports each segment done in push order with
``desc_done``. The queue counts the done entries and raises
``desc_valid`` only while that count is nonzero, so the scheduler never sees
a segment whose data is still on its way. The count rises by one for each
``desc_done`` and falls by one for each ``desc_pop``, and a segment reported
done in cycle ``t`` is shown from cycle ``t + 1``.

Bank writes
-----------

Each ingress port asks for at most one bank at a time, for the next word of
its region. A port with a waiting word holds ``wr_early`` low and ``wr_req``
high. A port with no waiting word holds ``wr_early`` high, and it raises
``wr_req`` when it asks early for the bank of its open word, which depends on
its TVALID in the same cycle. An early request is never urgent. Each bank has
its own arbiter over the 16 ports. The arbiter serves urgent waiting words
first, then waiting words, then early requests, and within a class the first
port after the last one it granted. After reset the order starts at port 0.
The class is chosen from ``wr_early``, ``wr_urgent`` and ``wr_bank``, which
come from registers, so only the early requests of other ports reach a
port's grant, through the round-robin order. The grant is combinational and
goes back to the port in the same cycle.

In the cycle after the grant the bank writes the word, unless the granted
port leaves ``wr_commit`` low because its early request found no word. The
granted ports of each bank are registered one-hot, and the bank's data is
selected from the ports' buffers by an AND-OR over that one-hot value. Every
word is written whole, because the transmitter masks each word it reads by
the segment length. Word ``k`` of channel ``c`` lies in bank ``(k + c) mod 4`` and
in slot ``k mod 2`` of the port's buffer, so bank ``b`` only ever reads slot
``(b - c) mod 2`` of port ``c`` and needs no further selection. The row,
``c * 8 + k / 4``, is formed from the grant and the requested word and
registered beside it.

A port whose waiting word is urgent waits fewer than 16 cycles, because an
urgent request stays up until it is granted and the urgent requests are
served in round-robin order. A waiting word that is not urgent can wait longer
while other ports are urgent. Ingress raises urgency for every word that blocks a
beat or ends a closed segment, so a waiting word becomes urgent by the
hold-timer close of its segment at the latest.

Read window and allocator
-------------------------

``bl_flit_tx`` pushes at most one entry per cycle into a window of four
entries. ``rd_push_ready`` is registered and is low during reset. An entry
records its channel, next word, word index, last byte, discard flag and tag,
and a mask of the older entries of the same channel that are still in the
window. An entry is ready when that mask is empty, so the entries of one
channel are served in push order.

A ready read entry needs the banks of its next words, from the next word to
the last word of the segment and at most four of them. Consecutive words of a
channel lie in consecutive banks, so these banks are all different. Every
cycle the allocator visits the four entries in a priority order that starts
at a pointer and wraps around. The pointer is entry 0 after reset and
advances by one entry every cycle. Each entry in turn takes the banks of its
next words in word order and stops at the first bank that an entry ahead of
it has already taken. The words an entry reads in one cycle are therefore
consecutive and start at its next word. The entry at the head of the order
finds every bank free, so a waiting entry reads at least one word within four
cycles, and up to four words in that cycle.

The entry moves its next word and word index on by the number of words read,
and it leaves the window in the cycle in which it reads its last word. A
ready discard entry frees all its words at once in that cycle and reads
nothing.

``region_head`` of a channel advances by the words read in the cycle (up to
four) and by the full segment for a discard. Only one entry of a channel can
be ready, so a head takes at most one step per cycle. ``rd_idle`` is high when
the window is empty and no read word is still on its way out.

The claim of an entry depends on the banks taken ahead of it, which forms a
chain of four stages over a 4-bit mask. The needed banks of every entry, and
for every bank the span of banks from the entry's next word up to it, are
computed from registers beside the chain. After the chain each bank selects
the fields of its entry and adds its distance from the entry's first bank to
the word and the index, so these adders exist once per bank. The longest path
runs from the entry registers through the chain and the word count into the
``region_head`` adders.

The read bandwidth under saturation is measured by the unit testbench and
listed under Verification.

Read latency
------------

A grant in cycle ``t`` reads the bank in cycle ``t``, and the word appears on
``rd_valid``, ``rd_data``, ``rd_tag``, ``rd_word`` and ``rd_bytes`` in cycle
``t + 1``. An entry pushed in cycle ``p`` can be granted from cycle ``p + 1``,
so its first word appears no earlier than ``p + 2`` and, when it is the oldest
of its channel, no later than ``p + 5``. Up to four words of one tag can
appear in the same cycle, in any bank order, and ``rd_word`` gives their
order. ``rd_data`` comes directly from the RAM output and is defined only
while ``rd_valid`` is high.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - module
     - assertion
   * - ``bl_segbuf_wr_arb``
     - at most one grant, a grant only for a request, a request with every
       waiting word, no urgent early request, some grant whenever a port
       requests, an urgent request kept until its grant, and an urgent
       request granted within 16 cycles
   * - ``bl_segbuf_rd_alloc``
     - push only when ready, length 1 to 56, channel in range, no bank twice,
       banks only of the next words up to the last, taken in word order
       without a gap, every needed bank to the entry at the head of the
       order, grant within four cycles, at most one ready entry per channel,
       words freed at ``region_head``
   * - ``bl_segbuf_desc_queue``
     - no overflow, no underflow, shown count at most the entry count, length
       at most 56
   * - ``bl_segbuf``
     - a write only with a one-hot select, a grant only for a request, region
       never overfilled, a pop only of a shown descriptor, reads inside and writes outside the shown words, no
       read and write of one row, at most one pop per cycle

Verification
------------

The unit testbench ``tb_segbuf_alloc`` drives ``bl_segbuf`` at 16 channels as
ingress, scheduler and transmitter at once. As ingress it opens segments of
random length (zero-length segments included), pushes each descriptor at a
random time after the segment opens, often before its words are written,
loads the words into the two slots of each port, asks for one word at a time
with random delays and random urgency (kept until the grant, and forced after
eight cycles), raises early requests at random from ports with no word ready
and leaves their grants uncommitted, holds ``wr_early`` high on every port
without a waiting request, and reports segments done in order at random times
after their last word was written. Its first 40 segments per channel run in
lockstep, with equal tails on all 16 channels. A reset is applied in the
middle of traffic and the run continues. Its checks are written from the
rules on this page, not from the RTL:

* every grant equal to that of a round-robin model of each bank with the
  request classes above, no two ports granted one bank, and every urgent
  request granted within 16 cycles
* ``desc_valid`` equal to the model's count of done and unpopped segments in
  every cycle
* every descriptor with its length, flags and start word, in order
* every read word returned once, in order per channel, from the right bank,
  with the right index, byte count and data (the words of one cycle are
  sorted by ``rd_word`` first and must then follow on without a gap)
* every next word of a channel returned within four cycles plus the read
  latency of becoming due
* cycles in which one tag returns two, three and four words, each seen at
  least once, and cycles with four or more write requests
* region heads that move only by the words read or discarded, and equal to
  the tails once traffic drains

A last phase measures the read bandwidth. After a reset every channel carries
56-byte segments, read pushes are held until 48 segments are waiting for the
transmitter, and reads are then pushed whenever the window has room, without
discards. The bandwidth is the data bytes returned divided by the cycles in
which reads were waiting, over 2,000 cycles. Writes continue during the
phase, so the backlog never runs out.

The proof ``formal/rd_alloc.sby`` checks ``bl_segbuf_rd_alloc`` at two
channels with the transmitter's push rules as assumptions. It proves that no
bank goes to two entries in a cycle, that only waiting entries are granted,
that an entry takes only the banks of its next words up to its last word
(recomputed in the property module from the entry registers), in word order
and without a gap, that the entry at the head of the order gets all of them,
that at most one entry per channel is ready, and that a waiting entry is never
left ungranted for a fourth cycle (a wait counter per entry). The engine is
``abc pdr`` in prove mode, so the result is unbounded (PDR closes at frame
8). The same properties are written as concurrent assertions in the RTL and
in the property module, and ``make formal-sim`` runs the property module in
Verilator with random pushes that follow the push rules.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``make unit-segbuf_alloc``, seeds 1 to 5
     - pass, longest write wait 13 to 16 cycles (any request, urgent or
       not), longest read wait 4 cycles
   * - saturated read bandwidth, printed by ``make unit-segbuf_alloc``
     - 29.3 to 29.8 bytes per cycle over seeds 1 to 5, out of 32
   * - ``make formal`` (``rd_alloc``)
     - pass, unbounded, about 3 s
   * - ``make cells UNIT=bl_segbuf MAP=asap7``
     - 8,774 cells, 935 flops, RAM macros excluded

.. list-table:: ASAP7 cells by block (``make cells MAP=asap7`` of each module alone)
   :header-rows: 1

   * - block
     - cells
     - flops
   * - read window and allocator (``bl_segbuf_rd_alloc``)
     - 2,907
     - 291
   * - 16 descriptor queues (122 each)
     - 1,952
     - 528
   * - four write arbiters (192 each)
     - 768
     - 0
   * - bank write selects, rows, enables, rotation and request masks (the
       rest of the unit mapped whole)
     - about 3,100
     - 116

The unit is mapped whole with the flow's delay-driven script, so the blocks
alone do not add up exactly, and a small change in one block can move the
total by several hundred cells either way. The four write selects are 16-way AND-ORs
of 67 bits (data and last byte index) with select lines that each drive 67
gates, and they take about 2,600 cells with their buffer trees. Trial mappings
of the read allocator without them put the region heads at about 900 cells
and the 8-bit read tags at about 300. The unit stays about 4,300 cells over its budget of 4,500, and
``make synth`` was not rerun for this version.
