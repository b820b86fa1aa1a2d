Link control
============

``bl_link`` brings the link up through the PHY training handshake, runs the
INIT exchange with the far side, decides when DATA may flow and takes the link
into and out of low-power idle. It holds the limits that the peer advertised.
The unit is a small state machine with registered outputs, and every decision
is taken on one received INIT or one event per cycle. One 16-bit timer serves
every state: it paces INITs in INIT, counts the wait in RETRAIN, paces the
send windows in LP and counts idle cycles in ACTIVE.

States
------

.. list-table::
   :header-rows: 1

   * - state
     - ``o_phy_train_req``
     - ``o_tx_enable``, ``o_rx_enable``
     - leaves for
   * - DOWN
     - low
     - low
     - TRAIN in the next cycle. DOWN is the reset state.
   * - TRAIN
     - high
     - low
     - INIT when ``i_phy_train_done`` is high
   * - INIT
     - high
     - high
     - ACTIVE on an agreeing INIT with seen set, RETRAIN on a retrain cause
   * - ACTIVE
     - high
     - high
     - INIT on a peer reset, RETRAIN on a retrain cause, LP after the entry
       delay
   * - RETRAIN
     - low
     - low
     - TRAIN once ``i_phy_train_done`` is low, or after 16 cycles
   * - LP
     - high
     - ``o_tx_enable`` high only in send windows, both low while
       ``i_phy_lp_ack`` is high
     - ACTIVE on a wake cause, INIT on a peer reset, RETRAIN on a retrain
       cause

``o_state`` shows LP only once the PHY has acknowledged the request. Before
that it shows ACTIVE, and ``o_active`` is high in ACTIVE only, so the other
units treat a side that is still waiting for the acknowledge as ACTIVE. The
enables follow the next state, so they fall in the cycle the state leaves
INIT, ACTIVE or LP. Both are also forced low, in the same cycle, while
``i_phy_lp_ack`` is high.
``o_phy_train_req`` is also forced low while ``i_rst_n`` is low.

RETRAIN holds ``o_phy_train_req`` low until the PHY drops
``i_phy_train_done`` or for 16 cycles, whichever comes first, and TRAIN raises
it again and waits for ``i_phy_train_done``. The limit only keeps a side from
waiting forever on a PHY that breaks the interface rule.

A retrain cause is a fall of ``i_phy_train_done``, ``i_replay_limit`` or
``i_retrain_req`` while in INIT, ACTIVE or LP. It pulses ``o_retrain`` and keeps
the fresh and seen flags, so the side comes back as resuming when it had
reached ACTIVE and as fresh otherwise. Causes in DOWN, TRAIN and RETRAIN are
ignored, because the PHY is training anyway.

``i_restart_req`` is taken in every state. It pulses ``o_flush``, makes the
side fresh with seen clear and enters RETRAIN, so the PHY trains again and the
peer sees a fresh INIT with seen clear. It is not counted as a retrain.

Every state other than INIT, ACTIVE and LP clears the heard flag, so a side
shows heard only for INITs taken since it last finished training.

INIT exchange
-------------

In INIT the unit asks ``bl_flit_tx`` for an INIT flit with a pulse on
``o_init_req``. At most one request is outstanding. It is closed by
``i_init_sent`` or by leaving INIT and ACTIVE. The flags ``o_init_fresh``,
``o_init_seen`` and ``o_init_heard`` are levels, and the INIT carries their
values when it is sent. Requests are made:

- on entering INIT,
- when seen is first set and on a peer reset,
- every ``INIT_PERIOD`` (64) cycles while in INIT,
- in ACTIVE, as the answer described below.

An INIT is only looked at in INIT, ACTIVE and LP, and LP treats it as ACTIVE
does. Every such INIT sets heard. Whether it agrees depends on both sides'
flags. An ACTIVE or LP side is resuming.

.. list-table::
   :header-rows: 1

   * - own side
     - received INIT
     - outcome
   * - fresh, seen clear
     - fresh, seen clear
     - agrees
   * - fresh, seen clear
     - fresh, seen set, heard set
     - agrees
   * - fresh, seen clear
     - fresh, seen set, heard clear
     - ignored
   * - fresh, seen clear
     - resuming
     - ignored
   * - fresh, seen set
     - fresh, seen set
     - agrees
   * - fresh, seen set
     - fresh, seen clear
     - flush only
   * - fresh, seen set
     - resuming
     - agrees
   * - resuming
     - resuming
     - agrees
   * - resuming
     - fresh, seen set
     - agrees
   * - resuming
     - fresh, seen clear
     - peer reset

A fresh side with seen clear ignores an INIT with seen set and heard clear
because that INIT may come from the peer's previous epoch. The peer has not
taken an INIT from this side since the last training, and every reset and
restart of this side retrains both sides, so the peer's seen flag, its credit
counts and its expected sequence number may still belong to this side's
state before its reset or restart. The side's own INIT, fresh with seen
clear, makes the peer flush (or take a peer reset), after which the peer's
INITs carry heard and agree.

