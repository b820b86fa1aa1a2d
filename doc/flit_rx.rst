Flit receiver
=============

``bl_flit_rx`` takes flits from the PHY, checks their CRC and sequence
number and keeps the receive side of go-back-N. It walks the segment headers
of every accepted DATA flit one item per cycle, hands stream pieces to
``bl_rxbuf`` as a header, a byte range and the unrotated flit payload, and
hands tunnel segments to ``bl_tunnel`` whole. It also delivers the header
fields of every good flit (ack, nak, credit), the INIT and TIME payloads and
the local time at which a TIME flit arrived. The walk is in
``bl_flit_rx_unpack``.

Pipeline
--------

A flit whose beat 0 is sampled in cycle ``t`` moves through these stages.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - ``t``
     - beat 0 (flit header and payload bytes 0 to 27) is registered in the
       beat-0 register, and the CRC of its 32 bytes is computed from the PHY
       input. ``i_time`` is registered if the kind field reads TIME.
   * - ``t+1``
     - beat 1 and the beat-0 register are written together into the flit
       register, and the CRC is carried over beat 1.
   * - ``t+2``
     - CRC and sequence check, credit and ack update, go-back-N update. An
       accepted DATA flit can have its first item walked in this cycle, and a
       tunnel segment walked here is on ``o_tun_seg_*`` at once.
   * - ``t+3``
     - event pulses, ``o_peer_*``, ``o_init_*``, ``o_time_*`` and
       ``o_ack_seq`` are visible. The first piece is on ``o_piece_*`` if the
       walker was idle.

A new flit can enter every second cycle. The flit register is written only
in the beat 1 cycle, so a flit stays in it for at least the two cycles after
its beat 1.

Beat alignment
~~~~~~~~~~~~~~

Beats are taken only while ``i_rx_enable`` is high. The first valid beat
after ``i_rx_enable`` rises is beat 0. If ``i_phy_rx_valid`` is low in the
cycle after a beat 0, that half flit is dropped and the next valid beat is
taken as beat 0.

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
over the header field, whose count can be one cycle older than the vector
byte of the same class. The
three sources of a count are selected one-hot, so a count costs one AND-OR
cell per bit. No count is taken while ``i_credit_enable`` is low, which
``bl_link`` holds low while the side is fresh, so a fresh side keeps the
zeros of its fresh start.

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
     - accept, advance ``o_ack_seq``, hand the flit to the walker, allow a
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

Segment walk
------------

An accepted DATA flit waits in the flit register until the walker takes it.
The walker keeps one flit in the held register with a walk position, and in
every cycle it looks at exactly one item:

* While the held flit has an item at the walk position, that item is walked.
  The header is read from a 15-byte window of the held flit at the position
  (the 3 header bytes and the 12 bytes that a tunnel segment can carry). The
  window is a word select followed by a byte select. The upper three bits of
  the position pick the three 8-byte words that contain the window, and the
  lower three bits pick its first byte within them. Both selects are decoded
  one-hot and built as AND-OR terms, which map to fewer cells than a binary
  shifter over the same bytes.
* Otherwise, in the same cycle, the walker takes the waiting flit. Its first
  item is the rest of the segment that straddled out of the previous DATA
  flit, or else the header at offset 0, read at a fixed position. The flit is
  copied into the held register at the end of that cycle.

The held flit has no item left when the walk position points at padding
(channel 31) or a malformed header, or when the last item left fewer than
three bytes or straddled into the next flit. A flit therefore takes as many
walk cycles as it has pieces, or one cycle when it has none, and no cycle is
lost between flits. A walked stream piece is presented on the piece outputs
in the next cycle, while the held register still holds its flit. A walked
tunnel segment is presented in the walk cycle itself.

.. list-table:: Piece outputs to ``bl_rxbuf``
   :header-rows: 1

   * - output
     - value
   * - ``o_piece_valid``
     - one piece this cycle. There is no ready signal.
   * - ``o_piece_hdr``
     - with ``o_piece_first``, the segment header. It is undefined on a
       continuation piece, whose header the consumer has kept from the first
       piece.
   * - ``o_piece_first``
     - the piece carries the header
   * - ``o_piece_last``
     - the piece carries the last data byte. A zero-length segment is one
       piece with both flags set and an empty mask.
   * - ``o_piece_data``
     - the 56 payload bytes of the flit, not rotated (payload byte ``b`` in
       bits ``8b+7:8b``), stable while any piece of that flit is presented
   * - ``o_piece_mask``
     - the payload bytes this piece carries
   * - ``o_piece_offset``
     - with ``o_piece_first``, the payload offset ``d`` of the segment's first
       data byte (header offset plus three). It is 0 when the header sits at
       offset 53, and 0 on a continuation piece.

A segment whose header sits at offset ``p`` has its first piece at payload
bytes ``p+3`` up to its last byte or to byte 55. If it straddles, its second
piece is the first item of the next accepted DATA flit and covers bytes 0 up
to ``length - (53 - p) - 1``, which is never more than ``p+2``. The segment
byte at payload position ``b`` is therefore byte ``(b - d) mod 56`` of the
segment in both pieces. A header at offset 53 gives a first piece with an
empty mask (first set, last clear unless the length is zero) and the data
follows from byte 0 of the next flit. No other piece comes between the two
pieces of a segment.

