Interface specification
=======================

Blansko-D2D carries 16 AXI-Stream channels in each direction between two dies,
packed into 64-byte flits over a 256-bit PHY. Each die holds one instance,
``bl_d2d``, between its AXI-Stream fabric and its PHY. The two instances talk
only through the flits described here. This page gives everything that can be
seen at the ports and in the registers.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``NUM_CHANNELS``
     - 16
     - stream channels in each direction. Proofs use 2.
   * - ``SEQ_WIDTH``
     - 6
     - sequence number width used by the logic. The window is
       ``2^(SEQ_WIDTH-1)`` flits. The wire field is always 6 bits.
   * - ``RX_SLOTS``
     - 128
     - receive buffer slots.
   * - ``TUNNEL_EN``
     - 1
     - register tunnel built.
   * - ``TIME_EN``
     - 1
     - time transfer built.
   * - ``LP_EN``
     - 1
     - low-power idle built.

The shipped builds are the full build, each of the three options removed
alone, and all three removed. The port list is the same in every build.

Ports
-----

Everything is synchronous to the rising edge of ``i_clk`` (400 MHz).
``i_rst_n`` is a synchronous active-low reset of the whole instance.

.. list-table:: Clock, reset and status
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``o_link_state``
     - out
     - 3
     - link state (DOWN 0, TRAIN 1, INIT 2, ACTIVE 3, RETRAIN 4, LP 5)
   * - ``o_err_count``
     - out
     - 16
     - the CRC error counter (register ``CNT_CRC_ERROR``)
   * - ``o_replay_count``
     - out
     - 16
     - the replay counter (register ``CNT_REPLAY``)
   * - ``o_irq``
     - out
     - 1
     - level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero

.. list-table:: Stream ports, one per channel ``c``
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``i_s_axis_tvalid[c]``, ``o_s_axis_tready[c]``
     - in, out
     - 1
     - ingress handshake
   * - ``i_s_axis_tdata[c]``
     - in
     - 64
     - byte ``k`` in bits ``8k+7:8k``
   * - ``i_s_axis_tkeep[c]``
     - in
     - 8
     - bytes to carry. Any pattern is allowed, including all zero.
   * - ``i_s_axis_tlast[c]``
     - in
     - 1
     - last beat of a packet
   * - ``i_s_axis_tuser[c]``
     - in
     - 4
     - sampled on the first beat of a packet only
   * - ``o_m_axis_*[c]``, ``i_m_axis_tready[c]``
     - out, in
     - as above
     - egress port of channel ``c``

.. list-table:: PHY
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``o_phy_tx_valid``, ``o_phy_tx_data``
     - out
     - 1, 256
     - transmit beat. There is no ready. Byte ``k`` is bits ``8k+7:8k``.
       Valid falls within two cycles of a fall of ``i_phy_train_done``, and
       the PHY drops the beats of those cycles.
   * - ``i_phy_rx_valid``, ``i_phy_rx_data``
     - in
     - 1, 256
     - receive beat
   * - ``o_phy_train_req``, ``i_phy_train_done``
     - out, in
     - 1
     - training handshake. ``i_phy_train_done`` is high while the PHY is
       trained.
   * - ``o_phy_lp_req``, ``i_phy_lp_ack``
     - out, in
     - 1
     - low-power handshake. The PHY raises ``i_phy_lp_ack`` on both sides
       only in a cycle after one in which both sides requested, and only
       after it has delivered every beat driven before that cycle. It drops
       the acknowledge within one cycle of either request falling. No beats
       flow while ``i_phy_lp_ack`` is high.

.. list-table:: Registers, tunnel and time
   :header-rows: 1

   * - port group
     - protocol
     - notes
   * - ``i_apb_*``, ``o_apb_*``
     - APB4 completer, 12-bit address, 32-bit data
     - the register file below
   * - ``i_s_axil_*``, ``o_s_axil_*``
     - AXI4-Lite subordinate, 32-bit address and data
     - accesses sent to the far die
   * - ``o_m_axil_*``, ``i_m_axil_*``
     - AXI4-Lite manager, 32-bit address and data
     - the far die's accesses, issued locally
   * - ``i_time``
     - 64-bit counter
     - local time. It must advance by exactly one every cycle.
   * - ``i_frame_pulse``
     - pulse
     - local 10 ms frame pulse
   * - ``o_remote_frame_pulse``
     - pulse
     - the far die's frame pulse, reproduced locally at the programmed offset
   * - ``o_time_offset``
     - 64 bits, two's complement
     - far time minus local time, in cycles

Reset
-----

