Scheduler
=========

``bl_sched`` chooses the next segment for the transmitter. It grants at most
one segment per cycle from three sources: the oldest descriptor of each stream
channel in the segment buffer, the tunnel request segment and the tunnel
response segment. Stream channels share the link by deficit round-robin, with
deficits refilled by time from their programmed rates, tunnel segments go
ahead of them, and every segment needs a credit. The unit also holds the
``RATE`` registers with their admission check.

The per-channel state that only one channel needs at a time (sent counts,
deficit, reservation, returned credit, rate) is read through one shared
select by a channel stage, which books each grant in the cycle after it,
refills the deficits and keeps three registered flags per channel. The
picker itself works only on those flags, the descriptor valid bits and a few
pointers, so a pick never waits for credit or deficit arithmetic.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bl_sched``
     - pick order in two classes, flush discards, the two-entry output stage
       and the tunnel data register
   * - ``bl_sched_stage``
     - channel table (sent counts and deficit), the shared select, credit
       and deficit flags, the refill and the rescan of idle channels
   * - ``bl_sched_pool``
     - shared pool in use, tunnel request and response classes
   * - ``bl_sched_rate``
     - ``RATE`` registers, their sum and the admission check
   * - ``bl_sched_rr_pick``
     - rotating priority picker

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_desc_valid``, ``i_desc_head``, ``i_desc_word``
     - in
     - oldest descriptor of each channel and its first region word
   * - ``o_desc_pop``
     - out
     - one-hot, removes the descriptor in the cycle it is granted
   * - ``i_tun_req_*``, ``i_tun_rsp_*``
     - in
     - head of the tunnel request and response queues (valid, length, data),
       and ``i_tun_req_credited`` when the request reuses a dropped
       request's credit
   * - ``o_tun_req_pop``, ``o_tun_rsp_pop``
     - out
     - removes the tunnel segment in the cycle it is granted
   * - ``o_grant_valid``, ``i_grant_ready``
     - out, in
     - grant handshake, ``o_grant_valid`` is a register
   * - ``i_grant_tunnel_ok``
     - in
     - the transmitter can take a tunnel segment
   * - ``o_grant_hdr``, ``o_grant_word``, ``o_grant_discard``
     - out
     - see `Grant fields`_
   * - ``o_grant_data``
     - out
     - the last tunnel segment granted, byte 0 in bits 7:0, valid with a
       tunnel grant only and only up to the segment's length. Bytes 11 and up
       are zero, and bytes 6 to 10 of a response hold request bytes.
   * - ``i_peer_credit``, ``i_peer_limits``
     - in
     - cumulative returned counts of the 34 credit classes and the peer's
       advertised limits
   * - ``i_link_active``
     - in
     - stream and tunnel segments are granted only while high
   * - ``i_flush``
     - in
     - peer reset or link restart, see `Flush`_
   * - ``i_rate_wr``, ``i_rate_wr_channel``, ``i_rate_wr_value``,
       ``i_rate_wr_strb``
     - in
     - ``RATE`` access, a read having both strobes clear, see `Admission`_
   * - ``o_rate_wr_done``, ``o_rate_wr_ok``, ``o_rate_old``
     - out
     - result of the access and the rate it found
   * - ``o_rate_sum``
     - out
     - sum of the rate registers
   * - ``o_busy``
     - out
     - registered, high while a descriptor or tunnel segment waits or the
       output stage holds a grant

Pick order
----------

Each cycle the unit makes one pick when the second output entry is free and
``i_flush`` is low. The candidates are taken in this order:

#. A descriptor without sop of a channel in discard mode (see `Flush`_).
   Discards need no credit and do not wait for ``i_link_active``.
#. A tunnel segment, when ``TUNNEL_EN`` is set, ``i_grant_tunnel_ok`` is
   high, its class has a credit and no tunnel segment is already held in the
   output stage. Requests and responses alternate when both wait.
#. The first class: the next eligible channel after the last one served in
   this class among the channels with a nonzero rate and a positive deficit.
   The grant is charged to the deficit (see `Deficits`_).
#. The second class, only when the first has no candidate: the next eligible
   channel after the last one served in this class, rate zero included. The
   grant is not charged.

A stream channel is eligible when it has a descriptor, is not in discard mode
and has a credit by its flags (see `Credits`_). While ``i_link_active`` is
low only discards are picked. The link is checked on the final choice, which
keeps it off the picker path. One rotating picker serves the discards and
both classes. Its request vector and start position are selected before it
by the highest case that has a request, and discards share the start
position of the second class.