``o_piece_valid``, ``o_piece_hdr``, ``o_piece_first``, ``o_piece_last`` and
``o_piece_offset`` are flop outputs. ``o_piece_mask`` is decoded from the
registered start and stop of the piece by two thermometer codes, and
``o_piece_data`` is the held register.

Tunnel segments
~~~~~~~~~~~~~~~

A tunnel segment (channel 16 or 17) takes a walk cycle like any other item.
Its data is the tail of the header window (or payload bytes 3 to 14 when it
is the first item of its flit), with bytes past the length cleared, and data
byte 0 is in bits 7:0 of ``o_tun_seg_data``. The segment is handed over in
the walk cycle, not registered, so ``o_tun_seg_valid``, ``o_tun_seg_hdr`` and
``o_tun_seg_data`` are combinational from the walk position and the held
and waiting flits. ``bl_tunnel`` registers what it keeps. Because the piece
outputs are one cycle behind the walk, ``o_tun_seg_valid`` can be high in
the same cycle as ``o_piece_valid`` of the item walked before it. The two
go to different units and share no state.

Malformed headers
~~~~~~~~~~~~~~~~~

A header is malformed when its channel is 18 to 30 or a stream channel of
``NUM_CHANNELS`` or above, or when its length is over 56. A tunnel segment is
also malformed when its length is over 12 or it does not end in its flit. A
malformed header is found in the cycle it is walked, pulses
``o_proto_error``, and the rest of its flit is treated as padding. A flit
that starts with padding or a malformed header takes one walk cycle without a
piece.

Flit storage
------------

The receiver keeps 140 bytes of flit payload, and this is the least that
keeps up with one piece per cycle when the piece descriptors are registered.

.. list-table::
   :header-rows: 1

   * - register
     - bytes
     - written
     - holds
   * - beat-0 register
     - 28 and the flit header
     - every beat 0
     - the first half of the arriving flit
   * - flit register
     - 56
     - every beat 1
     - the flit being checked, then an accepted flit until it is walked
   * - held register
     - 56
     - when the walker takes a flit
     - the flit whose pieces are presented

The bound on the walker's backlog comes from the transmitter's piece rule.
The piece debt is raised by the piece count minus two for every DATA flit,
lowered by two for every flit slot without one, floored at zero, and never
exceeds one. A flit costs ``max(pieces, 1)`` walk cycles, at most three. Let
``U`` be the walk cycles still owed, the new flit included, in the cycle a
flit is checked. Then ``U`` is at most the debt after that flit plus two, by
induction over flits. When ``k`` slots (``2k`` cycles) separate two checked
flits and the older work is not finished, the debt after the newer flit is
at least the old debt minus ``2k`` plus its piece count, while the owed work
grows by its walk cycles less ``2k``. A zero-piece flit costs one cycle
instead of none, and that single cycle is covered because the old debt is at
most one. So ``U`` is at most three. A flit checked in cycle ``a`` is
walked in cycles ``a`` to ``a+2`` and presented in ``a+1`` to ``a+3``, and at
most one cycle of older work remains when it is checked, so it is taken into
the held register no later than the end of ``a+1``. That is the earliest edge
at which the next beat 1 can overwrite the flit register, and the held
register changes only when the walker takes the next flit, after the last
piece of the old one.

The storage cannot be smaller. With a debt of one and two-piece flits back
to back, each flit is walked in ``a+1`` and ``a+2`` after its check in ``a``.
In cycle ``a+1`` the last piece of the previous flit is presented from the
held register, the checked flit waits in the flit register, and the beat 0
of the following flit is already registered. Presenting pieces in the cycle
they are walked would save the 28-byte beat-0 register but needs a 448-bit
select in front of ``o_piece_data`` and puts the header shifter and mask
decode in the same cycle as the write in ``bl_rxbuf``.

The assertion ``a_queue_overflow`` checks in every simulation that no
accepted flit is overwritten in the flit register before the walker took it.

INIT and TIME
-------------

A good INIT flit pulses ``o_init_valid``. ``o_init_msg`` is mapped field by
field from the INIT byte layout, because ``init_msg_t`` and ``limits_t`` are
packed with a different bit order. The credit vector of the INIT flit
reaches the other units only through ``o_peer_credit``.

A good TIME flit pulses ``o_time_valid``. ``o_time_msg`` holds the frame
time (bytes 0 to 7), the transmit stamp (8 to 15), the measurement (16 to
23) and the measurement valid bit (byte 24 bit 0), all little-endian.
``o_time_capture`` is the value of ``i_time`` in the cycle beat 0 of that
flit was sampled. Both are registered together when the flit is found good
and hold until the next good TIME flit, because the time unit reads them
through its 19 steps. A TIME flit with a bad CRC produces no
``o_time_valid``.

The INIT fields are read from the flit register, which still holds the flit
in the cycle of its pulse because the next beat 1 cannot come before that
cycle. They are valid only in that cycle, and the consumers must sample them
with the pulse (``a_message_held``).

