Microarchitecture
=================

The adapter is split into eight units that share the package ``bl_pkg``. The
top level ``bl_d2d`` only connects them. This page gives the contract of every
interface between units. The unit pages describe what happens inside.

Every unit runs on ``i_clk`` and is reset by the synchronous active-low
``i_rst_n``. A signal called a pulse is high for exactly one cycle. Unless a
row says otherwise, an interface is registered at its source.

.. code-block:: text

    16 x AXI-S in -> bl_ingress -> bl_segbuf -> bl_flit_tx -> PHY tx
                                    ^    ^         ^    ^
                         bl_sched --+    |         |    +-- acks, credits (bl_flit_rx)
                                         |         +------- INIT, TIME (bl_link, bl_tunnel)
    APB, AXI4-Lite <-> bl_tunnel <-------+-------- bl_flit_rx <- PHY rx
                                                      |
    16 x AXI-S out <------------------ bl_rxbuf <-----+

Segment buffer layout
---------------------

Each channel owns a circular region of 32 words of 8 bytes. Word ``k`` of
channel ``c`` lies in bank ``(k + c) mod 4`` at row ``c * 8 + k / 4``. Every
segment starts on a word boundary, so a word that belongs to a closed segment
is never written again and the banks never see a read and a write of one row
in a cycle. A segment of ``L`` bytes therefore occupies ``ceil(L / 8)`` words
(none for ``L = 0``), and segment ``n + 1`` of a channel starts at the word
after the last word of segment ``n``.

Ingress to segment buffer
-------------------------

Each ingress port asks for the bank of its waiting word and writes the whole
word when its bank's write arbiter in ``bl_segbuf`` grants it. Bytes past the
end of a segment's last word are never read, because the transmitter masks
each word by the segment length. The granted port's word reaches the bank
through one one-hot select per bank. A
closed segment becomes a descriptor that ``bl_segbuf`` shows to the scheduler
only after the segment's last word is written. The signals are listed in
``ingress.rst`` (Word writes).

Segment buffer to scheduler
---------------------------

``desc_valid[c]``, ``desc_head[c]`` and ``desc_word[c]`` show the oldest
descriptor of channel ``c`` and the region word where its data starts.
``desc_pop[c]`` removes it in the same cycle (at most one channel per cycle).
A popped descriptor is visible to nothing else afterwards; its data words stay
allocated until the transmitter has read or discarded them.

Scheduler to transmitter
------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``grant_valid``, ``grant_ready``
     - one segment per cycle, transferred when both are high. ``grant_valid``
       does not depend combinationally on ``grant_ready``.
   * - ``grant_tunnel_ok``
     - the transmitter can take a tunnel segment (channel 16 or 17). It takes
       at most one per DATA flit. The scheduler picks a tunnel segment only
       while this is high, but the segment can reach the output stage after it
       has fallen, so the transmitter must then hold it for the next flit.
   * - ``grant_hdr``
     - the segment header exactly as it goes on the wire, pool bit included.
   * - ``grant_word``
     - first region word of a stream segment.
   * - ``grant_discard``
     - the segment is dropped (peer-reset flush). The transmitter does not put
       it in a flit but passes it to the segment buffer as a discard read so
       its words are freed in order.
   * - ``grant_data``
     - the bytes of a tunnel segment, byte 0 in bits 7:0.

Transmitter reads of the segment buffer
---------------------------------------

The transmitter pushes one read per cycle into the read window of four
entries (``rd_push`` with channel, start word, length in bytes, discard and an
opaque 8-bit tag). ``rd_push_ready`` is high when an entry is free. Lengths
are 1 to 56. Zero-length segments are never pushed. Every cycle the read
allocator visits the entries in a priority order that rotates by one entry
per cycle. Each entry in turn reads its next words in order, up to four and
never past its last word, each from its own bank, and stops at the first bank
that an entry ahead of it already holds. No bank serves two entries in a
cycle, and every waiting entry reads at least one word within four cycles.
Entries of one channel are served in push order, and a channel's words are
freed (``region_head`` advances) in order as they are read or discarded.

Each bank returns at most one word per cycle on ``rd_valid[b]`` with the
word, the entry's tag, the word's index within the segment (0 to 6) and the
number of valid bytes from byte 0 (8, or fewer in the last word). One entry
can return up to four consecutive words in the same cycle, in any bank order,
and ``rd_word`` orders them. Discard entries return nothing. ``rd_idle`` is
high when the window is empty.

Receiver to RX buffer
---------------------

``bl_flit_rx`` hands over at most one segment piece per cycle. A piece is the
part of a segment that lies in one flit. ``piece_first`` marks the piece that
carries the header, and ``piece_hdr`` and ``piece_offset`` (the payload offset
of the segment's first data byte) are defined only with it. The RX buffer
takes a slot for a first piece. ``piece_last`` marks the piece that carries
the last data byte, and the RX buffer links the segment to its channel then.
A zero-length segment is one piece with both set and an empty mask. Piece
data is not moved: ``piece_data`` is the flit payload as received, and
``piece_mask`` selects the payload bytes that belong to the piece. The RX
buffer writes payload word ``j`` to data bank ``j`` of the slot. The RX buffer
has no ready signal and takes every piece. Tunnel segments (channels 16 and
17) never straddle a flit boundary and go to ``bl_tunnel`` whole on
``tun_seg_*`` instead, in the cycle the header walk reaches them.

Go-back-N state
---------------

``rx_ack_seq`` is the last DATA sequence number received in order.
``rx_nak_pending`` asks the transmitter to set the NAK bit in its next flit of
any kind, and ``rx_nak_sent`` is the transmitter's pulse when it did.
``rx_ack_resend`` is a pulse when a duplicate arrived, so the ack must go out
again. ``peer_ack_valid`` pulses for every flit with a good CRC and carries
that flit's ack and nak fields. ``peer_credit`` holds the newest cumulative
count received for every credit class, from flit headers, ACK flits and INIT
flits.

Credits
-------

The scheduler keeps a sent count per class and computes the available credit
of a class as its advertised limit minus ``(sent - peer_credit) mod 256``.
The limits come from the peer's INIT (``peer_limits``): the per-channel
reservation for classes 0 to 15, the pool and the per-channel pool cap for
classes 16 to 31, and the tunnel depths for classes 32 and 33. The pool is
shared, so the sum over channels of pool credits in use never exceeds
``peer_limits.pool``. ``local_credit`` carries this side's cumulative freed
counts (classes 0 to 31 from ``bl_rxbuf``, 32 and 33 from ``bl_tunnel``).

Link control
------------

``bl_link`` drives ``link_state``, ``link_active`` (DATA may flow),
``tx_enable`` and ``rx_enable`` (the PHY is trained and not in low power).
``init_req`` is a pulse that asks the transmitter for one INIT flit with the
flags ``init_fresh`` and ``init_seen``, answered by ``init_sent``. The
transmitter adds its expected sequence number, ``local_limits`` and the credit
vector. ``rx_init_valid`` and ``rx_init_msg`` deliver every INIT with a good
CRC. ``flush`` is a pulse on peer reset that clears sequence numbers, credits,
the replay buffer, the RX buffer and the tunnel. ``resume`` is a pulse when a
resuming INIT exchange completes, and ``resume_seq`` is the peer's expected
sequence number, from which the transmitter replays.

``local_limits`` and ``peer_limits`` are latched only when a fresh INIT
exchange completes, so a reservation change takes effect at the next link
restart.