While ``i_rst_n`` is low, and in the cycle it is sampled low, every ready and
valid output is low: ``o_s_axis_tready``, ``o_m_axis_tvalid``,
``o_apb_pready``, all AXI4-Lite ready and valid outputs, ``o_phy_tx_valid``,
``o_phy_train_req`` and ``o_phy_lp_req``. One cycle with ``i_rst_n`` sampled
low is a full reset. The first cycle after reset may
carry a transfer on any port, and it is accepted or refused by the normal
rules. The PHY holds ``i_phy_train_done`` high on both sides only while both
sides request training, so a reset of either instance retrains both and the
beats in flight are lost. The link protocol relies on this: without it, a
stale INIT or DATA flit sent before the reset could complete the handshake of
the side that was not reset. A reset of one instance alone discards everything that instance holds
(buffered ingress data, unsent and unacknowledged flits, received segments,
tunnel accesses) and restarts its link fresh. The other instance sees a fresh
INIT and treats it as a peer reset (see Link states).

Stream channels
---------------

Each egress port delivers exactly the bytes its ingress port accepted, with
null bytes (TKEEP low) removed, in order, with the same packet boundaries and
the TUSER of each packet's first beat, which is repeated on every beat of
the packet. Every egress beat has TKEEP set from byte 0 upward with no gaps. A
beat carries fewer than 8 bytes only where a segment ends, so short beats can
also appear inside a packet after a hold-timer close. A packet whose beats are
all null arrives as one beat with TKEEP zero and TLAST. Egress beat boundaries need not match ingress beat
boundaries. A stalled egress port (TREADY low) stops only its own channel.

Ready egress ports share the RX buffer's four egress lanes in an order that
rotates over the ports, so no channel takes precedence by its number. A port
whose TREADY is high and whose next segment is stored in the RX buffer
delivers a beat within 128 cycles.

An ingress port drops ``o_s_axis_tready`` when its own 16-byte buffer
cannot take a full beat because words are still waiting for their bank
writes, or when its channel's share of the segment buffer (256 bytes) or its
descriptor queue (two closed segments) is full. Each port accepts one beat
per cycle when it has room.

Ingress data is cut into segments of up to 56 data bytes. A segment closes at
TLAST, when it reaches 56 bytes, or when the hold timer expires
(``HOLD_CYCLES`` cycles after its first byte was accepted, default 32). A
packet that ends with a null TLAST beat closes its open segment with eop, or,
when no segment is open, produces a zero-length segment with eop.

Flit format
-----------

A flit is two PHY beats on consecutive cycles, 64 bytes in all. When the
adapter has nothing to send it drives ``o_phy_tx_valid`` low between flits.
Beat 0 carries the 4-byte flit header in bytes 0 to 3 and payload bytes 0 to
27 in bytes 4 to 31. Beat 1 carries payload bytes 28 to 55 in bytes 0 to 27
and the CRC in bytes 28 to 31.

.. list-table:: Flit header (beat 0, bits 31:0)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 2:0
     - kind
     - DATA 1, ACK 2, TIME 3, INIT 4. Other codes are a protocol error.
   * - 8:3
     - seq
     - sequence number of a DATA flit, zero in other kinds
   * - 14:9
     - ack
     - last DATA sequence number received in order
   * - 15
     - nak
     - the sender asks for a replay from ack + 1
   * - 21:16
     - credit class
     - class whose count follows (0 to 33)
   * - 29:22
     - credit count
     - that class's cumulative freed count, modulo 256
   * - 31:30
     - reserved
     - zero

The CRC is CRC-32 with the IEEE 802.3 polynomial (0x04C11DB7), reflected, with
initial value 0xFFFFFFFF and a final XOR of 0xFFFFFFFF, computed over the 60
bytes of beat 0 bytes 0 to 31 followed by beat 1 bytes 0 to 27. The result is
placed least significant byte first in beat 1 bytes 28 to 31, as in the
Ethernet frame check sequence. A flit with a wrong CRC is dropped whole.

Every flit carries the sender's current ack, nak and one credit class, taken
fresh at transmission, replays included. The receiver takes the ack, nak and
credit fields from every flit with a good CRC, whatever its kind or sequence
number. A credit count only replaces the stored count of its class.

Flit kinds
~~~~~~~~~~

DATA flits carry segments and are the only sequenced and replayed kind.

ACK flits carry the full credit vector: payload byte ``n`` is the cumulative
freed count of class ``n`` for ``n`` from 0 to 33, and bytes 34 to 55 are
zero. An ACK flit is sent when the header fields have news (a new ack, a NAK,
a changed credit count) and no DATA flit is ready, and, while the link is
ACTIVE, ``ACK_REFRESH`` + 2 cycles after the previous ACK flit started
(``ACK_REFRESH`` default 256). In ACK and INIT flits the header's credit count
can be one cycle older than the vector byte of the same class, and the
receiver keeps the vector's.

