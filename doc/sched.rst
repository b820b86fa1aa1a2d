Scheduler
=========

``bl_sched`` chooses the next segment for the transmitter. It grants at most
one segment per cycle from three sources: the oldest descriptor of each stream
channel in the segment buffer, the tunnel request segment and the tunnel
response segment. A stream segment needs a descriptor and a credit. Stream
channels share the link by deficit round-robin weighted by their programmed
rates, and tunnel segments go ahead of them. The unit also holds the sent
credit counts, the ``RATE`` registers and their admission check.

Every choice is made from local registers and from inputs that are registered
in the unit that drives them, so the pick logic is a short path to
``o_desc_pop`` and to the output stage. The chosen segment is
written into a two-entry output stage, and ``o_grant_valid`` comes straight
from its first entry.

Selection
---------

Each cycle the unit makes one pick when the second output entry is free and
``i_flush`` is low. The candidates are taken in this order:

#. A descriptor of a channel that is being flushed (see `Flush`_). Discards
   need no credit and do not wait for ``i_link_active``.
#. A tunnel segment, when ``TUNNEL_EN`` is set, ``i_grant_tunnel_ok`` is
   high, its class has a credit and no tunnel segment is already held in the
   output stage. Requests and responses alternate when both wait.
#. The channel of the current round-robin visit, while it is eligible and its
   deficit is not negative.
#. A new visit, to the next eligible rated channel after the current one.
#. When no rated channel is eligible, the next eligible channel with rate
   zero after the last one served, on a pointer of its own.

A stream channel is eligible when it has a descriptor and a credit (see
`Credits`_) and is not being flushed. While ``i_link_active`` is low, only
discards are picked. The link is checked on the final choice rather than on
each candidate, which keeps ``i_link_active`` off the picker path. The
discard, new-visit and rate-zero cases each have a rotating priority picker
of ``NUM_CHANNELS`` inputs with its own start position. The three run in
parallel, and the case decides afterwards which result is used.

The pick pops the descriptor (``o_desc_pop``) or the tunnel segment
(``o_tun_req_pop``, ``o_tun_rsp_pop``) in the same cycle. The output entry
holds the header fields, the first region word and the discard flag. A
tunnel segment's 12 bytes are held in one clock-gated register, which is why
only one tunnel segment can be in the output stage at a time. This costs
nothing because the transmitter takes at most one tunnel segment per flit.

.. list-table:: Grant fields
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
   * - ``o_grant_data``
     - zero
     - the segment bytes, byte 0 in bits 7:0

Quantum and fairness
--------------------

Each rated channel has a signed deficit counter of 20 bits. A visit starts by
dropping any positive leftover and adding the channel's quantum, and the
first segment of a visit is always granted. Every stream segment granted
during a visit is charged its wire bytes (length + 3). The visit goes on while
the deficit is not negative, and the next pick moves to the next eligible
rated channel. Dropping the leftover at the start of a visit keeps a channel
that was blocked by credits from saving up a burst.

The quantum is ``Q[c] = RATE[c] * 2^s``. The scale ``s`` is the smallest value
from 0 to 6 for which the smallest nonzero rate times ``2^s`` is at least 64
bytes, so a visit always covers a full 59-byte segment and the deficit of a
backlogged channel cannot drift downward. A background scan reads one rate
register per cycle and updates ``s`` every ``NUM_CHANNELS`` cycles. With
every nonzero rate at 64 or more, ``s`` is 0 and the quantum is the rate
itself.

The deficit is charged one cycle after the pick, so the pick sees the
deficit of the current channel without its latest charge and can grant one
segment more than plain deficit round-robin would. The deficit therefore
stays between -118 and ``Q[c]``. For a channel that stays eligible over ``k``
visits, the bytes it receives are within 118 of ``k * Q[c]``. Visits go round
the eligible channels in order, so for two channels ``i`` and ``j`` that stay
eligible over an interval, the served wire bytes ``S`` satisfy
``|S_i / Q_i - S_j / Q_j| <= 1 + 118 / Q_i + 118 / Q_j``.

A visit can hold the link for up to ``Q[c] + 118`` bytes. When the smallest
nonzero rate is far below the others, the scale makes every quantum large,
and shares then converge only over a round of ``sum(Q)`` bytes.

Credits
-------

The unit keeps an 8-bit sent count for every credit class it uses. The credit
in use in a class is ``(sent - i_peer_credit[class]) mod 256``. A stream
segment, zero-length segments included, is charged to one class:

* the channel's reserved class (``c``) while its use is below
  ``i_peer_limits.reserve[c]``,