An agreeing INIT sets seen. One with seen set moves INIT to ACTIVE and clears
fresh. When both the side and the INIT were fresh, the side enters ACTIVE
without a resume. In every other case it pulses ``o_resume`` with
``o_resume_seq`` taken from the INIT's expected sequence number. A side that
was still fresh and completes on a resuming INIT has sent no DATA yet, so the
resume costs nothing, and both sides then continue without a flush.

A peer reset pulses ``o_flush`` and ``o_peer_reset``, makes the side fresh with
seen set (the INIT that caused it already agrees with the new state), returns
an ACTIVE side to INIT and sends an INIT at once. A fresh INIT with seen clear
also reaches a side that is fresh with seen set when the first INITs of a
bring-up cross, or when the peer was reset or restarted while this side was
still fresh. The side cannot tell these apart. It pulses ``o_flush`` without
``o_peer_reset`` and keeps its flags. Nothing on this side has been sent
since its own fresh start, so the flush loses nothing, and it clears DATA that
the peer may have sent before its reset, with the counts of its frees.

``o_credit_enable`` is low while the side is fresh, and ``bl_flit_rx`` takes
no credit counts then, from the header of any flit or from the vector of an
ACK or INIT flit. A fresh side has sent no DATA since its fresh start, whose
flush set its counts to zero, so the counts it needs are zero, and a count of
the peer's previous epoch never reaches the scheduler. From the cycle after
the completing INIT the side is resuming and takes every count.

Answers from ACTIVE
~~~~~~~~~~~~~~~~~~~

An ACTIVE side answers an agreeing INIT with seen set with one INIT, so a lost
final INIT is recovered by the peer's next periodic INIT. A side that enters
ACTIVE in the same message that set its seen flag also sends one INIT, because
the peer has not yet seen seen set.

Every INIT carries the active flag of its sender, and an INIT with active set
is never answered. Two ACTIVE sides that each receive an INIT sent shortly
before the other side went ACTIVE would otherwise answer each other forever. A
lost answer is replaced by the answer to the peer's next periodic INIT.

Receive limits
--------------

``o_local_limits`` is driven from the configuration as it stands and is not
copied in the unit. The peer takes limits only from the INIT that completes
its fresh handshake, so a change of ``RESERVE`` or ``POOL_CAP`` reaches it at
the next fresh handshake. A change made while a fresh handshake is in progress
may or may not be the one the peer takes. Either set is consistent, because
the reservations and their sum change in the same cycle and are sent in the
same beat, and the receiving side itself never checks its own limits (the RX
buffer only needs a free slot). The fields are:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``reserve``
     - ``i_cfg_reserve``
   * - ``pool``
     - ``RX_SLOTS`` (128) minus ``i_cfg_reserve_sum``, the running sum of the
       reservations that the register file keeps
   * - ``pool_cap``
     - ``i_cfg_pool_cap``
   * - ``tunnel_req_depth``, ``tunnel_rsp_depth``
     - ``TUNNEL_FIFO_DEPTH`` (4) with ``TUNNEL_EN``, else 0
   * - ``tunnel_en``, ``time_en``, ``lp_en``
     - the build parameters

The register file keeps every reservation between 1 and 8, so the pool never
goes negative. ``o_peer_limits`` is latched from the INIT that completes a
fresh handshake, whichever kind that INIT is. Only its build options
(``tunnel_en``, ``time_en``, ``lp_en``) are reset to zero, so the other fields
are defined from the first entry to ACTIVE and must not be used before it. A
resuming handshake latches neither set, so every later INIT advertises the
limits that the peer already holds.

Low-power idle
--------------

Low-power idle is built with ``LP_EN`` and enabled by ``i_lp_enable``
(``LP_CTRL.ENABLE``). A side is idle in a cycle when all of these hold:

.. list-table::
   :header-rows: 1

   * - input
     - idle when
   * - ``i_lp_enable``
     - high
   * - ``i_tx_idle``
     - high. Every DATA flit is acknowledged, nothing is granted or in
       assembly, and no ack or credit news is unsent.
   * - ``i_sched_busy``, ``i_ingress_busy``, ``i_tunnel_busy``
     - low
   * - ``i_time_req``
     - low
   * - INIT request
     - none outstanding

An ACTIVE side counts its idle cycles, and any cycle that is not idle or not
in ACTIVE restarts the count. Once the side has been idle for
``i_lp_entry_delay`` consecutive cycles (``LP_CTRL.DELAY``, default 256) it
enters LP. The timer is loaded with ``i_lp_entry_delay`` in every cycle that
restarts the count and counts down while the side is idle, so a new delay is
used from the next cycle that is not idle. ``o_phy_lp_req`` rises in the second LP cycle, provided the side
is still idle in the first, so it rises exactly ``i_lp_entry_delay`` + 1
cycles after the first idle cycle. A delay of 0 behaves as 1. Entry waits one
cycle when an INIT arrives in the last cycle of the count.