INIT flits carry the link bring-up state:

.. list-table:: INIT payload
   :header-rows: 1

   * - bytes
     - field
   * - 0
     - bit 0 fresh, bit 1 seen, bit 2 tunnel built, bit 3 time built, bit 4
       low power built, bit 5 active (the sender is ACTIVE), bit 6 heard
       (the sender has received an INIT since it last trained), bit 7 zero
   * - 1
     - expected sequence number (next DATA seq the sender will accept)
   * - 2 to 9
     - reservation per channel, 4 bits each, channel 0 in byte 2 bits 3:0
   * - 10
     - pool size in slots
   * - 11
     - per-channel pool cap in slots
   * - 12
     - bits 3:0 tunnel request depth, bits 7:4 tunnel response depth
   * - 13 to 46
     - credit vector, class ``n`` in byte ``13 + n``
   * - 47 to 55
     - zero

TIME flits carry time transfer fields, all little-endian:

.. list-table:: TIME payload
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 7
     - local time of the frame pulse that triggered this flit
   * - 8 to 15
     - transmit stamp, the local time in the cycle beat 0 is on
       ``o_phy_tx_data``
   * - 16 to 23
     - the sender's latest one-way measurement (capture minus stamp) of the
       opposite direction, two's complement
   * - 24
     - bit 0: the measurement is valid
   * - 25 to 55
     - zero

Segments
--------

The payloads of consecutive DATA flits form one byte stream of segments. A
segment is a 3-byte header followed by 0 to 56 data bytes. Data may straddle
from one DATA flit into the next. A header never does: it starts only at
payload offsets 0 to 53, and when fewer than three bytes remain after a
segment they are padding. A header with channel 31 marks the rest of its flit
as padding. A DATA flit holds at most three pieces, where a piece is a whole
segment or the part of one that lies in that flit. Tunnel segments (channels
16 and 17) never straddle a flit boundary.

.. list-table:: Segment header, three bytes, bits 7:0 first
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 4:0
     - channel
     - 0 to 15 stream, 16 tunnel request, 17 tunnel response, 31 padding.
       Others are a protocol error.
   * - 10:5
     - length
     - data bytes, 0 to 56. Larger is a protocol error.
   * - 11
     - sop
     - first segment of a packet
   * - 12
     - eop
     - last segment of a packet
   * - 16:13
     - tuser
     - the packet's TUSER, valid with sop
   * - 17
     - pool
     - carried on shared-pool credit
   * - 23:18
     - reserved
     - zero

A protocol error (unknown flit kind, unknown channel, length over 56) makes
the receiver treat the rest of that flit as padding, count the error and
raise its interrupt cause. The flit is still acknowledged.

Piece rule
~~~~~~~~~~

The transmitter keeps a piece debt. Every DATA flit sent, replays included,
changes it by its piece count minus two, and every flit slot (two cycles)
without a DATA flit lowers it by two. The debt is floored at zero after every
slot, so a run of one-piece flits earns nothing for later. A new DATA flit that
would raise the debt above one is closed early with padding, and a replayed
flit that would do so waits for an empty slot. The receiver unpacks one piece
per cycle, so this keeps it from falling behind.

Credits
-------

A credit is one receive slot, and every segment costs one credit whatever its
length. There are 34 classes:

.. list-table::
   :header-rows: 1

   * - class
     - use
   * - 0 to 15
     - reserved credit of channel 0 to 15
   * - 16 to 31
     - shared-pool credit of channel 0 to 15
   * - 32
     - tunnel requests
   * - 33
     - tunnel responses

The receiver keeps a cumulative freed count per class, modulo 256, and
advertises its limits in INIT: a reservation per channel (``RESERVE[c]``,
default 4, 1 to 8), a pool of 128 minus the sum of reservations, a
per-channel pool cap (``POOL_CAP``, default 32) and the tunnel FIFO depths
(4 and 4). The sender spends a channel's reserved credit first and then pool
credit while both the pool and the channel's cap allow, and marks the
segment's pool bit. A segment uses the class it was sent on until its slot is
freed. A channel with no credit waits, which stops only that channel.

Each INIT carries the limit registers as they stand. A side takes its peer's
limits only from the INIT that completes a fresh exchange and keeps them until
the next fresh start. A change of ``RESERVE`` or ``POOL_CAP`` therefore takes
effect only after a link restart (``LINK_CTRL.RESTART``) or a reset of either
side. A change made while a fresh exchange is in progress may or may not be
taken in that exchange.

