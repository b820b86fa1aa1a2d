Flit receiver
=============

``bl_flit_rx`` takes flits from the PHY, checks their CRC and sequence
number, keeps the receive side of go-back-N, and hands the segments of
accepted DATA flits to ``bl_rxbuf`` one piece per cycle. It also delivers the
header fields of every good flit (ack, nak, credit), the INIT and TIME
payloads, and the local time at which each flit arrived. The segment
unpacker and its flit queue are in ``bl_flit_rx_unpack``.

Pipeline
--------

A flit whose beat 0 is sampled in cycle ``t`` moves through these stages.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - ``t``
     - beat 0 is registered with ``i_time``. The CRC of its 32 bytes is
       computed from the PHY input.
   * - ``t+1``
     - beat 1 is registered and the CRC is carried over its 32 bytes.
   * - ``t+2``
     - CRC and sequence check, credit and ack update, go-back-N update. An
       accepted DATA flit is copied into the flit queue.
   * - ``t+3``
     - event pulses, ``o_peer_*``, ``o_init_*``, ``o_time_*`` and
       ``o_ack_seq`` are visible. The unpacker takes the first item of the
       flit if the queue was empty.
   * - ``t+4``
     - the first piece is on ``o_piece_*`` or ``o_tun_seg_*``.

The first piece therefore follows beat 1 by three cycles when the queue is
empty. The two beats of a flit arrive on consecutive cycles, so a new flit
can enter every second cycle and the receive registers are overwritten at
``t+2``, in the cycle their contents are copied into the queue.

Beat alignment
~~~~~~~~~~~~~~

Beats are taken only while ``i_rx_enable`` is high. The first valid beat
after ``i_rx_enable`` rises is beat 0. If ``i_phy_rx_valid`` is low in the
cycle after a beat 0, that half flit is dropped and the next valid beat is
taken as beat 0. Once a whole flit has been received, a missing beat 1 is
an assertion failure.

CRC check
---------

A single CRC-32 update over 32 bytes (``bl_crc32``) is used in both beat
cycles, seeded with all ones for beat 0 and with the running value for beat
1. Beat 1 is processed whole, CRC field included, so a good flit leaves the
fixed residue ``0xDEBB20E3`` of the reflected CRC-32, and the check at
``t+2`` is a 32-bit compare. A flit with any other value is dropped whole,
pulses ``o_crc_error`` and raises a NAK as described below. No other output
reacts to it.

Header fields
-------------

Every flit with a good CRC, whatever its kind or sequence number, pulses
``o_peer_ack_valid`` with its ack and nak fields. Its credit count replaces
``o_peer_credit`` of its class when the class is 0 to 33, and other classes
are ignored. A good ACK flit loads all 34 counts from payload bytes 0 to 33
and a good INIT flit from bytes 13 to 46. In those two kinds the vector wins
over the header field, which the transmitter fills from the same counts.

A good flit of an unknown kind is dropped after its header fields are taken
and pulses ``o_proto_error``.

Sequence check and NAK
----------------------

The receiver keeps ``o_ack_seq``, the last sequence number accepted in
order, in ``SEQ_WIDTH`` bits. The expected number is ``o_ack_seq + 1``.
After reset and after ``i_flush``, ``o_ack_seq`` is ``2^SEQ_WIDTH - 1``
(63 at full size). A good DATA flit is classified by
``d = (seq - expected) mod 2^SEQ_WIDTH``.

.. list-table::
   :header-rows: 1

   * - case
     - action
   * - ``d = 0``
     - accept, advance ``o_ack_seq``, copy the flit into the queue, allow a
       new NAK
   * - ``0 < d < 2^(SEQ_WIDTH-1)``
     - drop, pulse ``o_seq_error``, NAK event
   * - ``d >= 2^(SEQ_WIDTH-1)``
     - duplicate, drop, pulse ``o_dup_flit`` and ``o_ack_resend``
   * - bad CRC, any kind
     - drop, pulse ``o_crc_error``, NAK event

A NAK event sets ``o_nak_pending`` only if no NAK has been raised since the
last flit accepted in order. ``o_nak_pending`` then stays high until
``i_nak_sent``. A NAK event in the same cycle as ``i_nak_sent`` keeps it
high. Every in-order acceptance re-arms the NAK, so the next error event
raises ``o_nak_pending`` again. A NAK that is still pending when a flit is
accepted is sent anyway. The transmitter then replays from the newer ack,
which costs duplicates but loses nothing.

Unpacking
---------

The unpacker works on the oldest flit in the queue and spends one cycle per
item. An item is a segment header with the data that follows it in the flit,
or, at the start of a flit, the continuation of a segment that straddled
from the previous DATA flit. The straddle state (segment header and bytes
already delivered) is kept across flits.

.. list-table:: Piece outputs
   :header-rows: 1

   * - output
     - value
   * - ``o_piece_hdr``
     - segment header
   * - ``o_piece_first``
     - the piece carries the header
   * - ``o_piece_last``
     - the piece carries the last data byte. A zero-length segment is one
       piece with both flags set and an empty mask.
   * - ``o_piece_data``
     - byte ``k`` is byte ``k`` of the segment
   * - ``o_piece_mask``
     - the bytes this piece carries. A header at payload offset 53 with data
       gives a first piece with an empty mask.

