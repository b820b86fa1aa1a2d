Register tunnel
===============

The AXI4-Lite tunnel is built inside ``bl_tunnel`` from two units.
``bl_tunnel_axil_sub`` serves the local subordinate port and turns accesses
into request segments. ``bl_tunnel_axil_mgr`` takes the request segments that
arrive from the far die, issues them on the manager port and sends the
responses back. ``bl_tunnel`` routes the tunnel segments from ``bl_flit_rx``
by channel (16 to the manager side, 17 to the subordinate side) and passes
the timeout and stale pulses to ``bl_tunnel_regs``. The behaviour seen at the
ports and the segment layouts are specified in the interface specification
(Register tunnel).

With ``TUNNEL_EN`` at 0 neither unit is built. A small responder in
``bl_tunnel`` then holds one write and one read at a time, takes AW and W on
their own handshakes, and answers each access with SLVERR in the cycle after
it is complete. The manager port, the tunnel segment outputs and the tunnel
credits are held at zero.

Subordinate side
----------------

A write address, its data and a read address each have a one-entry holding
register behind its own clock gate. AW and W are taken on their own
handshakes, and a write is complete when both halves are held. A table of
four entries (``TUNNEL_OUTSTANDING``) holds the queued accesses. An entry is
reserved at the first handshake of an access, so a held access can always be
queued and the missing half of a held write can always be taken.

The ready outputs are decoded from the held flags, the table pointers and
three flags that record whether AWVALID, WVALID and ARVALID were left waiting
in the previous cycle. A write may take the last free entry only when both
of its halves were left waiting, because both must still be valid and are
then taken in one cycle, so no half write ever holds the last entry. A read
takes it when AR was left waiting too or no such write was, unless a read is
already held. The priority costs one flag per channel and one cycle for a
write that arrives with one entry free.

One access is queued per cycle. A read held with no complete write ahead of
it goes first. A read taken while a complete write is held, or in the cycle a
write's second half is taken, is marked as behind that write and waits until
the write is queued. A read taken while only one half of a write is held is
ahead of it.

The table is a ring with four pointers, which always keep the order head,
match, send, tail. Match, send and tail are 8-bit counts of queued accesses,
so each of them is also the tag of the entry it points to and no tag is
stored per entry. The tail count is the tag counter. Because the pointers are
never more than four apart, they are compared on their low three bits.

.. list-table::
   :header-rows: 1

   * - pointer
     - entries from this pointer to the next
   * - head
     - ended, waiting to be raised on B or R
   * - match
     - popped by ``bl_sched``, waiting for a response
   * - send
     - queued, not yet popped
   * - tail
     - free

Each entry holds the write bit, AxPROT, WSTRB, the address, one data word and
a response code. The data word holds WDATA for a write and is
cleared for a read. The response code is preset to SLVERR when the access is
queued. A matching response overwrites both the code and the data word, which
is harmless for a write because its data has already been sent. Nothing is
queued in a cycle in which a response completes an access, so every entry
loads its data word and code from one shared source, and the access waits
one cycle. A timeout or
a peer loss therefore only has to move the match pointer.

The request fields of each entry, and its data word with the response code,
are two register groups with their own clock gate (``bl_clock_gate``). The
receive queue entries and the response slots on the manager side are gated
the same way.

The entry at send is offered to ``bl_sched`` on ``o_tun_req_*`` and
``i_tun_req_pop`` moves the pointer on. ``o_tun_req_valid`` comes from the
pointers and the peer's tunnel option only, and it may fall without a pop
when that request is withdrawn.

A popped request is not yet sent. It waits in the output stage of
``bl_sched`` or in a flit buffer of ``bl_flit_tx`` until its DATA flit
starts, which can be long after the pop when the link leaves ACTIVE. The
planner gives a request a flit of its own, and reports each request flit it
starts (``i_tun_req_sent``). Popped requests reach the flit start in pop
order, so the unsent ones are always the newest popped ones and a 3-bit count
of them is enough. When that count exceeds the number of
popped accesses still outstanding, the oldest unsent request belongs to an
access that has ended, and ``o_tun_req_stale`` is raised. The planner then
frees that flit in turn instead of sending it (``i_tun_req_dropped``).
``o_tun_req_stale`` comes from registers, so a flit that starts in the cycle
its access expires is sent.

A dropped request had spent a request class credit at its pop, and the peer
never returns it. The subordinate counts such credits and raises
``o_tun_req_credited`` while it holds one. The next request is then popped
without a credit check and without counting in the class, which keeps the
class use exact. Both counts are cleared by ``i_flush``.

A received response is compared in the cycle it arrives, against the match
count and the write bit of the entry at match, and only while match is behind
send.