A segment that arrives with no free slot, or a segment without sop on a
channel that is not inside a packet, is dropped, counted (``CNT_SEG_DROP``),
raises its interrupt cause and has its credit returned at once.

Reliability
-----------

DATA flits carry sequence numbers modulo 64, and at most 32 flits are
unacknowledged. The receiver accepts a DATA flit with a good CRC only when its
seq equals the expected number. A bad CRC, or a good DATA flit ahead of the
expected number, sends one NAK (in the next flit of any kind) and no further
NAK until a flit is accepted in order. A duplicate is dropped and the ack is
sent again. On a NAK the transmitter replays from ack + 1, abandoning any
replay in progress. The replay timer (``REPLAY_TIMEOUT`` cycles, default 512)
restarts on ack progress and starts the same replay when it expires with
flits outstanding. After ``REPLAY_LIMIT`` (default 4) replays without ack
progress the link retrains.

Link states
-----------

After reset the adapter raises ``o_phy_train_req`` and waits for
``i_phy_train_done``. It then sends INIT flits every 64 cycles. A side is
fresh from reset, from ``LINK_CTRL.RESTART`` or from a peer reset until it
reaches ACTIVE, and resuming after that.

A side sets seen in its INITs once it has received an INIT that agrees with
its own state. Two INITs agree when both are fresh or both are resuming, and
also when one side is resuming and the other is fresh with seen set, because
that side completed the handshake only on the resuming side's view. The seen
flag is kept through a retrain. A side becomes ACTIVE when it receives an
agreeing INIT with seen set, and then sends one INIT with seen and active set.
An ACTIVE side that receives an agreeing INIT with seen set and active clear
answers with one more INIT, so a lost final INIT does no harm. INITs with
active set are never answered, so two ACTIVE sides do not keep answering each
other. Only a fresh INIT with seen clear, received by a resuming or ACTIVE
side, means that the peer was reset.

A side sets heard in its INITs once it has received an INIT since it last
finished training, and clears it whenever it leaves INIT, ACTIVE and LP. A
reset or ``LINK_CTRL.RESTART`` of either side drops its training request,
which retrains both sides (see Reset), so an INIT with heard set was sent
after its sender had taken an INIT of the other side's current epoch, while
the seen flag of an INIT without heard may still acknowledge the other side's
epoch before its reset or restart. A fresh side with seen clear therefore
agrees with an INIT with seen set only when heard is set too, and ignores it
otherwise, so it never completes on an INIT of the peer's previous epoch. Nor
does a fresh side take credit counts from any flit: it has sent no DATA since
its fresh start, so its counts stay at zero until it is resuming.

On a peer reset a side discards its replay buffer and received segments,
restarts sequence numbers and credit counts at zero, ends outstanding tunnel
accesses with SLVERR, counts the event, raises its interrupt cause and
continues as fresh. Both segment streams restart at a segment header. The
transmitter discards the rest of every packet it had started sending, and an
egress port in the middle of a packet finishes it with a TKEEP-zero TLAST
beat. The discard does not wait for the link, so an ingress port takes the
rest of a cut packet, and drops it, while the link is still down.

A retrain (``i_phy_train_done`` falls, the replay limit is reached, or
``LINK_CTRL.RETRAIN``) returns to TRAIN and then INIT as resuming, and loses
nothing: each side resumes sending from the peer's expected sequence number.
An INIT or DATA flit whose last beat arrives within two cycles before a
retrain cause may or may not take effect, and the exchange after the retrain
loses nothing either way.

Low-power idle (``LP_EN`` built and ``LP_CTRL.ENABLE`` set) is entered after
``LP_CTRL.DELAY`` cycles (default 256) in which the link was ACTIVE, every
flit was acknowledged and nothing was waiting to be sent. Data that waits for
credit counts as waiting. The adapter then raises ``o_phy_lp_req``, one cycle
after the delay ends. It drops the request and returns to ACTIVE when any of
those conditions stops holding, including received DATA, unsent ack or credit
news, ingress data, a tunnel access, a due TIME flit or a fall of
``i_phy_lp_ack``. Activity at the ports reaches the idle count one cycle
after the transfer, so the request can be high for one cycle right after an
ingress beat, a tunnel access or a frame pulse. Ingress keeps accepting
throughout. A write to
``LP_CTRL.DELAY`` applies from the next cycle in which the link is not idle,
so it does not shorten or lengthen an idle period already being counted.

