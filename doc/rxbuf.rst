RX buffer
=========

``bl_rxbuf`` stores the stream segments that ``bl_flit_rx`` unpacks and plays
them out on the 16 egress ports. It holds ``RX_SLOTS`` (128) slots of 56 data
bytes, shared by all channels. A segment takes exactly one slot whatever its
length, so a slot is also the unit of credit.

The unit is split into four files:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bl_rxbuf``
     - piece intake, the nine RAM banks, the egress lanes, slot release and
       credit counters
   * - ``bl_rxbuf_free``
     - free-slot map and the pipelined search that keeps one slot ready
   * - ``bl_rxbuf_alloc``
     - the per-cycle match of ports to banks and lanes, and the round-robin
       pick of the port that fetches its next segment
   * - ``bl_rxbuf_port``
     - one instance per egress port: the channel list, the segment being read,
       and the 2-entry output buffer

Storage
-------

Every bank is a ``bl_ram_1r1w`` of ``RX_SLOTS`` x 64 bits with a bit write
mask. Slot ``s`` is row ``s`` of every bank.

.. list-table::
   :header-rows: 1

   * - bank
     - contents
     - written
     - read
   * - data 0 to 6
     - data word ``j`` of the slot (segment bytes ``8j`` to ``8j+7``)
     - every piece, one masked row write across the banks
     - one word per granted egress beat
   * - metadata
     - the segment header (length, sop, eop, tuser, pool)
     - the first piece of a kept segment
     - when a listed segment starts
   * - link
     - the next slot of the same channel
     - when a segment joins a list that is not empty
     - when a segment starts and at least one more is listed

A slot is read only after it has been linked, and it is not written again
until it has been released. Slot allocation, linking and release follow from
this rule, so no bank ever sees a read and a write of one row in one cycle.
The rule is checked by an assertion on each bank.

Free list
---------

The free list is a bit map with one bit per slot. A ready register always
holds one slot taken out of the map, so a first piece never waits for the
search. The search runs in two stages. The first stage finds the first and
second free slot of each group of 16, and the second stage picks the lowest
group. Because the group summary is one cycle old, it can still show the slot
picked in the previous cycle. The second stage then takes that group's second
free slot, so one slot can be handed out every cycle. Reset and flush load
slot 0 into the ready register and a matching group summary, so the first
piece after either is served at once.

Piece intake
------------

