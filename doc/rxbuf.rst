RX buffer
=========

``bl_rxbuf`` stores the stream segments that ``bl_flit_rx`` unpacks and plays
them out on the 16 egress ports. It holds ``RX_SLOTS`` (128) slots of 56 data
bytes shared by all channels. A segment takes exactly one slot whatever its
length, so a slot is also the unit of credit. Segment data is stored at the
byte positions it had in the flit payload and is aligned only on the way out,
by one 8-byte funnel shift per egress lane.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bl_rxbuf``
     - piece intake, the nine RAM banks, segment fetch, the load bus, the
       release queue and the credit event
   * - ``bl_rxbuf_free``
     - free-slot map with a find-first encoder and one ready slot
   * - ``bl_rxbuf_alloc``
     - lane bindings, the per-cycle grant of bound lanes and of up to two new
       bindings, bank read addresses and the decoded lane selects
   * - ``bl_rxbuf_lane``
     - one per lane: the second-word select, the kept word, the merge and the
       rotation into a beat
   * - ``bl_rxbuf_port``
     - one per egress port: the channel list, the segment being read and the
       output register
   * - ``bl_rxbuf_credit``
     - the 32 cumulative credit counters with one shared incrementer

Piece interface
---------------

.. list-table::
   :header-rows: 1

   * - port
     - meaning
   * - ``i_piece_valid``
     - one piece in this cycle, never refused
   * - ``i_piece_hdr``
     - with ``i_piece_first``, the segment header (undefined on a second
       piece)
   * - ``i_piece_first``
     - the piece carries the segment header
   * - ``i_piece_last``
     - the piece carries the last data byte of the segment
   * - ``i_piece_data``
     - the 56 payload bytes of the flit, unrotated (byte ``b`` in bits
       ``8b+7:8b``)
   * - ``i_piece_mask``
     - the payload bytes that belong to this piece
   * - ``i_piece_offset``
     - with ``i_piece_first``, the payload offset ``d`` of the first data
       byte (header offset plus 3, or 0 when the header sits at offset 53)

A segment is one piece, or two when its data crosses the end of the flit
payload. The second piece is the first item of the next DATA flit, and
nothing but a flush comes between the two. A header at offset 53 with data
gives a first piece with an empty mask. A zero-length segment is one piece
with both flags set and an empty mask.

Storage
-------

Every bank is a ``bl_ram_1r1w`` of ``RX_SLOTS`` x 64 bits with a bit write
mask, and slot ``s`` is row ``s`` of every bank.

.. list-table::
   :header-rows: 1

   * - bank
     - contents
     - written
     - read
   * - data 0 to 6
     - payload word ``j`` of the flit in data bank ``j``
     - every kept piece, with its byte mask
     - one word per continuing beat, one or two for the first beat of a lane
   * - metadata
     - the segment header and the start offset ``d``
     - the first piece of a kept segment
     - when a listed segment is fetched
   * - link
     - the next slot of the same channel
     - when a segment joins a list that is not empty
     - when a segment is fetched and at least one more is listed

A segment with start offset ``d`` occupies slot bytes ``d`` to 55 and then 0
onward. The two pieces never overlap, because the second is at most ``d``
bytes long. Beat ``k`` of the segment starts at slot byte ``d + 8k`` modulo
56, which is word ``(d/8 + k) mod 7`` at byte ``d mod 8``, so every beat of a
segment has the same shift and its words follow each other, word 6 then word
0.

A slot is read only after its segment is linked, and it is not written again
until it has been released, so no bank sees a read and a write of one row in
one cycle. The metadata bank is written only for a new slot and read only for
a listed one. The link bank is read at the list head only when the head is
not the tail, and written only at the tail. Each of these rules has an
assertion.

Free list
---------

The free list is a map of one bit per slot. A ready register holds one slot
taken out of the map, so a first piece never waits. The map is split into
groups of 16. The encoder picks the first group with a free slot and the
first free slot in it, and the pick loads the ready register whenever it is
empty or taken in the same cycle. The map takes at most one pick and one
release per cycle, each through a group and an index decoder. Reset and flush
load slot 0 into the ready register and mark the others free.

Piece intake
------------