Until the PHY acknowledges, the adapter keeps its ACK refresh running, so a
credit return lost just before the request still reaches a peer whose data
waits for it. The request is low in the first cycle of every 64 counted from
the first LP cycle and in the last four, and a flit may start only in those
last four cycles. A refresh sent there returns the side to ACTIVE. Once the
acknowledge has been seen the request stays high until a wake cause, and
nothing is sent. A wake cause in the cycle the acknowledge is first seen
drops the request in the next cycle, so LP can show for one cycle with the
request low.
``o_link_state`` and ``LINK_STATUS`` show LP only from the cycle after the
acknowledge is seen, and ACTIVE while the request waits. Because the PHY
delivers every beat in flight before it acknowledges, any ``LP_CTRL.DELAY``
is safe, including values below the PHY latency.

Register tunnel
---------------

Accesses on the AXI4-Lite subordinate port are carried to the far die as
request segments (channel 16) and issued there, in the same order, on its
AXI4-Lite manager port. The far side returns one response segment (channel 17)
per request, in request order, and the local side completes the accesses on B
and R in the order they were accepted.

Up to four accesses are outstanding. A read is outstanding from its AR
handshake, and a write from the handshake of its first half (AW or W), until
its B or R handshake. The AW and W handshakes of a write are independent, so
they can come in either order or in the same cycle. A write is accepted in
the cycle its second half is taken. The three ready outputs are decoded from
registers, so no input other than ``i_rst_n`` changes them within a cycle.

``o_s_axil_awready`` is low while a write address is held, ``o_s_axil_wready``
while write data is held, and ``o_s_axil_arready`` while an accepted read
waits to be queued. Otherwise all three are high while two or more accesses
are free. The missing half of a held write is always taken, because its
access is already counted. When exactly one access is free, it goes to a
write only if ``i_s_axil_awvalid`` and ``i_s_axil_wvalid`` were both high
and not taken in the previous cycle, and either ``i_s_axil_arvalid`` was not
or an accepted read still waits to be queued. Both halves of that write are
then taken together and ``o_s_axil_arready`` is low. In every other case the
last access is offered to a read, with ``o_s_axil_awready`` and
``o_s_axil_wready`` low. A read therefore never waits on W, and a manager may
hold the data of a write until a read issued after its address has returned.
All three are low when four accesses are outstanding, apart from the missing
half of a held write.

Accesses are queued, sent and completed in the order of acceptance, so a
read accepted between the two halves of a write goes ahead of that write. A
read and a write accepted in the same cycle are queued with the write first.
An accepted access is queued in the cycle after its acceptance, and one
cycle later for every cycle in which a response completes an access or an
older access is queued. Until then its ready outputs stay low.

Every access carries an 8-bit tag, taken from a counter that advances by one
for every queued access and is reset only by ``i_rst_n``. A response segment
is compared with the oldest access that was sent and has not ended. It
completes that access when both its tag and its write bit match. Any other
response segment is stale. It is dropped and counted (``CNT_TUNNEL_STALE``).

A request is sent when the DATA flit that carries it first starts on
``o_phy_tx_data``. Replays of that flit do not count. A DATA flit that carries
a request segment carries no other segment.

Each access has a timer, loaded with ``TUNNEL_TIMEOUT`` (default 4096) when
the access is queued. An access that has no response when its timer reaches
zero ends with SLVERR, and a read that ends this way returns zero. It is
counted (``CNT_TUNNEL_TIMEOUT``) and sets IRQ_STATUS bit 7. A request that
had not yet been sent is withdrawn and never reaches the far die, also when
the transmitter had already taken it. The request credit it held is spent by
the next request. Because accesses end in order, an access whose timer
expires while an older one is still waiting ends right after the older one.
With an unchanged ``TUNNEL_TIMEOUT`` this never happens. A value of zero ends
every access one cycle after it is queued. A late response to an access that
timed out is stale. A response that arrives in the cycle its access expires
completes the access normally. A request whose DATA flit starts in the cycle
its timer expires counts as sent, so its access still ends with SLVERR and
its response is stale.

While the link is not ACTIVE, queued accesses wait and their timers run. An
access that is outstanding across a retrain completes normally if its response
arrives before its timer expires. A request that was not sent before the link
left ACTIVE waits, and is sent after the link is ACTIVE again only if its
access has not ended.

When the peer is lost (a peer reset or a link restart) every outstanding
access that was queued before that cycle ends with SLVERR, without counting a
timeout. Accesses queued later are sent once the link is ACTIVE again. On the
far side the requests waiting in the receive queue are dropped. An access
already raised on the manager port completes there, and its response is
discarded together with every response that had not been sent, so no response
of an old access can answer a new one.