No stream segment is picked while the stage books a grant and a rate write,
an overdue refill or an overdue scan step waits for it (see `Channel
stage`_). Tunnel segments and discards can use those cycles.

The pick pops the descriptor or the tunnel segment in the same cycle. The
entry written to the output stage holds the header fields, the first region
word and the discard flag. A tunnel segment's bytes go to one clock-gated
register of ``TUNNEL_REQ_LEN`` (11) bytes, the longest tunnel segment, which
is why only one tunnel segment can be in the output stage at a time. This
costs nothing because the transmitter takes at most one tunnel segment per
flit. Only the first ``TUNNEL_RSP_LEN`` (6) bytes are selected between the
request and the response. The bytes above them always load from the request,
because the transmitter writes no byte past a segment's length.

Grant fields
------------

.. list-table::
   :header-rows: 1

   * - field
     - stream segment
     - tunnel segment
   * - ``channel``
     - channel number
     - 16 (request) or 17 (response)
   * - ``length``, ``sop``, ``eop``, ``tuser``
     - from the descriptor
     - tunnel length, sop and eop set, tuser zero
   * - ``pool``
     - set when carried on pool credit
     - zero
   * - ``o_grant_word``
     - ``i_desc_word`` of the channel
     - zero
   * - ``o_grant_discard``
     - set for a flush discard
     - zero

The output stage has two entries, so a pick never waits on ``i_grant_ready``
in the same cycle. Their fields load through clock gates, and only the
discard and pool bits change in place on a flush.

Deficits
--------

