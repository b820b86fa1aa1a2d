Link control
============

``bl_link`` brings the link up through the PHY training handshake, runs the
INIT exchange with the far side, and decides when DATA may flow. It holds the
receive limits that this side advertises and the limits that the peer
advertised. The unit is a small state machine with registered outputs, and
every decision is taken on one received INIT or one event per cycle.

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
     - INIT on a peer reset, RETRAIN on a retrain cause
   * - RETRAIN
     - low
     - low
     - TRAIN once ``i_phy_train_done`` is low, or after 16 cycles
   * - LP
     - not entered
     - not entered
     - not built yet

``o_active`` is high in ACTIVE only. The enables follow the next state, so
they fall in the cycle the state leaves INIT or ACTIVE. ``o_phy_train_req`` is
also forced low while ``i_rst_n`` is low.

RETRAIN holds ``o_phy_train_req`` low until the PHY drops
``i_phy_train_done`` or for 16 cycles, whichever comes first, and TRAIN raises
it again and waits for ``i_phy_train_done``. The limit serves PHYs that stay
trained through a short request drop. Such a PHY is taken as trained at once,
and the side goes back to INIT without a new training. A PHY that drops
``i_phy_train_done`` only after more than 16 cycles causes a second retrain.

A retrain cause is a fall of ``i_phy_train_done``, ``i_replay_limit`` or
``i_retrain_req`` while in INIT or ACTIVE. It pulses ``o_retrain`` and keeps
the fresh and seen flags, so the side comes back as resuming when it had
reached ACTIVE and as fresh otherwise. Causes in DOWN, TRAIN and RETRAIN are
ignored, because the PHY is training anyway.

``i_restart_req`` is taken in every state. It pulses ``o_flush``, makes the
side fresh with seen clear and enters RETRAIN, so the PHY trains again and the
peer sees a fresh INIT with seen clear. It is not counted as a retrain.

INIT exchange
-------------

In INIT the unit asks ``bl_flit_tx`` for an INIT flit with a pulse on
``o_init_req``. At most one request is outstanding. It is closed by
``i_init_sent`` or by leaving INIT and ACTIVE. The flags ``o_init_fresh`` and
``o_init_seen`` are levels, and the INIT carries their values when it is sent.
Requests are made:

- on entering INIT,
- when seen is first set and on a peer reset,
- every ``INIT_PERIOD`` (64) cycles while in INIT,
- in ACTIVE, as the answer described below.

An INIT is only looked at in INIT and ACTIVE. Whether it agrees depends on
both sides' flags:

.. list-table::
   :header-rows: 1

   * - own side
     - received INIT
     - outcome
   * - fresh
     - fresh
     - agrees
   * - resuming
     - resuming
     - agrees
   * - resuming
     - fresh, seen set
     - agrees
   * - fresh, seen set
     - resuming
     - agrees
   * - resuming or ACTIVE
     - fresh, seen clear
     - peer reset
   * - fresh, seen set
     - fresh, seen clear
     - flush only
   * - fresh, seen clear
     - resuming
     - ignored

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
bring-up cross, or when the peer was reset after completing its half of the
handshake. The side cannot tell these apart. It pulses ``o_flush`` without
``o_peer_reset`` and keeps its flags. Nothing on this side has been sent
since its own fresh start, so the flush loses nothing, and it clears DATA that
the peer may have sent before its reset.

Answers from ACTIVE
~~~~~~~~~~~~~~~~~~~

An ACTIVE side answers an agreeing INIT with seen set with one INIT, so a lost
final INIT is recovered by the peer's next periodic INIT. A side that enters
ACTIVE in the same message that set its seen flag also sends one INIT, because
the peer has not yet seen seen set.

Two ACTIVE sides that each receive an INIT sent shortly before the other side
went ACTIVE would otherwise answer each other forever. An answer therefore
starts a hold-off of ``2 * INIT_PERIOD`` (128) cycles, in which further answers
are dropped. The hold-off must exceed the INIT round trip. A lost answer is
replaced by the answer to a later periodic INIT, which costs at most three
INIT periods.

Receive limits
--------------

``o_local_limits`` is latched when a fresh handshake starts (on entering INIT
fresh, or on a peer reset) and is not latched again until the side is made
fresh again, so retrains inside a fresh handshake keep it. The fields are:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``reserve``
     - ``i_cfg_reserve``
   * - ``pool``
     - ``RX_SLOTS`` (128) minus the sum of ``i_cfg_reserve``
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

Low-power idle is not built yet. The unit never enters LP and drives
``o_phy_lp_req`` low in every build. ``i_phy_lp_ack``, ``i_lp_enable``,
``i_lp_entry_delay`` and the idle inputs (``i_tx_idle``, ``i_sched_busy``,
``i_ingress_busy``, ``i_tunnel_busy``, ``i_time_req``) are not used.

Assertions
----------

The unit checks that INIT requests are made only in INIT and ACTIVE with none
outstanding, that ``o_flush`` comes only with a fresh side outside ACTIVE, that
``o_resume`` comes only in ACTIVE, that LP is never entered, that every state
change is one of the transitions in the table above, and that
``o_phy_train_req`` is low in reset.