When the peer advertises no tunnel in its INIT (``LINK_STATUS`` bit 4 clear
after the link has been ACTIVE) or the tunnel is not built, every access ends
with SLVERR, reads return zero, nothing is sent, and the manager port stays
idle. Before the first ACTIVE state the peer options are unknown, so accesses
wait.

On the manager port a write raises AWVALID and WVALID in the same cycle, and
the next request is raised in the cycle after the last handshake of the
previous one, without waiting for its response. Up to four issued accesses
wait for responses. ``o_m_axil_bready`` and ``o_m_axil_rready`` are high
whenever the instance is out of reset and the tunnel is built. The far subordinate may complete a read
before an earlier write, and the responses are still returned in issue order.

Tunnel credits follow the rules of `Credits`_. The request receive queue and
the response receive side each advertise a depth of four. The class 32 count
advances when a request leaves the receive queue for the manager port. The
class 33 count advances for every response segment received, because a
response is consumed in the cycle it arrives. Both counts restart at zero when
the peer is lost.

Tunnel segments carry sop and eop set, tuser and pool zero. Multi-byte fields
are little-endian, so byte 2 of a request holds address bits 7:0.

.. list-table:: Request segment (channel 16)
   :header-rows: 1

   * - byte
     - bits
     - field
   * - 0
     - 7:0
     - tag
   * - 1
     - 0
     - write (1) or read (0)
   * - 1
     - 3:1
     - AxPROT
   * - 1
     - 7:4
     - WSTRB, zero for a read
   * - 2 to 5
     - 31:0
     - AWADDR or ARADDR
   * - 6 to 9
     - 31:0
     - WDATA, present only in a write

A read request is 6 bytes long and a write request 10 bytes.

.. list-table:: Response segment (channel 17)
   :header-rows: 1

   * - byte
     - bits
     - field
   * - 0
     - 7:0
     - tag of the request
   * - 1
     - 1:0
     - BRESP or RRESP
   * - 1
     - 2
     - write (1) or read (0), copied from the request
   * - 1
     - 7:3
     - zero
   * - 2 to 5
     - 31:0
     - RDATA, present only for a read

A write response is 2 bytes long and a read response 6 bytes. The far side
copies the response code and read data from its manager port unchanged. The
receivers do not check segment lengths, and bytes beyond the length read as
zero.

Time transfer
-------------

After each ``i_frame_pulse`` the adapter sends a TIME flit that carries the
local time of that pulse (the frame time). A die's own one-way measurement
``m_in`` is the capture time of a good TIME flit (the local time when its
beat 0 was sampled) minus the transmit stamp in that flit. The flit also
carries the far die's latest measurement ``m_out`` of the opposite direction.
Each good TIME flit whose ``m_out`` is valid updates the offset and the link
delay, in 64-bit two's complement arithmetic:

.. code-block:: text

   o_time_offset = (m_out - m_in + ASYM_CORRECTION) >> 1  (arithmetic shift)
   LINK_DELAY    = bits 31:0 of ((m_in + m_out) >> 1)

``ASYM_CORRECTION`` (sign-extended) must be programmed on each die to the
one-way delay into that die minus the one-way delay out of it, in cycles. It
stays zero on a symmetric link. With 8 cycles from A to B and 16 from B to A,
A is programmed to 8 and B to -8. Both offsets are then exact, and
``LINK_DELAY`` reads 12 on both dies.

``o_remote_frame_pulse`` is high for one cycle at every local time
``F - o_time_offset + PULSE_OFFSET + k x FRAME_PERIOD`` (k = 0, 1, 2 ...),
where ``F`` is the frame time of the latest good TIME flit and
``PULSE_OFFSET`` is sign-extended. A write to ``PULSE_OFFSET`` applies from
the next good TIME flit. A write to ``FRAME_PERIOD`` keeps the pending target
and spaces the later ones by the new period. Targets earlier than the capture time of
that flit plus 17 are skipped, and until then the targets of the previous
flit are kept. No pulse is raised before the first offset is known. A series
whose first target lies 2^33 cycles or more from the local time is ignored.
``FRAME_PERIOD`` must be at least 2. A good TIME flit that arrives within 19
cycles of the previous one replaces it before the previous one has updated
every output, so far frame pulses should be at least 19 cycles apart. A good
INIT flit within those 19 cycles ends the updates of the TIME flit in the
same way. Neither a TIME flit cut short like this nor the next good TIME flit
is checked for a drop.

A TIME flit with a bad CRC is dropped. A good TIME flit whose frame time is
more than 1.5 x ``FRAME_PERIOD`` after that of the previous good TIME flit,
with the link ACTIVE in between, increments ``CNT_TIME_DROPPED`` by one,
however many flits were lost. With no time transfer built both outputs,
``LINK_DELAY`` and ``CNT_TIME_DROPPED`` are zero and no TIME flit is sent.

