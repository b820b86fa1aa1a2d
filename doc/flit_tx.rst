Flit transmitter
================

``bl_flit_tx`` turns granted segments into DATA flits and adds the INIT, ACK
and TIME flits of the link. It plans where every segment goes in the payload
byte stream, reads stream segment data from the segment buffer, assembles each
flit in a buffer of three flits, writes every new DATA flit to the replay store
and sends the two beats with the CRC computed across them. It holds the
transmit side of go-back-N and replays unacknowledged flits from the replay
store.

.. list-table:: Submodules
   :header-rows: 1

   * - module
     - contents
   * - ``bl_flit_tx_plan``
     - grant acceptance, payload planning, read-window pushes, flit buffer
       state and word counts
   * - ``bl_flit_tx_asm``
     - the assembly buffer, its write lanes and header lane, and the beat read
       port with padding
   * - ``bl_flit_tx_credit``
     - the credit class offered in each header, credit news
   * - ``bl_flit_tx_crc``
     - the CRC over the two beats
   * - ``bl_flit_tx_replay``
     - sequence numbers, the acknowledgment window, the replay store and its
       port schedule, the replay pointer, timer and limit
   * - ``bl_flit_tx``
     - slot choice, headers, INIT, ACK and TIME payloads, piece debt, PHY
       register

Pipeline
--------

A grant is accepted in cycle G. A stream segment is pushed into the read window
in the same cycle, so ``o_rd_push`` and its fields are combinational from the
grant and ``o_grant_ready`` depends on ``i_rd_push_ready`` and on the granted
header. The segment header is written into the assembly buffer at the end of
cycle G, and a returned word at the end of the cycle in which ``i_rd_valid`` is
high, which is G + 2 at the earliest. A flit buffer is complete in the cycle
after its last word landed, the flit can start in that cycle and beat 0 is on
``o_phy_tx_data`` one cycle later. Beat 1 always follows on the next cycle.

.. list-table:: Cycle counts
   :header-rows: 1

   * - step
     - cycles
   * - grant accepted to read push
     - 0
   * - last word returned to flit start
     - 1
   * - flit start to beat 0 on the PHY port
     - 1
   * - grant to beat 0, all words of the flit returned two cycles after the
       push
     - 4

Tunnel segments carry their data in the grant and need no read.

Flit choice
-----------

A flit slot starts in any cycle that is not a beat 1 while ``i_tx_enable`` is
high. The first of these that applies is chosen:

#. INIT, once for every ``i_init_req`` pulse, answered by an ``o_init_sent``
   pulse in the cycle its beat 0 is on the port.
#. TIME, while ACTIVE, when ``i_time_req`` has waited 32 flit slots.
#. A replayed DATA flit, while ACTIVE, when its even row has been read and the
   piece debt allows it.
#. A new DATA flit, while ACTIVE with no replay pending, when the oldest flit
   buffer is complete, fewer than ``2^(SEQ_WIDTH-1)`` DATA flits are
   unacknowledged and the piece debt allows it.
#. TIME, while ACTIVE, when ``i_time_req`` is high.
#. ACK, while ACTIVE, when the header has news or the refresh period has
   passed.

Neither kind of DATA flit starts in the cycle of ``i_resume``, because the
resume moves the replay pointer in that cycle.

The chosen flit starts only while ``i_phy_trained`` is high. ``bl_d2d``
connects it to ``i_phy_train_done`` without a register and masks
``o_phy_tx_valid`` with the copy registered one cycle earlier, so beat 0 of
every flit that starts reaches the port. In the cycle in which the PHY drops
training nothing starts and nothing is counted. No sequence number or replay
store row is taken, no ``o_tun_req_sent``, ``o_init_sent``, ``o_time_sent``
or ``o_rx_nak_sent`` pulse follows, and the ack, header news, refresh
counter, piece debt and replay pointer keep their values. A chosen INIT or
TIME flit stays pending. A flit that started one cycle earlier has its beat 0
on the port and counts as sent, although its beat 1 is masked.