The PHY raises ``i_phy_lp_ack`` on both sides only in a cycle after one in
which both sides requested, and only once every beat that either side drove
before that cycle has been delivered. No beats flow while it is high. The
unit drives ``o_tx_enable`` and ``o_rx_enable`` low while ``i_phy_lp_ack`` is
high. The input gates the enables directly because the acknowledge may stay
high for a cycle after the request falls. While the request is high and the
acknowledge is still low, the peer may be sending, so ``o_rx_enable`` stays
high and the receiver keeps taking flits.

A side that requests must keep its ACK refresh going until the PHY
acknowledges. Otherwise a lost credit return deadlocks the link: the peer's
data waits for the credit, so the peer never requests, and the credit is only
sent again by the refresh. The transmitter registers its beats, so a flit
that starts in cycle t drives the PHY in t + 1 and t + 2, and the request must
be low in t and t + 1 to keep the acknowledge off those beats. LP is therefore
split into request and send phases, paced by the INIT timer:

.. list-table::
   :header-rows: 1

   * - LP cycle (from the first LP cycle, modulo 64)
     - ``o_phy_lp_req``
     - ``o_tx_enable``
   * - 0
     - low
     - low
   * - 1 to 59
     - high
     - low
   * - 60 to 63
     - low
     - high
   * - after the acknowledge
     - high
     - low

The request stays low in cycle 0 of each period, so a flit that starts in
the last send cycle has left the PHY port before the request rises again,
and in the first period it rises in the second LP cycle as before. Send
windows stop once the
acknowledge has been seen. Because ``o_state`` shows ACTIVE until then, the
transmitter keeps counting its refresh period and sends a due refresh in the
next window. The flit clears ``i_tx_idle`` in its second cycle, which takes
the side back to ACTIVE. When the window comes in the cycle the acknowledge
rises, the acknowledge falls again in the next cycle and wakes the side in
the usual way.

The ACK refresh can also start a flit in the last ACTIVE cycle without
clearing ``i_tx_idle`` in that cycle. The flit then makes the side busy in the
first LP cycle, before any request, and cancels the entry.

LP returns to ACTIVE, and ``o_phy_lp_req`` falls in the next cycle, as soon
as the side stops being idle, ``i_phy_lp_ack`` falls, or an INIT arrives.
The count then starts again from zero. A received DATA flit is covered by
``i_tx_idle``, because it creates ack news. Ingress data, a tunnel access, a
due TIME flit and transmit work are covered by the other idle inputs. A side
whose data waits for credit is busy, because ``i_sched_busy`` covers every
waiting descriptor. The link resumes without a retrain. Retrain causes, a
peer reset and ``i_restart_req`` are taken in LP as in ACTIVE, so a fall of
``i_phy_train_done`` in LP retrains.

A side may request while its peer does not, because the peer is busy or has
low power disabled. The acknowledge then stays low and beats still flow. DATA
from the peer wakes the side when its flit is checked, and the acknowledgment
goes out at once, so the peer does not wait for its replay timer. When a
credit return from the requesting side was lost, the peer's data waits until
the refresh in the next send window carries the credit.

Because the PHY delivers every beat in flight before it acknowledges, any
``i_lp_entry_delay`` is safe, including values below the PHY latency.

With ``LP_EN`` = 0 the unit never enters LP and ``o_phy_lp_req`` stays low.
The idle inputs and ``i_phy_lp_ack`` are then ignored.

Assertions
----------

The unit checks that INIT requests are made only in INIT and ACTIVE with none
outstanding, that ``o_flush`` comes only with a fresh side outside ACTIVE, that
``o_resume`` comes only in ACTIVE, and that every state change is one of the
transitions in the table above. For low power it checks that
``o_phy_lp_req`` is high only in LP, that it stays low and LP is never entered
with ``LP_EN`` = 0, that both enables are low while ``i_phy_lp_ack`` is high,
that the request is low in every cycle in which the transmitter is enabled
and in the cycle after, and that ``o_tx_enable`` is low once LP is shown.
It also checks that the shared timer stays below one INIT period outside
ACTIVE.

Area
----

.. list-table:: Cell counts of ``bl_link`` alone (``make cells``)
   :header-rows: 1

   * - measure
     - with a local limit copy and a separate idle counter
     - now
   * - generic cells
     - 529
     - 471
   * - ASAP7 cells (``MAP=asap7``)
     - 600
     - 415
   * - flip-flops
     - 218
     - 132

The unit is within the 500 cells planned for it. Most of its flip-flops hold
the peer's limits (88 bits), which only the INIT that completes a fresh
handshake can change.