Register map
------------

Registers are 32 bits at word addresses. An access to an undefined address
completes with PSLVERR, and a write there changes nothing. ``o_apb_pready``
may hold an access for wait states. Fields not listed read as zero.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x424C4432
     - identification
   * - 0x004
     - BUILD
     - RO
     - build
     - 4:0 NUM_CHANNELS, 8 TUNNEL_EN, 9 TIME_EN, 10 LP_EN, 15:12 SEQ_WIDTH
   * - 0x008
     - LINK_CTRL
     - WO
     - 0
     - 0 RETRAIN, 1 RESTART (write 1 to request; reads zero). A retrain
       cause in the same cycle as a restart, such as a write of both bits, is
       not counted.
   * - 0x00C
     - LINK_STATUS
     - RO
     - 0
     - 2:0 state, 4 peer TUNNEL, 5 peer TIME, 6 peer LP
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - 0 CRC error, 1 sequence error, 2 protocol error, 3 segment drop,
       4 replay, 5 retrain, 6 peer reset, 7 tunnel timeout, 8 admission
       refused
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x018
     - RATE_SUM
     - RO
     - 0
     - 16:0 sum of RATE registers
   * - 0x020
     - HOLD_CYCLES
     - RW
     - 32
     - 7:0 hold timer in cycles, 1 to 255. A write of 0 is refused with
       PSLVERR. A new value applies to segments opened after the write,
       except that 1 ends the hold time of every open segment at once.
   * - 0x024
     - REPLAY_TIMEOUT
     - RW
     - 512
     - 15:0 cycles
   * - 0x028
     - REPLAY_LIMIT
     - RW
     - 4
     - 3:0 replays without progress before a retrain
   * - 0x02C
     - ACK_REFRESH
     - RW
     - 256
     - 15:0 ACK refresh in cycles (see Flit kinds)
   * - 0x030
     - POOL_CAP
     - RW
     - 32
     - 7:0 per-channel pool cap advertised to the peer
   * - 0x034
     - LP_CTRL
     - RW
     - 0x01000000
     - 0 ENABLE, 31:16 DELAY in cycles (default 256)
   * - 0x038
     - TUNNEL_TIMEOUT
     - RW
     - 4096
     - 15:0 cycles
   * - 0x040
     - FRAME_PERIOD
     - RW
     - 4000000
     - 31:0 cycles
   * - 0x044
     - PULSE_OFFSET
     - RW
     - 0
     - 31:0 cycles, two's complement. Every target is pulsed when the
       offset lies between 0 and ``FRAME_PERIOD``, which reaches every
       phase, and ``FRAME_PERIOD`` is longer than the time from a far frame
       pulse to the capture of its TIME flit plus 17 cycles.
   * - 0x048
     - ASYM_CORRECTION
     - RW
     - 0
     - 31:0 cycles, two's complement
   * - 0x080 + 4c
     - RATE[c]
     - RW
     - 0
     - 12:0 bytes per 256 cycles. A write that would take RATE_SUM past
       5734 is refused with PSLVERR, leaves the register unchanged and sets
       IRQ_STATUS bit 8.
   * - 0x0C0 + 4c
     - RESERVE[c]
     - RW
     - 4
     - 3:0 receive slots reserved for channel ``c``, 1 to 8. Other values are
       refused with PSLVERR.
   * - 0x100
     - CNT_CRC_ERROR
     - RO, write clears
     - 0
     - 15:0 saturating count
   * - 0x104
     - CNT_SEQ_ERROR
     - RO, write clears
     - 0
     - 15:0
   * - 0x108
     - CNT_DUP_FLIT
     - RO, write clears
     - 0
     - 15:0
   * - 0x10C
     - CNT_PROTO_ERROR
     - RO, write clears
     - 0
     - 15:0
   * - 0x110
     - CNT_SEG_DROP
     - RO, write clears
     - 0
     - 15:0
   * - 0x114
     - CNT_REPLAY
     - RO, write clears
     - 0
     - 15:0
   * - 0x118
     - CNT_RETRAIN
     - RO, write clears
     - 0
     - 15:0
   * - 0x11C
     - CNT_PEER_RESET
     - RO, write clears
     - 0
     - 15:0
   * - 0x120
     - CNT_TUNNEL_TIMEOUT
     - RO, write clears
     - 0
     - 15:0
   * - 0x124
     - CNT_TUNNEL_STALE
     - RO, write clears
     - 0
     - 15:0
   * - 0x128
     - CNT_TIME_DROPPED
     - RO, write clears
     - 0
     - 15:0
   * - 0x140
     - TIME_OFFSET_LO
     - RO
     - 0
     - bits 31:0 of ``o_time_offset``
   * - 0x144
     - TIME_OFFSET_HI
     - RO
     - 0
     - bits 63:32 of ``o_time_offset``
   * - 0x148
     - LINK_DELAY
     - RO
     - 0
     - one-way link delay in cycles