Header news is an ack that changed since the last header (``i_rx_ack_seq``),
a pending NAK, an ``i_rx_ack_resend`` pulse not yet answered by a flit, or a
local credit count that has changed since a flit last carried its class. The
refresh counter runs while ACTIVE and requests an ACK flit once it reaches
``i_ack_refresh`` cycles since the last ACK flit.

Every header takes ack, nak and the credit field in the cycle before beat 0.
``o_rx_nak_sent`` pulses in the cycle the beat 0 of a flit with nak set is on
the port. A replayed flit gets a fresh header like any other, so only its
kind, seq and payload come from the replay store. The credit class is the class
on offer (see Credit field). An ACK or INIT flit marks the whole vector as
sent.

.. list-table:: Control payloads
   :header-rows: 1

   * - kind
     - payload
   * - ACK
     - byte ``n`` is ``i_local_credit[n]`` for ``n`` from 0 to 33, the rest zero
   * - INIT
     - byte 0 holds ``i_init_fresh``, ``i_init_seen`` and the tunnel, time and
       low-power bits of ``i_local_limits`` in bits 0 to 4, the ACTIVE state in
       bit 5 and ``i_init_heard`` in bit 6, byte 1 is
       ``i_rx_ack_seq + 1`` modulo ``2^SEQ_WIDTH``, bytes 2 to 12 are the
       reservations, pool, pool cap and tunnel depths, bytes 13 to 46 the credit
       vector, the rest zero
   * - TIME
     - bytes 0 to 7 ``i_time_msg.frame_time``, bytes 8 to 15 the transmit
       stamp, bytes 16 to 23 ``i_time_msg.measure``, byte 24 bit 0
       ``i_time_msg.measure_valid``, the rest zero

Payload bytes 0 to 27 of an ACK or INIT flit are taken in the cycle before
beat 0 and bytes 28 to 55 in the cycle before beat 1.

Planning
--------

The planner keeps one open flit with its fill offset, piece count and a flag
for a tunnel segment. A granted segment joins the open flit, or opens the next
flit buffer at offset 0, when all of these hold:

* the flit has fewer than three pieces, and the piece debt ahead of it plus its
  pieces is at most two,
* a tunnel segment opens a flit of its own at offset 0,
* a stream segment that runs past offset 56 finds the next flit buffer free.

The header is placed at the fill offset. Data past offset 56 continues at
offset 0 of the next flit buffer, which opens with one piece. A flit is closed:

* full, when its data reaches offset 54 or more (the remaining bytes are zero),
* right after a tunnel request, so a request flit holds nothing else,
* with padding, when a further piece would break the piece or debt rule, when a
  waiting grant cannot join it (a waiting tunnel segment always closes an open
  flit), or when it is the oldest flit buffer and no grant joins it in that
  cycle.

Padding is a header byte with channel 31 at the close offset followed by zero
bytes. The padding header is not a piece. The last rule keeps a partly filled
flit from waiting for grants once nothing is queued ahead of it. A flit is
padded when its close offset is 53 or less.

The debt ahead of the open flit is the transmitter's current debt carried
through every closed flit that has not been sent, as if they went back to back.
Empty slots only lower the debt, so a planned flit normally fits when it is
sent. A replay sent in between can still raise the debt, which the send rule
covers (see Sequence numbers and piece debt).

Every tunnel segment this unit sends starts at payload offset 0, which keeps
its 12 data bytes off the byte shift of the header lane. The wire format
allows a tunnel segment at any header offset, and the receiver must still
take one anywhere, but traffic from this transmitter never exercises that.
A tunnel segment costs the rest of the flit that was open when it was
granted. ``o_grant_tunnel_ok`` is high unless the open flit already holds a
tunnel segment. Grants with ``i_grant_discard`` are pushed as discard reads and are
never placed. Zero-length segments need no read.

A flit buffer is free again in the cycle its flit starts, and the planner can
place a segment in it in that cycle. Its beat 1 is read in the next cycle,
which is safe: a header placed in a buffer that is not open starts at offset
0 and ends by offset 15, in the first half, and read data lands two cycles
after its grant at the earliest.

