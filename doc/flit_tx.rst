Flit transmitter
================

``bl_flit_tx`` turns granted segments into DATA flits and adds the INIT and
ACK flits of the link. It plans where every segment goes in the payload byte
stream, reads stream segment data from the segment buffer, assembles each flit
in a small ring of flit buffers, writes every new DATA flit to the replay
store and sends the two beats with the CRC computed across them.

.. list-table:: Submodules
   :header-rows: 1

   * - module
     - contents
   * - ``bl_flit_tx_plan``
     - grant acceptance, payload planning, read-window pushes, flit buffer
       state and byte counts
   * - ``bl_flit_tx_asm``
     - the assembly ring, the write lanes and the half-flit read port with
       padding
   * - ``bl_flit_tx_credit``
     - choice of the credit class carried in each header, credit news
   * - ``bl_flit_tx_crc``
     - the CRC over the two beats
   * - ``bl_flit_tx_replay``
     - sequence numbers, the acknowledgment window and the replay store
   * - ``bl_flit_tx``
     - slot choice, headers, INIT and ACK payloads, piece debt, PHY register

Pipeline
--------

A grant is accepted in cycle G. A stream segment is pushed into the read window
in the same cycle, so ``o_rd_push`` and its fields are combinational from the
grant and ``o_grant_ready`` depends on ``i_rd_push_ready`` and on the granted
header. A returned word is written into the ring at the end of the cycle in
which ``i_rd_valid`` is high. The flit buffer becomes ready when its last
planned byte has landed, the flit is chosen in the next cycle and beat 0 is on
``o_phy_tx_data`` one cycle later. Beat 1 always follows on the next cycle.

.. list-table:: Cycle counts
   :header-rows: 1

   * - step
     - cycles
   * - grant accepted to read push
     - 0
   * - last word returned to flit chosen
     - 1
   * - flit chosen to beat 0 on the PHY port
     - 1
   * - grant to beat 0, segment-buffer data two cycles after the push and all
       words of the flit returned within one more cycle
     - 5

Tunnel segments carry their data in the grant and need no read. A flit of
tunnel segments alone, with nothing queued ahead of it, is closed in the cycle
after its last grant and its beat 0 is on the port two cycles later.

Flit choice
-----------

A flit slot starts in any cycle that is not a beat 1 while ``i_tx_enable`` is
high. The first of these that applies is sent:

#. INIT, once for every ``i_init_req`` pulse, answered by an ``o_init_sent``
   pulse in the cycle its beat 0 is on the port.
#. DATA, when the oldest flit buffer is complete, ``i_link_state`` is ACTIVE
   and fewer than ``2^(SEQ_WIDTH-1)`` DATA flits are unacknowledged.
#. ACK, while ACTIVE, when the header has news or the refresh period has
   passed.

Header news is an ack that changed since the last header (``i_rx_ack_seq``),
a pending NAK, an ``i_rx_ack_resend`` pulse not yet answered by a flit, or a
local credit count that differs from the count last sent for its class. The
refresh counter runs while ACTIVE and requests an ACK flit once it reaches
``i_ack_refresh`` cycles since the last ACK flit.

Every header takes ack, nak and the credit field in the cycle before beat 0.
``o_rx_nak_sent`` pulses in the cycle the beat 0 of a flit with nak set is on
the port. The credit class is the next class after the one sent last whose
count differs from the value last sent for it, or the next class in order when
none differs. An ACK or INIT flit marks the whole vector as sent.

.. list-table:: Control payloads
   :header-rows: 1

   * - kind
     - payload
   * - ACK
     - byte ``n`` is ``i_local_credit[n]`` for ``n`` from 0 to 33, the rest zero
   * - INIT
     - byte 0 holds ``i_init_fresh``, ``i_init_seen`` and the tunnel, time and
       low-power bits of ``i_local_limits`` in bits 0 to 4, byte 1 is
       ``i_rx_ack_seq + 1`` modulo ``2^SEQ_WIDTH``, bytes 2 to 12 are the
       reservations, pool, pool cap and tunnel depths, bytes 13 to 46 the credit
       vector, the rest zero

Payload bytes 0 to 27 of an ACK or INIT flit are taken in the cycle before
beat 0 and bytes 28 to 55 in the cycle before beat 1.

Planning
--------

The planner keeps one open flit with its fill offset, piece count and a flag
for a tunnel segment. A granted segment joins the open flit, or opens the next
flit buffer at offset 0, when all of these hold:

* the flit has fewer than three pieces, and the piece debt ahead of it plus its
  pieces is at most two,
* a tunnel segment fits whole (header and data end at or below offset 56) and
  the flit holds no tunnel segment yet,
* a stream segment that runs past offset 56 finds the next flit buffer free.

The header is placed at the fill offset. Data past offset 56 continues at
offset 0 of the next flit buffer, which opens with one piece. A flit is closed:

* full, when its data reaches offset 54 or more (the remaining bytes are zero),
* with padding, when a further piece would break the piece or debt rule, when a
  waiting grant cannot join it, or when it is the oldest flit buffer and no
  grant joins it in that cycle.

Padding is a header byte with channel 31 at the close offset followed by zero
bytes. The padding header is not a piece. The last rule keeps a partly filled
flit from waiting for grants once nothing is queued ahead of it.