* otherwise its pool class (``16 + c``) while its use is below
  ``i_peer_limits.pool_cap`` and the pool in use over all channels is below
  ``i_peer_limits.pool``.

The pool bit of the header records which. Tunnel requests use class 32 with
limit ``tunnel_req_depth``, and responses class 33 with ``tunnel_rsp_depth``.
The count is raised at the pick, so segments in the output stage already hold
their credit.

The per-channel checks are registered. Each cycle the unit computes, for every
channel, whether at least one and at least two credits are left in its
reserved class and under its cap. A channel picked in the previous cycle is
judged by the "at least two" flag, because its last pick is not yet in the
registered result. A rise of ``i_peer_credit`` only makes the flags
conservative.

The pool in use is a sum over all channels, computed in three registered
stages (group sums of four channels, total, comparison against the pool).
The total is therefore three cycles old. Pool picks made in the two cycles
that the total has not seen are added to it before the comparison, and the
pick of the previous cycle is covered by an "at least two" flag, as above.
The pool is never overcommitted, whatever ``i_peer_credit`` does.

Flush
-----

``i_flush`` returns the unit to its state after reset, except for the rate
registers and the quantum scale. Sent counts, deficits, pointers and the visit are cleared. A
channel whose last granted segment had no eop is marked for discard. Its
descriptors, including those closed after the flush, are then granted with
``o_grant_discard`` set, no credit and no deficit charge, up to and including
the one with eop. No new packet of that channel is granted before.

Entries that are still in the output stage after the flush cycle are handled
as follows. Stream entries become discards with the pool bit clear, because
their credits belong to the old count. Tunnel entries are dropped. A packet
whose first segment was granted but not yet taken by the transmitter is
therefore discarded whole. A grant taken in the flush cycle itself counts as
taken before the flush.

Admission
---------

A ``RATE`` write arrives as a pulse on ``i_rate_wr`` with the channel and the
value. The old rate is read in that cycle. In the next cycle the new sum
(old sum - old rate + new rate) is compared with ``RATE_CAP`` (5,734). If it
fits, the rate register and the sum are written. ``o_rate_wr_done`` pulses two
cycles after the request, with ``o_rate_wr_ok`` showing the result. A refused
write, or a write to a channel at or above ``NUM_CHANNELS``, changes nothing.
A new write must not arrive before the previous one is answered, which the
APB interface ensures.

.. list-table:: Rate outputs
   :header-rows: 1

   * - signal
     - reset
     - meaning
   * - ``o_rate[c]``
     - 0
     - programmed rate of channel ``c`` in bytes per 256 cycles, registered
   * - ``o_rate_sum``
     - 0
     - sum of all rates, registered, never above 5,734
   * - ``o_rate_wr_done``
     - 0
     - pulse two cycles after ``i_rate_wr``
   * - ``o_rate_wr_ok``
     - 0
     - result of the last write, valid with ``o_rate_wr_done``

``o_busy`` is registered and is high while a descriptor or a tunnel segment
waits or the output stage holds a grant.

Timing and area
---------------

The paths that set the clock are these:

* The pick: registered eligibility flags, the rotating pickers in parallel
  with the case priority, the selection of one picker result, and the one-hot
  multiplexer of the descriptor fields into the output stage or out to
  ``o_desc_pop``.
* The deficit charge: a read multiplexer of the deficit and the rate, the
  quantum shift and one three-operand addition of 20 bits.
* The pool sum: an 8-bit subtraction and two additions per stage.

The per-channel deficit and rate registers and the tunnel data register are
loaded through ``bl_clock_gate``.

A pre-layout check of the unit alone was run with Yosys (ABC mapping with
buffering and sizing to a 2,500 ps target) and OpenSTA on the ASAP7 RVT slow
corner, with 500 ps of input and output delay assumed on every port and ideal
clocks.

.. list-table:: Pre-layout results, full size
   :header-rows: 1

   * - measure
     - result
   * - cells after mapping, without sizing
     - 7,385 (1,245 flip-flops, 33 clock gates)
   * - worst slack, input to register (``i_desc_valid``)
     - +356 ps
   * - register to register slack
     - +640 ps
   * - register to output slack (``o_desc_pop``)
     - +595 ps

The cell count is far above the 2,000 cells planned for this unit. Most of it
comes from the 34 sent counters with their subtractors and comparators, the
pool adder tree, the 16 deficit counters and the 16 rate registers. The
path from ``i_desc_valid`` to ``o_desc_pop`` starts and ends in ``bl_segbuf``,
so its input and output budgets must be agreed with that unit.