Each flit buffer counts the words still to land. A word is counted in the
buffer that holds its first byte, so a segment whose data starts at offset
``d`` and runs past offset 56 counts ``7 - d / 8`` words in its first buffer
and the rest in the next. A word that spills into the next buffer lands
before the buffer it is counted in is complete, and buffers are sent in order,
so the next buffer never starts without it. A closed buffer with a zero count
is complete.

A request flit is marked as such. When it is the oldest buffer and
``i_tun_req_stale`` is high, its access has ended, so the buffer is freed
without being sent and ``o_tun_req_dropped`` pulses. Otherwise
``o_tun_req_sent`` pulses when it starts (see the register tunnel in
``tunnel.rst``).

Assembly buffer
---------------

The buffer holds three flits of 56 bytes, kept as 21 slots of 8 bytes. Slot
boundaries line up with flit boundaries, and a payload offset maps to slot
``buffer * 7 + offset / 8``. Every byte has its own ``bl_clock_gate`` and five
write sources: the four read lanes and the header lane.

The read tag of a segment is its flit buffer in bits 7:6 and the payload
offset of its first data byte (3 to 56) in bits 5:0. A returned word of index
``k`` starts at offset ``tag[5:0] + 8k``. It is rotated once by that offset
modulo 8 and written into two consecutive slots under a byte mask taken from
``i_rd_bytes``, so the upper part can fall into the next flit buffer, and from
the last buffer into the first. The 21 slots are numbered modulo 3, and two
neighbouring slots always differ in that class, so each lane keeps one byte
mask per class and a byte's select is its slot hit and the mask of its class.

The header lane writes the 3 header bytes of a stream segment at any offset,
or a whole tunnel segment (header and up to 12 data bytes) at offset 0, over
at most two slots. A header never crosses a flit, so its two slots differ in
parity. The lane drives one 8-byte bus for even slots and one for odd slots,
and a buffer byte sees a single header source.

The beat read port returns one beat of one buffer: payload bytes 0 to 27 in
beat bytes 4 to 31 for beat 0, and payload bytes 28 to 55 in beat bytes 0 to
27 for beat 1. Bytes at or above the close offset read as zero, and the byte
at the close offset reads as the padding header when the flit was padded.
Every payload source of the PHY register (assembly buffer, replay store, ACK,
INIT and TIME payloads) is placed where its beat carries it, so the register
loads through one and-or level.

Two flit buffers do not keep line rate. A segment that straddles into the next
flit needs that buffer, which still holds the flit waiting to be sent, so
every straddling flit waits for the flit ahead of it to start. With two
buffers the four channels of ``rate_quad`` each carried about 870 of their
1,433 bytes per 256 cycles, and the worst latency of the ``latency`` test was
169 cycles. Moving a complete flit out of its buffer earlier would not help,
because the wait is for the flit's own words. A flit is complete no sooner
than three cycles after its last grant, while the next flit, which needs its
buffer, fills in one or two, so two buffers give about one flit per three
cycles against the 2.65 that 70% load needs.

CRC
---

One ``bl_crc32`` tree of 256 bits, started from zero, serves both beats. The 60
covered bytes are taken as 32 leading zero bits and two chunks of 256 bits,
with the initial value replaced by the register value that becomes 0xFFFFFFFF
after 32 zero bits. A register value in front of a chunk is folded into the
chunk's first 32 bits, which is the same as starting from it.

.. list-table::
   :header-rows: 1

   * - cycle
     - tree input, first bits first
     - result
   * - beat 0
     - the lead value, beat 0 bytes 0 to 27
     - registered after an XOR with beat 0 bytes 28 to 31
   * - beat 1
     - the register, beat 1 bytes 0 to 27
     - inverted into beat 1 bytes 28 to 31

Credit field
------------

Each class keeps a dirty bit and the low three bits of its count as seen in the
previous cycle. A change of those bits sets the dirty bit, and a flit that
carries the class in its header, or an ACK or INIT flit, clears it. A count
must therefore move by less than eight in a cycle, which ``bl_rxbuf`` and
``bl_tunnel`` meet because they free at most a few slots per class in a
cycle. The class on offer stays until a flit carries it when it is dirty.
Otherwise it moves to the next dirty class above it, the first dirty class
from 0, or the next class in order when none is dirty. Header news includes
any dirty class.