Rate scheduling
~~~~~~~~~~~~~~~

``RATE[c]`` is counted in wire bytes, a segment's data bytes plus its 3-byte
header, per period of 256 cycles. The scheduler keeps a deficit per channel
and refills it once per period: the deficit becomes ``RATE`` plus the old
deficit, with the old deficit counted as at most 59. Each channel is refilled
in its own 16-cycle slot of the period. A stream channel is eligible when it has
a closed segment waiting and a credit for it (see Credits). Each grant is
picked in two classes, each round-robin from the last channel served in that
class:

#. The eligible channels with a nonzero ``RATE`` and a positive deficit. The
   grant is charged the segment's wire bytes, so a deficit never falls below
   -58.
#. Only when the first class has no eligible channel, every eligible channel,
   rate zero included, without a charge.

A channel with ``RATE`` zero is therefore served only when no eligible
channel with a nonzero ``RATE`` has a positive deficit, and it then shares
the spare capacity round-robin with the others. The deficit is kept while a
channel is not eligible, so a backlogged channel's share does not depend on
how many segments it has queued.

The guarantee is stated over whole periods. A channel that stays eligible
for ``n`` consecutive periods (``n`` of 2 or more, 256 x ``n`` cycles from
any cycle) is granted at least (``n`` - 1) x ``RATE`` - 117 wire bytes in
them. The 117 bytes are one segment that the channel may have drawn ahead of
the window (58) and one segment's worth of deficit that it may still hold at
its end (59). The bound holds while the first class fits the link: the link
stays ACTIVE without replays, and the DATA flits are filled with segments, as
they are when segments carry 25 data bytes or more on average. The link then
carries about 6,700 wire bytes per period, against at most 5,734 of rates, so
the first class is served in full and the rest of the link goes to the second
class. When many channels that have stored a full deficit become eligible
together, the first class can exceed the link for a few periods, and the
bound holds for windows that start after that.

A ``RATE`` write that is accepted takes effect at the channel's next refill,
at most one period and 12 cycles after the write, and that refill counts the
old deficit as at most 59 as usual. A channel whose ``RATE`` is written to
zero leaves the first class at once and keeps its deficit, which it can use
again as soon as its ``RATE`` is written to a nonzero value. A peer reset or a
link restart clears every deficit.

Tunnel segments go first, at most one per DATA flit.

When requests meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - APB write to a register in the cycle a hardware event updates it
       (counter increment, IRQ_STATUS set)
     - a counter write clears it and the event of that cycle is lost. An
       IRQ_STATUS bit being set and cleared in one cycle stays set.
   * - two RATE writes
     - APB is one access at a time, so they are checked in order against the
       sum that includes the first
   * - ingress beats on many ports in one cycle
     - all are accepted if their channels have room. The order between
       channels is free.
   * - segments of different channels
     - their order on the wire and at egress is free. Within a channel order
       is kept.
   * - tunnel access and a link retrain
     - the access completes normally if the link returns within the timeout.
       Otherwise it ends with SLVERR, and its request is never sent unless
       it was sent before the link left ACTIVE.
   * - AW and W of one write on the subordinate port
     - each is taken on its own handshake, and the write is accepted with
       the second
   * - AW valid without W, and AR, on the subordinate port
     - the read is accepted and completes, and the write waits for its data
   * - AR and a write accepted in the same cycle
     - the write is queued first
   * - AR and a write, with room for one more access
     - the read is accepted and the write waits, unless AW and W were both
       left waiting in the previous cycle and either AR was not or an
       accepted read still waits to be queued. The write then takes the
       access with both halves in one cycle.
   * - a request's DATA flit and the expiry of its timer in the same cycle
     - the request counts as sent, the access ends with SLVERR and its
       response is stale

Performance
-----------

.. list-table::
   :header-rows: 1

   * - figure
     - requirement
   * - payload efficiency at saturation, random packet lengths 16 to 1,024
       bytes, random TKEEP on the last beat
     - at least 90% of the DATA flit payload area
   * - latency from ingress acceptance to egress presentation of a beat's last
       byte at 70% load, 16 sample-paced channels, PHY latency excluded
     - at most 80 cycles
   * - recovered frame pulse
     - within one cycle of the programmed offset

The measured figures are in the README with the make target that measured
them.