A first piece is kept when its channel may start a segment (the header has
sop, or the channel's last kept header had no eop) and a slot is ready. A kept
segment takes the ready slot, and its metadata word and its data bytes are
written in the same cycle. The slot, header, offset and keep decision of a
segment whose last piece is still to come are held in one set of registers.

A segment is dropped whole when its first piece finds no ready slot, or when
it has no sop on a channel that is not inside a packet. ``o_seg_drop`` pulses
one cycle later. A drop for lack of a slot keeps the channel's packet state
as if the segment had been kept, so the rest of the packet still frames
correctly. Simulation prints a warning for that case, because a peer that
obeys credits never causes it.

The segment is linked in the cycle its last piece is written. When the
channel's list is empty, its port has no segment and no fetch is returning,
the segment becomes the port's current segment at once over the load bus.
Otherwise it is appended to the list (the old tail's link word is written)
and fetched later.

Egress
------

Each port reads one segment at a time. Its current segment is held as the
slot, the start shift ``d mod 8``, the word and keep of the last beat, two
flags that tell whether a beat needs a second word, eop and pool. These are
computed once on the shared load bus and loaded through a clock gate. The
port's word counter and the output register are the only state that changes
per beat.

A port fetches its next segment with one metadata read and, when the list
holds more than one segment, one link read of the list head. One port per
cycle is served. The port at the turn (see Turn) goes first. Then a port whose
last beat is granted or landing, or which holds a kept lane (see Lanes), goes
before a port with no segment, so a streaming port does not wait behind idle
ones. Within each of these two groups the order is round robin from the last
port served. A port fetches in the cycle its last beat is granted on a bound
lane, or in the cycle that beat lands, or as soon as it has no segment, and
the fetched segment loads in the cycle the beat lands. If the beat does not
land, the fetch is discarded and repeated. In the cycle of the load, the first
beat of the new segment is requested from the load bus rather than from the
port's registers, so a port that takes every beat streams across segments at
one beat per cycle. That request is speculative like any other (see below)
and is discarded if the last beat of the old segment does not land.

Only the grants of bound lanes enter the fetch arbiter, so the search over the
bound lanes, the fetch arbiter and the metadata read address form one path,
and the new bindings are not in it. A last beat granted by a new binding
fetches when it lands, one cycle later. The metadata read data, the load bus
and the allocator form another path. The bank read addresses and the segment
ends are taken from the granted requests rather than from the lanes, so the
choice of a lane is not in their path either.

Lanes
~~~~~

A beat is bytes ``d mod 8`` to 7 of its first word followed by bytes 0 to
``d mod 8 - 1`` of its second word, so a beat whose shift is not zero and
whose bytes cross the word boundary needs two words. A lane is bound to a
port for the rest of a segment, and across its end when the port has another
segment to read (see Kept lanes). It keeps the second word of each beat, which
is the first word of the next beat, so a continuing beat reads one bank: its
second word, or its only word when the shift is zero. Reading both words for
every beat would cap the seven banks at three two-word beats per cycle, below
what 15 busy ports need. A lane serves any port and reads any bank.

A new binding starts in one of two ways:

* a direct beat, which reads the first word through a first-word path that
  all lanes share and the second word through the lane
* a prime, which reads only the first word into the kept word, after which
  the beat follows as a continuing beat of one bank (a prime with shift zero
  reads nothing)

Lanes that stream in step hold every other bank, so a port that waits for two
adjacent free banks can wait for a whole segment. A prime needs one bank and
costs no more than one cycle of waiting.

Each cycle the bound lanes are served first, starting from a lane that
rotates every cycle. A bound lane is granted when its port requests, its bank
is free and the beat does not break the end rule below. Two bound ports
collide only while they are at the same word, and the winner moves on. The
allocator keeps one copy of this search per starting lane and selects one with
the rotation flop, so the rotation adds no logic in front of the search.
A lane whose port does not request in a cycle is released, which covers a
drop and a stall. A lane is also released after it is granted the last beat
of its segment, unless it is kept.

After the bound lanes, two new bindings are made per cycle, each on the lowest
free lane or on the kept lane of a loading port. The first goes to the port at the turn when it waits and fits, or
else to a port whose next segment loads in this cycle, because it has just
given up its lane, or else to the next waiting port in a priority order that
rotates every cycle. It is a direct beat if the port's banks are free or a
prime if only its first bank is. The second goes to a loading port that the
turn displaced, or else to the last waiting port in the rotating order, and is
always a prime, so only the first binding uses the first-word path. A rotation
from the last port bound instead lets later segments pass one that arrived
first, which lengthens the worst latency.

Kept lanes
~~~~~~~~~~

A lane granted the last beat of a segment stays bound to its port when the
port has another segment listed or fetched, has no close beat waiting and has
not dropped a beat. The port then needs no new binding at the segment end,
which beside 15 busy ports cost about three cycles per segment. A kept lane
stays bound while its port requests, loads or keeps, and it takes the slot and
shift of the segment its port loads.

The first beat of the new segment is served in one of three ways. In the cycle
of the load, the port takes part in the new bindings as a loading port, and
either binding goes to its kept lane, as a direct beat or a prime. Failing
that, the kept lane requests in the next cycle with the bound lanes and reads
the first word alone, as the beat itself when the shift is zero and as a
prime otherwise. A prime of a kept lane is not a grant of the port.

Turn
~~~~

A turn register names one port. It passes to the next port number in every
cycle in which its port neither requests a fetch nor waits for a lane, and it
stays while its port does. The port at the turn has the first fetch and the
first new binding, so a port that is ready and has a segment stored cannot be
passed over for good by ports that keep streaming. The unit testbench checks
that such a port gets a beat within 128 cycles (see Verification).

While the port at the turn waits for a lane, one free lane is left for it, so
another port takes a new lane only when two are free (three for the second
binding). A loading port on its kept lane is not held back by this. When the
turn has found no free lane for two cycles, a lane that ends a segment is not
kept, and once no lane streams the kept lanes are given up. The two cycles
matter, because beside 15 busy ports the turn is short of a lane at about a
third of the segment ends of a streaming port, and a port that loses its lane
waits many cycles for another.

The lane merges its first and second word byte by byte (bytes at or above the
shift from the first word, the rest from the second) and rotates the result
right by the shift in three stages. The bank, merge and stage selects are
decoded in the allocator and held in flops, because the mapper folds a
decoder into the 64-bit data path at about twice the cell count. The kept
word is a 64-bit register clock gated by the lane's grant.

Granted beats end at most two segments per cycle, and fewer when the release
queue (see Credits) may not have room. A port alone takes a beat in every
cycle. Beside 15 busy ports with random egress stalls, a backlogged port
still loses cycles at its segment boundaries, because its fetch and the banks
of its first beat compete with theirs and because it gives its lane up when
the turn is short of one. ``make unit-rxbuf`` measures 0.631 to 0.896 beats
per cycle for it over every port on seeds 101 to 112, with no trend over the
port number.

Output register
~~~~~~~~~~~~~~~

Each port has one output register, clock gated through ``bl_clock_gate``. A
port requests a beat one cycle ahead of its landing. With a beat already in
flight it requests the beat after it, so a port that takes every beat is
offered one per cycle. A beat lands when the register is empty or is popped
in that cycle. Otherwise it is dropped, the beat requested behind it is
discarded, and the port requests again only once the register is empty. The
port's word counter advances only when a beat lands, so a dropped beat is
read again from its slot, which stays allocated until its last beat lands. A
stalled port therefore holds its own register and slots, and its lane only
until the first cycle it does not request.

.. list-table::
   :header-rows: 1

   * - beat
     - TKEEP
     - TLAST
   * - beat ``k`` of a segment of ``L`` bytes, ``L > 0``
     - bytes ``0`` to ``min(8, L - 8k) - 1``
     - last beat of an eop segment
   * - zero-length segment with eop
     - zero
     - set
   * - zero-length segment without eop
     - no beat (the slot is released without using the register)
     -
   * - close after a flush
     - zero
     - set

TUSER on every beat is the tuser of the packet's sop segment. The close beat
takes its TUSER from the last beat written, because the next packet's sop
segment can load while the close waits for room.

The latency from the link of a segment on an idle port to TVALID is 3 cycles:
the first beat is requested in the cycle after the link, lands in the next
and is visible in the one after. While a fetch is returning, the link goes to
the list instead and TVALID comes 3 cycles later than that.

Credits
-------

A slot is released once its last beat has landed. Release sets the free bit
and increments the cumulative 8-bit counter of the class the segment was sent
on (``channel`` for reserved credit, ``16 + channel`` when its pool bit is
set), and ``o_credit`` shows the new value one cycle later. The free map and
the 32 counters take one event per cycle and share one incrementer selected
one-hot, while the allocator can grant two segment ends per cycle. Releases
therefore pass through a queue of four entries. A release at the head of an
empty queue takes effect in the cycle after its last beat lands, and one
further back waits up to three cycles more.

A dropped segment increments its class counter three cycles after its first
piece, and the queue holds its head in that cycle. The allocator counts the
ends it has granted and the drops it has seen, and it grants an end only when
the queue is sure to have room for it. Every drop that arrives while a release
waits delays that release by one more cycle. ``o_credit`` carries classes 0
to 31.

Flush
-----

``i_flush`` frees every slot, empties every list, clears every counter, the
partial-segment state, the beats in flight and the pending release and drop
credits. A piece presented with the flush, or a later piece of a segment cut
by it, is ignored. A beat already in an output register still goes out. A
port whose last written beat left a packet open then writes one beat with
TKEEP zero and TLAST before it takes any new data.

Assertions
----------

The unit checks that no slot is allocated twice or released when not in use,
that the free count plus the ready slot plus the slots in use equals
``RX_SLOTS``, that the release queue never overflows, that no bank row is
read and written in one cycle, that two lanes never get one bank, that no
more segment ends are granted than the queue has room for, that a lane is kept
only while it is bound, that a loading port with a kept lane is bound on that
lane, that no port but the turn takes the last free lane while the turn waits,
that an egress beat is stable while TREADY is low, and that pieces arrive in order with an offset
inside the payload.

Verification
------------

``dv/unit/rxbuf/tb_rxbuf.sv`` drives pieces as ``bl_flit_rx`` does and checks
every egress beat (data, TKEEP, TLAST and TUSER), the credit counters and the
drop count against a per-channel queue model written from the rules on this
page. Segment headers are placed at random payload offsets, a segment that
crosses the end of the payload is driven as two pieces, and bytes outside the
piece mask and all idle inputs are random. Each seed runs these phases:

.. list-table::
   :header-rows: 1

   * - phase
     - checks
   * - segment without sop after reset, and without sop outside a packet
     - dropped, credit returned
   * - link to TVALID on an idle port
     - at most 3 cycles
   * - every start offset, with and without a second piece
     - every beat
   * - random traffic within credits, packed flits with long stalls, and
       back-to-back pieces with little backpressure
     - every beat, no drop, credit counters
   * - one port stalled for good while the others run
     - every other port drains while the stalled port holds data
   * - a backlogged port with a sink that is always ready, alone and beside
       15 busy ports
     - at least 7 beats in 8 cycles, and beside busy ports at least 0.63
       beats per cycle, an error that no known issue lists
   * - every slot filled, then segments dropped for lack of one
     - drops counted, packet state kept, credits of every segment returned
   * - flush with ports inside a packet, holding a last beat and at a packet
       boundary, a new packet on the ports whose close waits, then traffic
       again
     - old beats, one TKEEP-zero TLAST beat with the open packet's TUSER
       where a packet was open, counters restarted at zero
   * - every port stalled while the buffer fills, then all ready at once while
       traffic goes on
     - every beat, credit counters
   * - reset in mid-traffic, a piece in the first cycle after it, then
       traffic again
     - no old beat comes out, the new traffic and counters start from zero

In every phase, a port whose TREADY is high and whose model queue holds a beat
must deliver a beat within 128 cycles.

The testbench runs with ``make unit-rxbuf`` on the seeds in
``dv/unit/rxbuf/seeds``. The plusarg ``+skip_rate_shared`` leaves out the
phase with the backlogged port beside 15 busy ports, and ``+rate_shared_only``
runs that phase alone after reset, once for every port in turn.
``+rate_port=N`` puts the backlogged port on channel ``N`` instead of a random
one (or instead of every port), and ``+release_all_only`` runs the phase with
every port released at once alone. Seeds 1 to 12 run every other phase, and
seeds 101 to 112 run the shared rate phase alone. Most ports miss 7 in 8 on
them (see Turn), and ``dv/unit/rxbuf/known_issues.txt`` lists the
seeds with the lowest and highest rate measured on each.

Area
----

The figures below come from Yosys on the unit alone, with the RAMs and clock
gates as black boxes. ``make cells UNIT=bl_rxbuf`` gives 30,398 generic cells
and 3,317 flops. A mapping to the ASAP7 RVT slow-corner cells with the
synthesis flow's ABC speed script at 2.5 ns gives the estimates in the table.
On an earlier version of the unit that mapping came within 0.4% of the full
flow. The unit has not been run through ``make synth`` in this form.

.. list-table::
   :header-rows: 1

   * - block (mapped alone)
     - ASAP7 cells (estimate)
     - flops
   * - one port (list, segment, output register of 77 bits and its 4-to-1
       lane select), 16 instances
     - 477
     - 133
   * - allocator (bindings, kept lanes, grants, bank addresses, decoded lane
       selects)
     - 5,609
     - 333
   * - one lane (second-word select, kept word, merge, rotation), 4
       instances
     - 1,182
     - 64
   * - free list and ready slot
     - 773
     - 136
   * - credit counters
     - 515
     - 256
   * - whole unit, flattened
     - 19,479
     - 3,317

The plan's line for the unit is 5,500. The 16 output registers and their lane
selects alone take about 4,600 cells, and the lanes need a 64-bit select from
seven banks each, so the line cannot be met with one 77-bit register per port
fed from four lanes that read any bank.