Sequence numbers and piece debt
-------------------------------

DATA flits are numbered from zero modulo ``2^SEQ_WIDTH``, and the wire field
carries the number with the upper bits zero. An ack on ``i_peer_ack_valid`` is
taken only when it lies inside the outstanding window, and it is cumulative.

The piece debt rises by the piece count minus two for every DATA flit sent,
new or replayed, falls by two for every other flit and by one for every cycle
without a beat, floored at zero. A cycle without a beat is half an empty slot,
so this matches the slot rule when flits are not aligned to even cycles.

A DATA flit, new or replayed, starts only when the debt plus its piece count
is at most three, so the debt never passes one. Otherwise it waits, and the
slot carries another kind or stays empty. The planner closes new flits early
so that they normally fit, but a replay sent between planning and sending can
raise the debt, so new flits are checked as well.

Replay store
------------

Every new DATA flit is written to the 64 x 256 ``bl_ram_1rw`` as two rows, one
in each beat cycle, holding the beats as sent without the CRC. Rows ``2i`` and
``2i + 1`` belong to sequence number ``i`` modulo ``2^(SEQ_WIDTH-1)``. The
header bytes of the even row keep the kind, the seq and the piece count, and
a replay takes only those and the payload from the store.

.. list-table:: Replay rows
   :header-rows: 1

   * - row
     - bits
     - field
   * - even
     - 2:0
     - kind (DATA)
   * - even
     - 8:3
     - seq as on the wire
   * - even
     - 31:30
     - piece count
   * - even
     - 255:32
     - payload bytes 0 to 27
   * - odd
     - 223:0
     - payload bytes 28 to 55

The other bits of the even row hold the header the flit was first sent with,
and bits 255:224 of the odd row are zero.

Replay
------

The replay unit keeps three sequence numbers of ``SEQ_WIDTH`` bits: the next
new number, the base (the oldest unacknowledged flit) and the replay pointer.
A replay is pending while the pointer differs from the next new number. A new
DATA flit is sent only when no replay is pending, and it advances both the
next number and the pointer.

An ack on ``i_peer_ack_valid`` is cumulative and is taken when ``ack + 1``
lies between the base and the next new number, both included. Any other ack is
ignored, nak bit included. A taken ack that moves the base past the replay
pointer moves the pointer to the base, so flits that were acknowledged while
waiting are not replayed.

.. list-table:: Replay triggers
   :header-rows: 1

   * - trigger
     - condition
   * - NAK
     - a taken ack with nak set, with flits still unacknowledged after it
   * - timer
     - the timer reaches ``i_replay_timeout``, with flits unacknowledged and
       no replay pending

A trigger moves the replay pointer to the base, which abandons any replay in
progress, and pulses ``o_replay`` one cycle later. A NAK that leaves nothing
unacknowledged (a corrupted ACK or TIME flit, for example) starts no replay and
is not counted.

The timer counts cycles while the link is ACTIVE with ``i_tx_enable`` high,
flits are unacknowledged and no replay is pending. It restarts from zero on
ack progress, on every trigger, on resume and whenever it stops counting, so
a replay in progress is given a full period after it ends.

Limit
~~~~~

A replay counter is cleared on ack progress and counts the replays started
since. A trigger that finds the counter at ``i_replay_limit`` starts no replay.
It pulses ``o_replay_limit`` instead and clears the counter, and ``bl_link``
retrains. With the default limit of 4, four replays are sent and the fifth
trigger without progress retrains the link. A limit of zero retrains on the
first trigger.

Resume
~~~~~~

``i_resume`` is taken when ``i_resume_seq`` lies between the base and the next
new number, both included. The base and the replay pointer move to
``i_resume_seq``, the timer and the replay counter are cleared, and everything
from there to the last new flit is replayed. Nothing is lost, because the
store still holds every unacknowledged flit. A resume outside that range is
ignored. ``o_replay`` does not pulse for a resume.