The alignment is one 56-byte rotation per piece, shared by all pieces. A
piece whose data starts at payload offset ``s`` is rotated right by ``s``
bytes. A continuation is rotated by the data start of its first piece in the
previous flit, which places its bytes at their segment offset.

While an item is unpacked, the header of the following item is read from
the queue entry at the end offset of the current piece. The flit is finished
in the same cycle when fewer than three bytes remain, when the next header
has channel 31, when the next header is malformed, or when the current
segment straddles. Padding therefore costs no cycle. Only a flit that starts
with padding or a malformed header takes one cycle without a piece.

A header is malformed when its channel is 18 to 30 or a stream channel of
``NUM_CHANNELS`` or above, or when its length is over 56. A tunnel segment
(channel 16 or 17) is also malformed when its length is over 12 or it does
not end in its flit. A malformed header pulses ``o_proto_error`` and the rest
of its flit is treated as padding. Tunnel segments go to ``o_tun_seg_*``
whole, with data byte 0 in bits 7:0 and bytes past the length zero. They
take an unpacking cycle like any other piece. A tunnel header that is
malformed only by its length or position is found when it is unpacked, not
by the lookahead, so it costs one cycle without a piece.

Flit queue
----------

The queue holds two accepted flits. A third flit register receives beats and
holds the flit being checked. The size follows from the transmitter's piece
rule, under which the piece debt is never below zero and a DATA flit may
raise it to at most one. Let ``B`` be the number of unpacking cycles still
owed just after a flit enters the queue. Between two flits at least two
cycles pass, each DATA flit adds at most its piece count (one cycle for a
flit without pieces), and every flit slot lowers the debt by two. By
induction ``B`` is at most the debt plus two, so at most three. The flit
before the newest one therefore has at most one cycle of work left when the
newest enters, and all older flits are finished. Two entries are enough, and
the assertion ``a_queue_overflow`` checks it.

Note that the bound needs the debt to be floored at zero after DATA flits
with fewer than two pieces as well as after empty slots. Without that floor
a run of one-piece flits would let a later run of three-piece flits
overflow any queue.

INIT and TIME
-------------

A good INIT flit pulses ``o_init_valid``. ``o_init_msg`` is mapped field by
field from the INIT byte layout, because ``init_msg_t`` and ``limits_t`` are
packed with a different bit order. Its credit vector is the one loaded into
``o_peer_credit``.

A good TIME flit pulses ``o_time_valid``. ``o_time_msg`` holds the frame
time (bytes 0 to 7), the transmit stamp (8 to 15), the measurement (16 to
23) and the measurement valid bit (byte 24 bit 0), all little-endian.
``o_time_capture`` is the value of ``i_time`` in the cycle beat 0 of that
flit was sampled. A TIME flit with a bad CRC produces no ``o_time_valid``.

The INIT and TIME fields share one payload register of 25 bytes, so they
are valid only in the cycle of their own pulse and until the next INIT or
TIME flit.

Flush
-----

``i_flush`` sets ``o_ack_seq`` to ``2^SEQ_WIDTH - 1``, clears the NAK state,
the straddle state and the flit queue, and sets ``o_peer_credit`` to zero.
A DATA flit in the check stage in the same cycle is not accepted, and no
piece is produced in that cycle.

Protocol error pulses
---------------------

An unknown flit kind and a malformed header can be found in the same cycle.
The second pulse of ``o_proto_error`` is then delayed by a cycle, through a
small backlog counter that saturates at three.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``a_beats_back_to_back``
     - once aligned, beat 1 follows beat 0 while ``i_rx_enable`` is high
   * - ``a_one_check_result``
     - a checked flit is accepted, ahead, duplicate or bad, at most one
   * - ``a_pending_needs_event``
     - ``o_nak_pending`` rises only after a NAK event
   * - ``a_accept_rearms_nak``, ``a_error_raises_nak``
     - an in-order acceptance re-arms the NAK, and an error event while
       armed raises ``o_nak_pending``
   * - ``a_good_or_bad``
     - no flit is both good and bad
   * - ``a_queue_overflow``
     - an accepted flit always finds a free queue entry
   * - ``a_one_piece``
     - at most one piece or tunnel segment per cycle
   * - ``a_first_before_last``
     - a segment starts with a first piece, and a piece without first
       continues an open segment
   * - ``a_continuation_is_last``
     - a continuation piece always ends its segment
   * - ``a_item_in_flit``, ``a_count_range``
     - unpacker offsets and queue count stay in range

Verification
------------

Besides the top-level tests, the receiver runs in ``make unit-gbn`` against
``bl_flit_tx`` on both the forward and the return path, with random and
chosen CRC errors, lost NAKs, corrupted ACK-only flits, bursts of three-piece
flits and retrains. The testbench checks the delivered segment stream against
the granted one and the TIME fields against what was sent, and every
assertion above is on. The transmitter document lists the phases.

Area
----

.. list-table:: Yosys generic synthesis, full size, before technology mapping
   :header-rows: 1

   * - group
     - cells
   * - flip-flops and clock-gate latches
     - 2,670
   * - multiplexers (rotation, queue shift, header lookup)
     - 4,780
   * - XOR and XNOR (CRC, compares)
     - 2,340
   * - other gates
     - 1,030
   * - total
     - 10,820

The receiver is well over its budget of 4,000 cells. The 448-bit rotation,
the 32-byte CRC and the 1,344 bits of flit storage account for most of it,
and none of them was mapped to ASAP7 cells for this figure.