Flush
-----

``i_flush`` sets ``o_ack_seq`` to ``2^SEQ_WIDTH - 1``, clears the NAK state,
the straddle state, the waiting flit and the walk, and sets
``o_peer_credit`` to zero. A DATA flit in the check stage in the same cycle
is not accepted, and no item is walked in that cycle, so no piece follows
the flush. A piece presented in the flush cycle itself was walked before it,
and no tunnel segment is presented in the flush cycle.

Protocol error pulses
---------------------

An unknown flit kind, a malformed header in the held flit and a malformed
first header of the waiting flit can all be found in the same cycle.
``o_proto_error`` pulses once per event, and pulses that meet are delayed by
a cycle each through a backlog counter that saturates at three.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``a_one_check_result``
     - a checked flit is accepted, ahead, duplicate or bad, at most one
   * - ``a_pending_needs_event``
     - ``o_nak_pending`` rises only after a NAK event
   * - ``a_accept_rearms_nak``, ``a_error_raises_nak``
     - an in-order acceptance re-arms the NAK, and an error event while
       armed raises ``o_nak_pending``
   * - ``a_good_or_bad``
     - no flit is both good and bad
   * - ``a_message_held``
     - the flit register is not written in the cycle before an INIT or TIME
       pulse
   * - ``a_queue_overflow``
     - an accepted flit is always taken by the walker before the flit
       register is written again
   * - ``a_piece_data_stable``
     - ``o_piece_data`` does not change between two pieces of one flit
   * - ``a_first_before_last``
     - a segment starts with a first piece, and a piece without first
       continues an open segment
   * - ``a_continuation_is_last``
     - a continuation piece always ends its segment
   * - ``a_tunnel_whole``
     - a tunnel segment is never a continuation and ends in its flit
   * - ``a_walk_in_flit``
     - the walk position never passes offset 53

Verification
------------

Besides the top-level tests, the receiver runs in ``make unit-gbn`` against
``bl_flit_tx`` on both the forward and the return path, with random and
chosen CRC errors, lost NAKs, corrupted ACK-only flits, bursts of three-piece
flits and retrains. The testbench rebuilds every segment from the unrotated
piece data and ``o_piece_offset``, compares it with the granted one, and
checks the TIME fields against what was sent, with every assertion above on.
The transmitter document lists the phases. ``make unit-flit_rx_unpack``
drives the walk alone with random flits at the limit of the piece rule,
tunnel and stream headers at every offset and malformed headers (see the
verification document).

Area and timing
---------------

.. list-table:: Cell counts of ``bl_flit_rx``, full size
   :header-rows: 1

   * - version
     - flip-flops
     - Yosys generic cells (``make cells``)
     - ASAP7 cells, unit alone
   * - piece rotation, two-flit queue, piece register
     - 2,632
     - 11,245
     - 16,599
   * - held flit, unrotated pieces
     - 1,785
     - 8,400
     - 7,979
   * - one-hot header window, tunnel segments unregistered, no straddle
       header
     - 1,664
     - 10,678
     - 7,540

The ASAP7 figures of the last two rows come from ``make cells
MAP=asap7``, which maps the unit alone with the reference flow's abc script
and without ``ABC_AREA``. The first row comes from the flow's synthesis step.
Two runs of that mapping on RTL that differs by a few gates can differ by
about 100 cells, so only larger steps are meaningful. Mapped with the flow's
area script instead, the last two versions come to 9,054 and 8,544 cells. The generic count
rose with the one-hot window because Yosys's generic library has no AND-OR
cells.

The last version splits up as follows, from mappings of the unit with parts
removed.

.. list-table::
   :header-rows: 1

   * - block
     - ASAP7 cells
   * - CRC-32 tree over one beat with its seed select
     - 2,100
   * - flit storage (beat-0, flit and held registers)
     - 1,152
   * - peer credit counts (flip-flops, one AND-OR cell per bit, gates)
     - 580
   * - time registers
     - 130
   * - tunnel extraction (12 window bytes past the header, first-item bytes,
       clearing, output drivers)
     - 1,550
   * - header window and walk control
     - 1,470
   * - remaining check, pulse and message logic
     - 560

The unit stays near twice its budget of 4,200 cells. The CRC, the flit
storage and the credit counts alone come to about 3,800. The CRC tree has to
take 256 bits in every cycle because flits can arrive back to back, so a
128-bit tree cannot keep up. The parity equations hold 4,456 terms, which
would take 4,424 two-input XOR cells unshared, and the mapped tree needs less
than half of that. The flit storage is the least that
the piece rule allows (see Flit storage). The credit counts are stored only
here, and ``bl_sched`` reads them without a copy.

OpenSTA on the unit-alone netlist of the last version, with a 2.5 ns clock,
zero input and output delays, the slow corner and no placement, gives a
worst register-to-register arrival of 0.97 ns and 0.98 ns from the walk
position to ``o_tun_seg_data``, which leaves 1.5 ns for the tag match in
``bl_tunnel``. ``make synth`` and layout have not been run on this version.