Replay store port
~~~~~~~~~~~~~~~~~

The store is the single-port 64 x 256 ``bl_ram_1rw`` with one cycle of read
latency. Each cycle the port does at most one of these, in this order:

.. list-table::
   :header-rows: 1

   * - access
     - cycle
   * - write the even row of a new flit
     - its slot cycle
   * - write the odd row of a new flit
     - its beat 1 cycle
   * - read the odd row of a replayed flit
     - its slot cycle, for beat 1 in the next cycle
   * - read the even row at the replay pointer
     - any other cycle with a replay pending while ACTIVE

A replayed flit can start only in the cycle after its even row was read, when
the pointer has not moved since. The header seq, the piece count for the debt
check and payload bytes 0 to 27 then come straight from the RAM output. The
even row of the next replayed flit is read in the beat 1 cycle of the one
before, so a replay runs back to back. The first replayed flit after a new DATA
flit starts one cycle late, because the beat 1 cycle of the new flit writes the
store. A slot that is given to another kind of flit, or lost to the debt,
simply reads the even row again.

Read data is used only in the cycle after its read, so the design does not
depend on the RAM holding its output across writes.

TIME flits
----------

With ``TIME_EN`` set, a TIME flit is sent for ``i_time_req``, which must stay
high until ``o_time_sent`` and fall in the next cycle. TIME ranks below new
DATA, but a request that has waited 32 flit slots while ACTIVE takes the next
slot ahead of replays and new DATA. TIME flits carry seq zero, are never
written to the replay store and are not counted in the window.

The transmit stamp is the value of ``i_time`` in the cycle beat 0 is on
``o_phy_tx_data``. ``i_time`` advances by one every cycle, so a register loads
``i_time + 2`` every cycle and holds the stamp in the slot cycle. The CRC sees
it as a registered value. ``o_time_sent`` pulses in the cycle beat 0 is on the
port, and ``o_time_stamp`` is valid in that cycle only, because it is read
back from the PHY register. With ``TIME_EN`` clear, no TIME flit
is sent, ``o_time_sent`` is low and ``o_time_stamp`` is zero.

Flush and idle
--------------

``i_flush`` empties the planner and the assembly buffer, sets the next sequence number to
zero with nothing outstanding, ends any replay, clears the piece debt, the
replay timer and counter and the credit-news state. A flit whose beat 0 is
already on the port still sends its beat 1 unchanged. Reads pushed before the
flush may still return words. They are dropped until ``i_rd_idle`` has been
high for four cycles. Grants to be placed wait for that, while discard grants
are taken at once.

``o_tx_idle`` is high when no DATA flit is unacknowledged, no flit buffer is in
use, the read window is idle, no INIT is pending, no beat 1 is due and the
header has no news.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``beats_back_to_back``, ``no_start_in_beat1``
     - beat 1 follows every slot, and no slot starts in a beat 1 cycle
   * - ``one_flit_source``
     - at most one kind of flit starts in a slot
   * - ``debt_after_data_flit``, ``debt_limit``
     - a DATA flit never raises the debt above one
   * - ``data_only_active``, ``time_only_when_built``
     - DATA flits only while ACTIVE, TIME flits only with ``TIME_EN``
   * - ``window_bound``, ``no_send_on_full_window``
     - at most ``2^(SEQ_WIDTH-1)`` flits unacknowledged
   * - ``replay_ptr_in_window``, ``new_data_only_without_replay``
     - the pointer stays between the base and the next number, and new flits
       wait for a replay to end
   * - ``replay_start_needs_read``, ``replay_reads_own_flit``
     - a replay starts only on a fresh even-row read, and the row holds the
       seq at the pointer
   * - ``debt_after_flit_sent``
     - the debt is at most one in the cycle after any DATA flit starts
   * - ``start_only_complete``, ``returns_only_pending``
     - a flit buffer is sent only when complete, and no word lands in a
       buffer that does not wait for it
   * - ``one_writer_per_byte``, ``header_in_own_buffer``
     - no assembly byte has two writers in a cycle, and the header lane
       writes only into its own flit buffer
   * - ``credit_step_small``
     - no credit count moves by eight or more in a cycle