The debt ahead of the open flit is the transmitter's current debt carried
through every closed flit that has not been sent, as if they went back to back.
Empty slots only lower the debt, so a planned flit never raises it above one
when it is sent.

``o_grant_tunnel_ok`` is high unless the open flit already holds a tunnel
segment. Grants with ``i_grant_discard`` are pushed as discard reads and are
never placed. Zero-length segments need no read.

Assembly ring
-------------

The ring holds four flit buffers of 56 bytes, kept as 28 slots of 8 bytes.
Because 56 is a multiple of 8, slot boundaries line up with flit boundaries and
a payload offset maps to slot ``buffer * 7 + offset / 8``. Every ring byte has
its own ``bl_clock_gate`` and six write sources: the four read lanes and two
for the header lane.

The read tag of a segment is its flit buffer in bits 7:6 and the payload
offset of its first data byte (3 to 56) in bits 5:0. A returned word of index
``k`` starts at offset ``tag[5:0] + 8k``. It is rotated once by that offset
modulo 8 and written into two consecutive slots under a byte mask taken from
``i_rd_bytes``, so the upper part can fall into the next flit buffer. The
header lane writes the 3 header bytes, and the data of a tunnel segment, over
at most three slots.

A flit buffer is free again in the cycle its beat 1 is read, and the planner
can place a segment in it in that cycle. Each flit buffer counts the data bytes
still to come. The planner adds the
bytes it places in a buffer and every returned word subtracts the bytes it
wrote there. A closed buffer with a zero count is complete.

The half-flit read port returns payload bytes 0 to 27 or 28 to 55 of one
buffer. Bytes at or above the close offset read as zero, and the byte at the
close offset reads as the padding header when the flit was padded.

CRC
---

Two ``bl_crc32`` instances compute the CRC. The first covers beat 0 from the
initial value 0xFFFFFFFF in the cycle before beat 0 is on the port, and its
result is registered. The second continues from that register over beat 1
bytes 0 to 27 in the cycle before beat 1, and its inverted result goes into
beat 1 bytes 28 to 31.

Sequence numbers and piece debt
-------------------------------

DATA flits are numbered from zero modulo ``2^SEQ_WIDTH``, and the wire field
carries the number with the upper bits zero. An ack on ``i_peer_ack_valid`` is
taken only when it lies inside the outstanding window, and it is cumulative.

The piece debt rises by the piece count minus two for every DATA flit sent,
falls by two for every other flit and by one for every cycle without a beat,
floored at zero. A cycle without a beat is half an empty slot, so this matches
the slot rule when flits are not aligned to even cycles.

Replay store
------------

Every new DATA flit is written to the 64 x 256 ``bl_ram_1rw`` as two rows, one
in each beat cycle. Row ``2i`` and ``2i + 1`` belong to sequence number ``i``
modulo ``2^(SEQ_WIDTH-1)``.

.. list-table:: Replay rows
   :header-rows: 1

   * - row
     - bits
     - field
   * - even
     - 223:0
     - payload bytes 0 to 27
   * - even
     - 226:224
     - kind (DATA)
   * - even
     - 232:227
     - seq as on the wire
   * - even
     - 234:233
     - piece count
   * - odd
     - 223:0
     - payload bytes 28 to 55

Unused bits are written as zero.

Flush and idle
--------------

``i_flush`` empties the planner and the ring, sets the next sequence number to
zero with nothing outstanding, clears the piece debt and the credit-news state.
A flit whose beat 0 is already on the port still sends its beat 1 unchanged.
Reads pushed before the flush may still return words. They are dropped until
``i_rd_idle`` has been high for four cycles. Grants to be placed wait for
that, while discard grants are taken at once.

``o_tx_idle`` is high when no DATA flit is unacknowledged, no flit buffer is in
use, the read window is idle, no INIT is pending, no beat 1 is due and the
header has no news.

Not built yet
-------------

The go-back-N replay is not built. ``o_replay`` and ``o_replay_limit`` are held
low, and ``i_peer_nak``, ``i_replay_timeout`` and ``i_replay_limit`` are not
used. The replay store is written but never read. On ``i_resume`` the
outstanding flits are taken as delivered only when ``i_resume_seq`` equals the
next new sequence number. Any other resume is ignored, so flits lost in a
retrain are not resent.

TIME flits are not built. ``o_time_sent`` is low, ``o_time_stamp`` is zero and
``i_time``, ``i_time_req`` and ``i_time_msg`` are not used.

Known limits
------------

A stream segment of 56 bytes is seven words, and the read window serves one
word per entry in a cycle. Against a behavioural model of that window the unit
fills 63% to 67% of the flit slots at saturation, because each segment holds
its flit buffers for the seven read cycles. When the segment buffer returns up
to four words of one entry in a cycle (its words lie in four different banks),
98% of the slots carry DATA with the first word three cycles after the push,
and 99% with it two cycles after the push. In every case the payload of the
DATA flits is about 93.5% segment data with random packets of 16 to 1,024
bytes.

Yosys maps the unit to about 26,500 ASAP7 cells (replay store macro excluded).
The assembly ring with its write network takes about 16,300 of them, the two
CRC instances about 4,400 and the credit field about 1,900. This is well above
the share of the adapter budget planned for the unit.