The timers share one free-running 18-bit cycle count. When an access is
queued, its entry stores the count at which a timer loaded with
``cfg.tunnel_timeout`` would reach zero, so the entry holds a deadline and
needs no counter of its own. Only the entry at match is checked, and its
access ends once the count has reached the deadline, which is read from the
sign of one 18-bit subtraction. The count is two bits wider than the timeout
because an entry can become the match entry up to one full timeout after its
deadline (when the timeout was lowered while older accesses waited), and it
must still read as expired then. If the entry that ends was not popped, send
moves on with match, which withdraws the request, and a request popped in
that cycle is dropped by the planner. A response takes priority over the
expiry in the same cycle.

The entries at send, match and head are read through one-hot AND-OR selects
decoded from the low pointer bits. The manager side reads its queue head and
its head response slot the same way.

B and R are driven from the entry at head through its select, and head
moves on when the response is taken. Nothing writes the head entry while it
waits, so the payload is stable without output registers. BVALID and RVALID
come from the pointer registers. A response that arrives at an idle table
reaches BVALID or RVALID one cycle later.

``i_flush`` moves match and send to tail, which ends every queued access with
its preset SLVERR. While the peer is known to have no tunnel the same happens
every cycle, and new accesses are also ended as they are queued. The peer is
known once ``i_link_active`` has been high since reset.

Manager side
------------

Request segments enter a four-entry receive queue (``TUNNEL_FIFO_DEPTH``). The
head request is moved into the clock-gated issue registers when the previous
access has completed its last address or data handshake and a response slot
is free.
The issue registers drive AW and W together for a write, or AR for a read,
from one shared address register. The request class credit count advances at
that move.

Every issued access owns a response slot. The four slots form a ring in
issue order. The slot index of each issued write is pushed into a write order
queue, and that of each read into a read order queue. A B response fills the
slot at the head of the write order queue and an R response the slot at the
head of the read order queue, so reads and writes may complete at the far
subordinate in any order between them. Because a slot is reserved before the
access is issued, BREADY and RREADY are held high. A slot takes RDATA with
every response, and the data field of a write response is forced to zero on
``o_tun_rsp_data``. The head slot is offered to ``bl_sched`` on
``o_tun_rsp_*`` once it is filled.

``i_flush`` empties the receive queue, clears the request credit count and
marks every slot as discarded. An access held in the issue registers still
completes on the port. A discarded slot is removed without being offered when
its response arrives, and new accesses wait for free slots behind it.

Timing
------

.. list-table::
   :header-rows: 1

   * - path
     - cycles
   * - second half of a write (or AR) taken to ``o_tun_req_valid``
     - 2, or 3 when a response completes an access in the queueing cycle
   * - AW and W valid with one entry free and no read waiting, to their
       handshake
     - 1
   * - response segment received to BVALID or RVALID, idle table
     - 1
   * - request segment received to AWVALID or ARVALID, idle port
     - 2
   * - B or R taken on the manager port to ``o_tun_rsp_valid``
     - 1

``o_busy`` is high while a local access is held or waits to be sent, or a
response waits to be sent. ``bl_link`` uses it to leave or stay out of
low-power idle.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - unit
     - property
   * - ``bl_tunnel_axil_sub``
     - BVALID and RVALID with their payloads stay stable until taken
   * - ``bl_tunnel_axil_sub``
     - at most four accesses are reserved or queued, and the four pointers
       keep their order
   * - ``bl_tunnel_axil_sub``
     - the entry at match is never more than 2^16 + 1 cycles past its
       deadline, so the 18-bit count cannot alias
   * - ``bl_tunnel_axil_sub``
     - no access is queued into a full table, or in a cycle in which a
       response completes one, and no request is popped while none is
       offered
   * - ``bl_tunnel_axil_sub``
     - a held channel is not ready, the missing half of a held write is
       ready, and with two or more entries free every other channel is ready
   * - ``bl_tunnel_axil_sub``
     - with one entry free a write is offered it only whole, after AW and W
       were left waiting in the previous cycle, and never together with a
       read. A read is offered it when AR was left waiting or no whole write
       was.
   * - ``bl_tunnel_axil_sub``
     - a request is reported sent or dropped only while one is unsent, a
       sent request belongs to an outstanding access and a dropped one to an
       ended access, and at most four requests are unsent or credits held
   * - ``bl_flit_tx_plan``
     - a flit that holds a request holds nothing else
   * - ``bl_tunnel_axil_mgr``
     - AWVALID, WVALID and ARVALID with their payloads stay stable until
       taken
   * - ``bl_tunnel_axil_mgr``
     - no request arrives at a full receive queue and none is issued from
       an empty one
   * - ``bl_tunnel_axil_mgr``
     - every B or R answers an issued access whose slot is still empty, and
       no more than four slots are in use
   * - ``bl_tunnel_axil_mgr``
     - no response is popped while none is offered
   * - ``bl_tunnel`` (no tunnel)
     - one write and one read at a time, and the manager port and tunnel
       segments stay idle