Verification
------------

``make unit-gbn`` links this unit to ``bl_flit_rx`` in both directions
through a channel model with a fixed latency (3 to 24 cycles, from the seed)
and single-bit flips on chosen or random beats. The return path is a second
``bl_flit_tx`` and ``bl_flit_rx`` that send no DATA. A behavioural scheduler
and segment-buffer model feed the transmitter, and the delivered pieces are
checked against the granted segment stream, header and bytes, exactly once
and in order. Each seed runs these phases in turn:

.. list-table::
   :header-rows: 1

   * - phase
     - errors
   * - clean
     - none
   * - rates
     - random flips at 0.2 %, 2 % and 10 % of beats A to B, with 0.2 % to 5 %
       back
   * - ACK flits
     - single corrupted ACK-only flits in both directions, with little data
       in flight
   * - lost NAK
     - every return flit with nak set corrupted, so only the timer recovers
   * - wrap
     - errors on the flits just before seq 0, so replays cross the wrap
   * - three pieces
     - segments of 8 to 14 bytes, so most flits have three pieces, with
       chosen and random errors inside the bursts
   * - limit
     - every beat A to B corrupted until ``o_replay_limit``, which must come
       after exactly ``i_replay_limit`` replays without progress, then a
       retrain and resume
   * - resume
     - retrains in mid-traffic with a real INIT exchange, resume from the
       peer's expected number, 0.5 % errors both ways
   * - short timer
     - 1 % flips A to B with a replay timeout below the round trip and a
       limit of 1 to 4, so timer replays meet acks and NAKs in flight
   * - time
     - none, TIME requests at saturation

The credit source steps a random class by 1 to 7 now and then, which is the
range the credit field can follow. TIME requests arrive throughout. The testbench compares the stamp on the
wire and on ``o_time_stamp`` with its own cycle counter in the cycle beat 0
leaves, checks the other payload fields at both ends, and checks that every
request waited at most 72 cycles. It also checks that the credit vectors
converge in both directions and that replays crossed the wrap and included
three-piece flits. The receiver's flit queue assertion stays on throughout.

The testbench ties ``i_phy_trained`` high. A flit chosen in the cycle of a
training drop is covered at the top level by ``tunnel_train_drop``, which
places drops 0 to 15 cycles after tunnel accesses are accepted (see
``verification.rst``).

.. list-table:: Runs with the replay built
   :header-rows: 1

   * - run
     - result
   * - ``make unit-gbn``, seeds 1 to 4
     - pass, about 50,000 cycles and 12,000 segments per seed
   * - the same testbench, seeds 5 to 16 run by hand
     - passed on the four-flit version, not rerun on this one
   * - ``make top``, every test of the list
     - every test passes except ``latency``, whose known TREADY failure is
       unchanged
   * - ``make formal-gbn``
     - both tasks pass
   * - ``make lint`` and ``make elab``, all five builds
     - clean

Faults planted by hand in an earlier version of the unit were caught:
replay from the base plus one, no replay timer, replays that ignore the piece
debt, and a transmit stamp one cycle early. They were not repeated on the
three-flit version. A replayed header with a stale ack is not caught, because
the return path sends no DATA and its ack never changes.
The go-back-N proof of the replay state (``make formal``, described in
``doc/formal.rst``) runs on ``bl_flit_tx_replay`` against an abstract
receiver and channel.

Results
-------

The counts below come from ``make cells MAP=asap7``, which maps a block alone
on the slow-corner ASAP7 libraries with the flow's abc script. A block mapped
alone has its ports as primary inputs and outputs, so the block counts do not
add up to the unit count. The reference flow's synthesis step, run on this
unit alone with the flow configuration of ``syn/`` and the unit as top, maps
it to 19,374 standard cells (2,004 flops and 169 clock gates) and the replay
macro.