Each channel has a signed 14-bit deficit in wire bytes. A free-running
256-cycle period, started at reset, is split into 16-cycle slots, and slot
``c`` refills channel ``c``, so every channel is refilled once per period.
A refill sets the deficit to ``RATE[c]`` plus the old deficit, with the old
deficit counted as at most 59 (one segment's wire bytes). A grant of
the first class is charged the segment's wire bytes (length + 3) when the
stage books it. A first-class grant needs a positive deficit, so the deficit
stays between -58 and ``RATE[c]`` + 59, and it is kept while the channel has
no descriptor or no credit.

The refill and the charge share one adder. A refill needs a stage cycle in
which no grant is booked. It takes the first free cycle of its slot in which
the stage does not follow a channel, and from the ninth cycle of the slot it
stops stream picks while the stage is busy, as an overdue scan step does. It
is therefore done at most about 12 cycles into its slot, while the slot
number still names the channel. The refill of a channel with rate zero is
skipped, because such a channel is never in the first class and its next
refill with a rate clamps the deficit in the same way. Each refill takes a
free cycle that the rescan would otherwise use, so more rescan steps become
overdue and stop picks. With all 16 channels refilled, the aligned burst of
the ``latency`` test measured 80 cycles instead of 77.

Each channel has a registered deficit flag, written by the stage with the
credit flags. It is set when the new deficit is positive, except that a
charged grant of the same channel in the same cycle, whose length the stage
does not take, makes it require a deficit above 59. A followed channel can
therefore drop out of the first class for one cycle with a deficit of 1 to
59, and returns once the stage has booked its last grant.

The first class takes every channel's rate in every period as long as the
link carries it. The admission cap keeps the sum of the rates at 5,734,
below the 7,168 payload bytes of 256 cycles, and the second class shares the
rest of the link round-robin, charging nothing. A channel with rate zero is
never in the first class. A change of ``RATE[c]`` applies from the channel's
next refill, and the first class drops a channel at once when its rate is
written to zero.

Credits
-------

A stream segment, zero-length segments included, is charged to one class:

* the channel's reserved class (``c``) while its use is below
  ``i_peer_limits.reserve[c]``,
* otherwise its pool class (``16 + c``) while its use is below
  ``i_peer_limits.pool_cap`` and the pool in use over all channels is below
  ``i_peer_limits.pool``.

The pool bit of the header records which. Tunnel requests use class 32 with
limit ``tunnel_req_depth``, and responses class 33 with ``tunnel_rsp_depth``.
A request popped with ``i_tun_req_credited`` high takes the credit of a
request that the transmitter dropped, so it is neither checked nor counted.
The use of a class is ``(sent - i_peer_credit[class])`` modulo the counter
width, and the counters are only as wide as the use can grow.

.. list-table::
   :header-rows: 1

   * - count
     - width
     - bound on the use
   * - reserved sent count, per channel
     - 4
     - ``reserve`` (at most 15)
   * - pool sent count, per channel
     - ``log2(RX_SLOTS)`` = 7
     - ``pool_cap``, limited to 127
   * - pool sent total
     - 7
     - ``pool``, limited to 127
   * - tunnel sent counts
     - 4
     - the tunnel depth (at most 15)

The pool and cap limits are clamped to 127 so that the use can never reach
the counter modulus. The receiver advertises at most 112, because every
channel keeps a reservation of at least one slot.

Each channel has two registered flags, one for a reserved credit and one for
a pool credit under its cap. A stream channel is eligible when its reserved
flag is set, or when its pool flag and the shared pool flag are both set.
The reserved credit is spent first. When a channel is granted while the
stage works on another channel, both of its flags are cleared until the
stage books the grant in the next cycle. The channel is therefore not
eligible in that cycle, and its next grant cannot take pool credit while
reserved credit is still free. All flags are cleared while
``i_link_active`` is low, and they are rebuilt by the stage afterwards. A
rise of ``i_peer_credit`` only makes a flag conservative until the stage
reaches the channel again.

The shared pool flag is kept by ``bl_sched_pool``. It counts every pool
grant in one total and sums the returned pool counts of all channels one
class per cycle, publishing the sum every ``NUM_CHANNELS`` cycles. Every
sample is no newer than the present, so the pool in use is never
underestimated, and the flag is computed with the pick of the same cycle
counted. The tunnel flags are computed the same way from their own counts.

Channel stage
-------------

Every cycle the stage works on one channel. It reads that channel's table
entry, reservation, returned reserved and pool counts and rate through one
one-hot select, and writes the new flags of the channel. The channel is
chosen in this order:

#. The channel granted in the previous cycle. Its sent count of the used class
   is incremented, and a first-class grant is charged to its deficit.
#. A waiting ``RATE`` write, which reads the old rate through the same select.
#. The channel granted last, while it still has a descriptor and neither a
   scan step nor a refill is overdue.
#. A waiting refill (see `Deficits`_).
#. The next channel of a rescan of all channels.

Only the first and the fourth case write the table. The flags it writes
count a grant of the same channel in the same cycle, so a channel that the
stage follows can be granted in every cycle. A grant of any other channel
clears that channel's credit flags, and it waits one cycle for the stage.

The rescan rebuilds flags that returned credit has made stale. When seven
cycles have passed without a rescan step, stream picks stop while the stage is
busy, so the next cycle is free for the step. The same is done for a waiting
``RATE`` write and an overdue refill. A blocked channel therefore sees its
returned credit within about ``9 * NUM_CHANNELS`` cycles in the worst case,
and within ``NUM_CHANNELS`` cycles when the unit is idle and follows no channel.

Flush
-----

``i_flush`` returns the unit to its state after reset, except for the rate
registers and the refill period. Sent counts, deficits, flags and pointers
are cleared, and every channel enters discard mode. In discard mode a
descriptor without sop is granted with ``o_grant_discard`` set, no credit and
no charge, and a descriptor with sop, or the discard of one with eop, ends
the mode. The rest of every packet that was started before the flush is
therefore discarded, including segments closed after it, and no new packet of
that channel is granted before.

Entries that are still in the output stage after the flush cycle are handled
as follows. Stream entries become discards with the pool bit clear, because
their credits belong to the old count. Tunnel entries are dropped. A packet
whose first segment was granted but not yet taken by the transmitter is
therefore discarded whole. A grant taken in the flush cycle itself counts as
taken before the flush.

Admission
---------

A ``RATE`` access arrives as a pulse on ``i_rate_wr`` with the channel, the
value and two byte strobes, which must stay stable until ``o_rate_wr_done``.
The check takes the first cycle after the request in which the stage does not
book a grant, at most two cycles after it, and reads the old rate through the
stage select. The strobed bytes of the value are merged with the old rate,
and the new sum (old sum - old rate + merged rate) is compared with
``RATE_CAP`` (5,734). If it fits, the rate register and the sum are written.
``o_rate_wr_done`` pulses two or three cycles after the request, with
``o_rate_wr_ok`` showing the result and ``o_rate_old`` the rate found. An
access with both strobes clear is how the register file reads a rate. It
rewrites the same value and always passes. A refused write, or a write to a
channel at or above ``NUM_CHANNELS``, changes nothing. A new access must not
arrive before the previous one is answered. This one select is the only
read path of the rate registers.

.. list-table::
   :header-rows: 1

   * - signal
     - reset
     - meaning
   * - ``o_rate_old``
     - none
     - rate of the accessed channel before the access, valid with
       ``o_rate_wr_done``
   * - ``o_rate_sum``
     - 0
     - sum of all rates, registered, never above 5,734
   * - ``o_rate_wr_done``
     - 0
     - pulse two or three cycles after ``i_rate_wr``
   * - ``o_rate_wr_ok``
     - 0
     - result of the last access, valid with ``o_rate_wr_done``

Assertions
----------

Besides the handshake and output-stage checks, the unit keeps in simulation
a reference count of every class at the full 8-bit width, incremented at the
pick and independent of the stage. At every grant it checks the class limit
against that count, and while the link is active it checks that no class is
over its limit and that the pool in use over all channels is within
``pool``. ``bl_sched_rate`` checks that the sum equals the sum of the rate
registers and that a write's channel and value stay stable until it is
answered.

Credit proof
------------

``formal/sched_credit.sby`` proves that the credit accounting of
``bl_sched_stage`` and ``bl_sched_pool`` conserves credit, at two channels and
``RX_SLOTS`` = 8. The property module ``formal/bl_sched_credit_props.sv``
instantiates both units unchanged and replaces the picker, the output stage,
the link and the receiver by the abstract environment below. All choices are
free inputs of the module.

.. list-table:: Environment
   :header-rows: 1

   * - part
     - behaviour
   * - grants
     - at most one per cycle, only while ``i_link_active`` is high and
       ``i_flush`` is low. A stream grant needs the channel's reserved flag,
       or its pool flag and the shared pool flag, and takes the class by the
       rule of ``bl_sched`` (reserved first). A tunnel grant needs its class
       flag. A charged grant needs the channel's deficit flag. The rate,
       rated and length inputs of the stage are free.
   * - wire
     - a count per class of segments granted and not yet received. In each
       cycle one of them can arrive at the receiver or be dropped.
   * - receiver
     - a count per class of occupied slots. In each cycle one can be freed.
   * - credit return
     - a count per class of freed and dropped segments whose credit has not
       reached the sender. In each cycle up to three of them are added to the
       class's cumulative count in ``i_peer_credit``.
   * - limits
     - reservations of 1 to 3, a pool of at most 8 minus the reservations,
       any 8-bit pool cap and tunnel depths up to 3, taken at reset and held
   * - other inputs
     - ``i_link_active``, ``i_flush``, ``i_desc_valid`` and the rate write
       request of the stage are free. A flush also clears the wire, the
       receiver and the returned counts, as a peer reset does.

.. list-table:: Properties
   :header-rows: 1

   * - property
     - meaning
   * - ``*_conserved``
     - for every class, the use the sender computes from its sent count
       (including a grant the stage has not booked yet) equals the segments
       on the wire, in the receiver and waiting for their credit return
   * - ``*_bound``
     - that sum stays within the class limit, and the pool classes together
       stay within ``pool``, so the pool is never overcommitted
   * - ``pool_total``
     - the pool grant total equals the sum of the per-channel pool counts
   * - ``*_flag(s)_sound``
     - a set flag never shows a credit that is not there
   * - ``reserved_first_flags``
     - a channel whose pool flag is set and reserved flag clear has used its
       reservation, counting the returns up to the stage's last step on that
       channel, so a pool grant is never made while the stage knows of free
       reserved credit
   * - ``pool_estimate_*``, ``pool_pending_*``, ``scan_starts_empty``
     - the pool in use that ``bl_sched_pool`` works with is never below the
       true figure and never above the limit, now and at the next published
       sum

Reset is applied in the first cycle only. The table is clock-gated, so the
proof runs in SymbiYosys multiclock mode, in which one step is half a clock
cycle. It passes by k-induction at a depth of 16 steps (8 clock cycles), so
the result is unbounded, in about 35 s with ``smtbmc yices``. The flag and
pool-estimate properties are the invariants that make the induction close.

Three faults planted by hand in copies of the units were each caught in the
base case within 13 steps: a stage that ignores a grant of the same channel
in the same cycle, a pool flag that ignores the pick of its own cycle, and a
pool count raised by reserved grants as well. A fourth, a stage that clears
only the used class's flag of a channel granted while it works on another,
fails ``reserved_first_flags`` in the base case at step 9.

The same properties, and the environment rules as assumptions, are written as
concurrent assertions in the property module outside ``FORMAL``.
``make formal-sim``, which ``make formal`` runs, simulates them in Verilator
with ``--assert``. The driver ``formal/tb_sched_credit.sv`` draws every
input with ``$urandom`` on the fixed seeds 1 to 4, keeps every assumption, and
runs 20,000 cycles per seed with phases of slow credit return that fill the
pool. An assumption that fires fails the run as an assertion does, and a seed
whose run makes no pool grant, no tunnel grant or no flush, or never finds
the pool full, also fails. Each seed makes 3,200 to 4,200 stream grants, 490
to 1,170 of them on pool credit, and 55 to 80 flushes. The first fault listed
above fires ``reserved_flags_sound`` or ``cap_flags_sound`` within 20 cycles
on every seed, and the fourth fires ``reserved_first_flags`` within 15
cycles on every seed.

The proof leaves out the picker and the output stage of ``bl_sched``
(a granted segment goes straight onto the wire, and a flush clears it), the
tunnel data path and the rate registers. The reference count of every class
kept by the simulation assertions of ``bl_sched`` covers the full unit in the
top-level tests.

Timing and area
---------------

The paths that set the clock are these:

* The pick: registered flags and valid bits, the any-request reductions, the
  picker, the one-hot descriptor select and ``o_desc_pop``.
* The stage: the one-hot select, a 4-bit and a 7-bit increment and
  subtraction and a comparison, into the flags.
* The deficit: the rate and table select, the 14-bit clamp of the kept
  deficit and the shared 14-bit adder, into the table and the deficit flag.
  The picker reads only the registered deficit flags, so the adder stays off
  the pick path.

The rate registers, the channel table, the output entries and the tunnel
data register load through ``bl_clock_gate``. The reset and flush clear of
the channel table and the rate registers is applied once to their shared
write value rather than inside each gated register.

.. list-table:: Cell counts of ``bl_sched`` alone
   :header-rows: 1

   * - measure
     - first version
     - first rework
     - second rework
     - register read of ``RATE``
     - now
   * - generic cells (``make cells``)
     - 9,385
     - 5,042
     - 5,012
     - 5,052
     - 5,324
   * - ASAP7 cells (``make cells MAP=asap7``)
     - 9,102 (full ``make synth``)
     - 4,494
     - 4,126
     - 4,484
     - 4,668
   * - flip-flops
     - 1,245
     - 785
     - 785
     - 798
     - 934

The ASAP7 count of the unit alone is sensitive to small recodings. With the
clear of the channel table and of the rate registers moved into or out of the
gated registers, one or both at a time, it ranged from 4,126 to 4,617, while
the generic count was 5,012 with both clears inside and with both outside.
Differences of a few hundred ASAP7 cells between versions are therefore not
significant. The one robust change since the first rework is that 40 bits of
tunnel data no longer pass through a select. The register read of ``RATE``
costs the 13-bit strobe merge and the 13-bit register of the old rate here
and removes a 16-way select of 208 bits from ``bl_tunnel_regs`` (2,869 to
2,448 generic cells there). The time-refilled deficits of the last column
replace the 6-bit carry of each channel by a 14-bit deficit and add 16
deficit flags and the 8-bit period, and they remove the visit budget and
pointers. The unit stays above the 2,000 cells planned for it. The
flip-flops that the ports and the protocol need set the floor: 208 rate bits,
88 tunnel data bits, 400 channel table bits (4-bit reserved and 7-bit pool
counts and the 14-bit deficit of 16 channels), 48 output stage bits and 48
credit and deficit flags.

OpenSTA was run on a netlist of the first rework, from the stock synthesis
step on the unit alone, at the slow corner (RVT, SS) with ideal clocks and
the project's port delays of 1,000 ps. It was not run again after the shared
clear, which adds one gate to the end of the first path below, the
narrower tunnel select, which lies on none of them, and the time-refilled
deficits, which put the deficit clamp and adder behind the rate select where
the visit's three-operand subtraction was.

.. list-table:: Pre-layout timing at 2,500 ps
   :header-rows: 1

   * - path
     - slack
   * - register to register (stage select into the channel table)
     - +1,085 ps
   * - input to register (``i_rate_wr_channel`` into the channel table)
     - +202 ps
   * - register to output (``o_desc_pop``)
     - +523 ps
   * - input to output (``i_desc_head`` to ``o_desc_pop``)
     - -372 ps

The input-to-output path takes 872 ps inside the unit. It starts at the
descriptor registers of ``bl_segbuf`` and ends at its queue controls, so in
the full design it is one register-to-register path of about 1,200 ps, and
the 1,000 ps given to each side of the port is not a real budget there.
