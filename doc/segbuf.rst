Segment buffer
==============

``bl_segbuf`` holds the transmit data of every stream channel between
``bl_ingress`` and ``bl_flit_tx``. It contains four RAM banks, a descriptor
queue per channel, the write allocator that shares the banks among the ingress
ports, and the read window with its allocator. The interfaces are specified in
the microarchitecture page. This page describes what happens inside.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bl_segbuf``
     - the four banks, one descriptor queue per channel, the read-write
       hazard assertions
   * - ``bl_segbuf_wr_alloc``
     - ingress port to bank and lane allocation
   * - ``bl_segbuf_rd_alloc``
     - read window of four entries, bank allocation, region heads, read tags
   * - ``bl_segbuf_desc_queue``
     - two-entry descriptor queue and start-word tracking of one channel

Banks and layout
----------------

The buffer is 4 KiB in four banks of 128 words of 64 bits. Each bank is a
``bl_ram_1r1w`` with a bit write mask, which the unit expands from the byte
mask that ``bl_ingress`` supplies. Each channel owns a circular region of 32
words. Word ``k`` of channel ``c`` is placed in bank ``(k + c) mod 4`` at row
``c * 8 + k / 4``.

Every segment starts on a word boundary and a segment of ``L`` bytes uses
``ceil(L / 8)`` words. Two words of one row lie in different banks, so a bank
sees a read and a write of one row only when both touch the same word. A read
only touches words from ``region_head`` up to the end of the last closed
segment, and ingress only writes words beyond that point, so the collision
cannot occur. The assertions ``a_read_in_use`` and ``a_write_free`` check both
halves of this argument on every bank and every cycle.

Descriptor queues
-----------------

Each channel has a queue of two ``seg_desc_t`` entries. The head entry always
sits in the same register, so ``desc_head`` and ``desc_word`` come straight
from flops. A pop moves the second entry forward, and a push and a pop in the
same cycle are accepted even when the queue is full. Each entry is loaded
through its own ``bl_clock_gate``.

The queue also tracks where each segment starts. After reset the first segment
of a channel starts at word 0, and each pushed descriptor advances the channel
tail by ``ceil(L / 8)`` words (a zero-length segment does not move it).
``desc_free`` is ``2`` minus the entry count, taken from registers.

Write allocator
---------------

Each requesting port asks for a set of one to three banks. The allocator
visits the ports in a rotating order that starts at the priority pointer and
grants a port when none of its banks has been taken by a port granted earlier
in that order. A port that cannot be served leaves its banks to the ports
behind it. The pointer is port 0 after reset and advances by one port every
cycle.

The order is built without a serial chain over the ports. The requests and
bank sets are rotated by the pointer in a logarithmic shifter, so the pointer
port comes first, and the rotated ports are split into groups of four. For
every group and each of the 16 possible sets of banks taken ahead of it, the
grants of the group and the set it passes on are computed in parallel. Inside
a group a port is granted when it requests, its set misses the incoming taken
set, and it shares no bank with a port granted before it in the group. The
first group starts with no bank taken, and each later group picks its grants
and outgoing set with a 16-way select on the set passed on by the group ahead
of it. The grants are then rotated back to port order. With fewer than 16
ports the last group is padded with ports that never request.

The longest path runs from the ``bl_ingress`` request registers through the
shifter, the first group, three 16-way selects and the reverse shifter, and
ends at registers in ``bl_ingress``. The result is exactly that of visiting
the ports one at a time in the rotated order.

Granted ports hold disjoint bank sets, so no bank is granted twice, and at
most four ports are granted. The lane of a port is the lowest bank of its set,
which two granted ports can never share. The lane depends only on the bank
set, not on the grant.

A port that keeps its request asserted is granted within ``NUM_CHANNELS``
cycles (16 in the full build). In the cycle in which the pointer reaches that
port it comes first in the order and finds every bank free.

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
   * - ``bl_segbuf_wr_alloc``
     - a request names one to three banks, grant only with a request, no bank
       twice, no lane twice, grant within ``NUM_CHANNELS`` cycles
   * - ``bl_segbuf_rd_alloc``
     - push only when ready, length 1 to 56, channel in range, no bank twice,
       banks only of the next words up to the last, taken in word order
       without a gap, every needed bank to the entry at the head of the
       order, grant within four cycles, at most one ready entry per channel,
       words freed at ``region_head``
   * - ``bl_segbuf_desc_queue``
     - no overflow, no underflow, length at most 56
   * - ``bl_segbuf``
     - region never overfilled, reads inside and writes outside the closed
       words, no read and write of one row, at most one pop per cycle

Verification
------------

The unit testbench ``tb_segbuf_alloc`` drives ``bl_segbuf`` at 16 channels as
ingress, scheduler and transmitter at once, with random segment lengths
(zero-length segments included), lane operations of 1 to 16 bytes at any byte
offset, random masks, random pops, one discard in eight reads and random
backpressure. Its first 40 segments per channel run in lockstep, with equal
tail pointers on all 16 channels. A reset is applied in the middle of traffic
and the run continues. Its checks are written from the rules on this page, not
from the RTL:

* no bank or lane granted twice, and every write request granted within 16
  cycles
* every descriptor with its length, flags and start word, in order
* every read word returned once, in order per channel, from the right bank,
  with the right index, byte count and data (the words of one cycle are
  sorted by ``rd_word`` first and must then follow on without a gap)
* every next word of a channel returned within four cycles plus the read
  latency of becoming due
* cycles in which one tag returns two, three and four words, each seen at
  least once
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
8). The same properties are written as concurrent assertions in the RTL.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``make unit-segbuf_alloc``, seeds 1 to 5
     - pass, longest write wait 15 cycles, longest read wait 4 cycles
   * - saturated read bandwidth, printed by ``make unit-segbuf_alloc``
     - 29.5 to 29.7 bytes per cycle over seeds 1 to 5, out of 32
   * - ``make formal`` (``rd_alloc``)
     - pass, unbounded, about 3 s
   * - seven hand-made faults in the allocators and queues, RTL assertions off
     - each caught by the testbench on seeds 1 and 2
   * - four faults in the read allocator (pointer held, taken banks not
       recorded, a taken bank skipped instead of ending the claim, banks past
       the last word), RTL assertions off
     - each caught by the proof and by the testbench on seeds 1 and 2
   * - Yosys and ABC synthesis of the unit alone on the ASAP7 RVT cells
     - about 6,300 cells, 951 of them flops, RAM macros excluded
   * - write grants and lanes compared every cycle with a model that visits
       the ports one at a time in the rotated order, 2,000,000 random cycles
       on each of seeds 1 to 3 at 16 channels and seeds 21 and 22 at 2
     - identical
   * - Yosys ``synth -noabc`` and ``ltp -noff`` of ``bl_segbuf_wr_alloc``
       alone at 16 channels
     - 31 levels, 2,489 cells

Under saturated random traffic, with four or more ports requesting and lane
operations that need two banks on average, the write allocator grants about
2.2 ports per cycle.