Pieces arrive at most one per cycle and are never refused. A first piece is
kept when its channel may start a segment (the header has sop, or the
channel's last kept header had no eop) and a slot is ready. A kept segment
takes the ready slot, and its metadata word and its data bytes are written in
the same cycle. The slot, header and keep decision of a segment whose last
piece is still to come are held in one set of registers, because segments
never interleave on the wire. The second piece is written with the byte mask
it carries.

A segment is dropped whole when its first piece finds no ready slot, or when
it has no sop on a channel that is not inside a packet. ``o_seg_drop`` pulses
one cycle later, and the counter of the segment's credit class is incremented
at once, so the sender gets the credit back. A drop for lack of a slot keeps
the channel's packet state as if the segment had been kept, so the rest of the
packet still frames correctly. Simulation prints a warning for that case,
because a peer that obeys credits never causes it.

The segment is linked in the cycle its last piece is written. When the
channel's list is empty and its port is idle, the segment becomes the port's
current segment directly, without a metadata read. Otherwise it is appended
to the list (the old tail's link word is written) and started later.

Egress
------

Each port reads one segment at a time. A port fetches its next segment with
one metadata read and, when the list holds at least two segments, one link
read of the list head. One port per cycle is served, with rotating priority.
A port may fetch while its last word is still waiting for a bank, and the
fetched segment is dropped unused if that word has not gone by the time the
metadata arrives. This hides the fetch behind the last beat and leaves a
one-cycle gap between segments of one port.

Every cycle the allocator gives each data bank to one requesting port (rotating
priority over ports) and then gives the four lanes to the first four busy banks
(rotating priority over banks). A port asks for the bank of its next word when
its output buffer will have room, counting beats in flight. A lane returns the
word in the next cycle together with TKEEP, TLAST and TUSER, and the word is
written into the port's output buffer. The output buffer entries are clock
gated through ``bl_clock_gate``. A stalled port keeps at most its own two
entries and its current segment, and never holds a lane or a bank.

.. list-table::
   :header-rows: 1

   * - beat
     - TKEEP
     - TLAST
   * - word ``j`` of a segment of ``L`` bytes, ``L > 0``
     - bytes ``0`` to ``min(8, L - 8j) - 1``
     - last word of an eop segment
   * - zero-length segment with eop
     - zero
     - set
   * - zero-length segment without eop
     - no beat
     -

TUSER on every beat is the tuser of the packet's sop segment.

The latency from the link of a segment on an idle port to TVALID is 3 cycles:
the word is read in the cycle after the link, lands in the next cycle and is
visible in the one after. The port's TREADY enters the allocator in the same
cycle, because a port with a full 2-entry buffer must be granted in the cycle
it pops a beat to sustain one beat per cycle.

Credits
-------

A slot is released when its last beat is written into the output buffer, or
when a zero-length segment without eop starts. Release sets the free bit and
increments the cumulative 8-bit counter of the class the segment was sent on
(``channel`` for reserved credit, ``16 + channel`` when its pool bit is set).
``o_credit`` shows the counters of classes 0 to 31 directly. Up to three
events can hit one class in a cycle (a lane release, a fetch release and a
drop).

Flush
-----

``i_flush`` frees every slot, empties every list, clears every counter and
the partial-segment state, and stops egress reads for that cycle. A piece
presented with the flush, or a later piece of a segment cut by it, is ignored.
Beats already in an output buffer still go out. A port whose last written beat
left a packet open then writes one beat with TKEEP zero and TLAST before it
takes any new data.

Assertions
----------

The unit checks that no slot is allocated twice or released when not in use,
that the free count plus the ready slot plus the slots in use equals
``RX_SLOTS``, that no output buffer overflows, that an egress beat is stable
while TREADY is low, that no bank row is read and written in one cycle, and
that pieces arrive in order.

Verification
------------

``dv/unit/rxbuf/tb_rxbuf.sv`` drives pieces as ``bl_flit_rx`` does and checks
the egress ports against a per-channel queue model written from the rules on
this page. Each seed runs these phases:

.. list-table::
   :header-rows: 1

   * - phase
     - checks
   * - segment without sop after reset
     - dropped, credit returned
   * - link to TVALID on an idle port
     - at most 3 cycles
   * - 3,000 random segments within credits (reservation 4, pool 64, cap 32),
       random TREADY per port
     - every byte, TKEEP, TLAST and TUSER, no drop, credit counters
   * - the same with one port stalled for good
     - every other port drains while the stalled port holds data
   * - 134 segments on one stalled channel
     - 128 kept, 6 dropped, credits of all 134 returned after release
   * - flush with several ports inside a packet and a segment cut in two
     - old beats, then one TKEEP-zero TLAST beat, continuation piece ignored,
       segment without sop dropped
   * - 2,000 random segments after the flush
     - as the random phase, counters restarted at zero

Input bytes outside the piece mask and all idle inputs are random. The
testbench runs with ``make unit-rxbuf`` on the seeds in
``dv/unit/rxbuf/seeds``.

Area
----

A Yosys run of the unit alone, with the RAMs and clock gates as black boxes
and ASAP7 RVT cells mapped by ABC, gives about 23,400 cells, against 8,500 in
the plan. About 4,100 of them are flops, of which 2,464 are the output
buffers. Most of the rest is the 4-to-16 lane-to-port write multiplexers, the
output-buffer read multiplexers, the 7-to-4 bank-to-lane multiplexers, the
per-lane and per-bank selection of port state, and the per-port list and
segment registers with their load multiplexers. The figure has not been
checked in the full synthesis flow.