.. list-table::
   :header-rows: 1

   * - block
     - ASAP7 cells
     - flops
   * - whole unit
     - 18,740
     - 2,007
   * - assembly buffer (``bl_flit_tx_asm``), alone
     - 16,656
     - 1,344
   * - CRC (``bl_flit_tx_crc``), alone
     - 2,235
     - 32
   * - credit field (``bl_flit_tx_credit``), alone
     - 1,460
     - 142
   * - planner (``bl_flit_tx_plan``), alone
     - 897
     - 60
   * - replay control (``bl_flit_tx_replay``), alone
     - 761
     - 52

Before the area revision the unit counted 29,469 cells in ``make synth``. A
full ``make synth`` of the adapter with the first three-flit version, before
the payload sources were placed at their beat positions, gave 20,133 ASAP7
cells and 2,004 flops for the unit, with a worst setup slack of +315 ps for the design at the slow
corner before placement.

.. list-table:: Top-level figures
   :header-rows: 1

   * - test
     - result
   * - ``efficiency``
     - 93.81 % of the DATA flit payload
   * - ``latency``
     - worst 77 cycles, mean 47.8
   * - ``rate_quad``
     - every channel at 1,556 bytes per 256 cycles or more (1,433 needed)

Known limits
------------

The unit is above its share of the cell budget. Most of it is the assembly
buffer: 168 bytes (1,344 flops) with a five-source write select per bit, four
8-byte rotators and a six-source beat read. With the buffer and its beat read
left out, the unit maps to 7,082 cells, so they account for about 11,400.
The ASAP7 library has no multiplexer cell, so abc maps each 2:1 select to two
or three cells, and it spreads the per-byte write selects into every bit.

The flow's abc script maps every cone for depth, so a select that is decoded
once is rebuilt inside each data bit it feeds. A bare byte store whose selects
are primary inputs maps to two AND-OR cells per bit (5,496 cells with its
1,344 flops and 168 clock gates), and to 9,344 when each byte select is the
AND of a slot hit and a byte mask. No arrangement tried so far turns this
into a smaller unit, because the decode then costs more outside the store
than it saved inside. The arrangements below were mapped with
``make cells MAP=asap7`` on the whole unit, and each was dropped.

.. list-table::
   :header-rows: 1

   * - assembly buffer arrangement
     - cells
     - flops
   * - as described above
     - 18,508
     - 2,004
   * - one masked bus per lane and slot class, selected by the slot hit
     - 19,121
     - 2,004
   * - returned words rotated and registered, slot decode after the register
     - 21,445
     - 2,320
   * - returned words and all their byte selects registered
     - 21,743
     - 2,944
   * - half-flits cleared after their beat is read, beat read without masks
     - 19,905
     - 2,004
   * - as above, with a buffer free one cycle after its flit starts
     - 19,895
     - 2,007
   * - byte store kept as a netlist module of its own
     - 19,151
     - 2,004

The registered arrangements also add a cycle from grant to beat 0. The last
row was mapped with the hierarchy kept (5,167 cells in the store), which
``make cells`` and ``make synth`` do not do for this unit.

The credit field keeps the low three bits of every count, because the unit
testbench moves a count by up to seven in a cycle. ``bl_rxbuf`` and
``bl_tunnel`` move a count by at most three, so two bits would do (34 flops
fewer) if the limit on the input were narrowed to match.

Because a flit buffer is free again in the cycle its flit starts,
``o_grant_ready`` and ``o_rd_push`` depend combinationally on the flit start
and so on ``i_link_state``, ``i_tx_enable``, ``i_phy_trained`` and the replay
state. In the unit-alone synthesis, where every port has 40% of the period
outside the unit, that input-to-output path misses by 158 ps at the slow
corner before placement. Inside the adapter the path ends in ``bl_segbuf``
and ``bl_sched`` and starts at registers in ``bl_link`` and at two adapter
inputs, ``i_phy_lp_ack`` through ``o_tx_enable`` and ``i_phy_train_done`` as
``i_phy_trained``. The full synthesis quoted above met timing with the first
of these inputs and predates the second. ``i_phy_trained`` is applied after
the slot choice, at the start, so its path is a short tail of the one from
``i_tx_enable``, and the beat and CRC logic, which take the choice alone,
do not see it.
