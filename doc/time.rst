Time transfer
=============

Time transfer is built in ``bl_tunnel_time`` and placed inside ``bl_tunnel``
when ``TIME_EN`` is set. It asks ``bl_flit_tx`` for a TIME flit after every
local frame pulse, takes the good TIME flits delivered by ``bl_flit_rx``,
computes the offset between the two time counters and the link delay, and
reproduces the far die's frame pulse on the local time base. The behaviour
seen at the ports and the formulas are given in the interface specification
(Time transfer). With ``TIME_EN`` at 0 the unit is not built, no TIME flit is
requested, and ``o_remote_frame_pulse``, ``o_time_offset``, ``LINK_DELAY``
and ``CNT_TIME_DROPPED`` stay zero.

.. list-table:: Ports
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``i_time``, ``i_frame_pulse``
     - in
     - local time and frame pulse
   * - ``i_link_active``
     - in
     - link state is ACTIVE, used only by the drop count
   * - ``i_frame_period``, ``i_pulse_offset``, ``i_asym_correction``
     - in
     - ``FRAME_PERIOD``, ``PULSE_OFFSET`` and ``ASYM_CORRECTION``
   * - ``o_time_req``, ``o_time_msg``, ``i_time_sent``
     - out, out, in
     - TIME flit request to ``bl_flit_tx``
   * - ``i_time_valid``, ``i_time_rx_msg``, ``i_time_capture``
     - in
     - good TIME flit from ``bl_flit_rx`` with its capture time
   * - ``o_remote_frame_pulse``, ``o_time_offset``
     - out
     - the recovered pulse and the offset (far time minus local time)
   * - ``o_link_delay``, ``o_time_dropped``
     - out
     - ``LINK_DELAY`` and the event for ``CNT_TIME_DROPPED``

Sending
-------

A frame pulse loads ``i_time`` into the frame time register and raises
``o_time_req``, which falls in the cycle after ``i_time_sent``. The message
holds the frame time, the latest own measurement and its valid bit. The
transmit stamp field is left at zero because ``bl_flit_tx`` writes the stamp
into the flit itself. A second frame pulse before the flit has gone replaces
the frame time, and one flit is sent.

Receiving
---------

The 64-bit sums are split into 32-bit halves, with the carry or borrow of the
low half registered and used by the high half one cycle later. No stage
holds more than one 32-bit addition in series. ``m_in`` is the capture time
minus the received stamp and ``m_out`` the received measurement. Stage 1 is
the cycle in which ``i_time_valid`` is high, three cycles after the capture.

.. list-table:: Pipeline
   :header-rows: 1

   * - stage
     - work
   * - 1
     - low halves of ``m_in``, of ``m_out + ASYM_CORRECTION``, of frame time
       plus (``PULSE_OFFSET`` - 5) and of the frame time step since the last
       flit
   * - 2
     - high halves of the above. ``m_in`` is stored as the own measurement.
       Low halves of ``m_out + ASYM_CORRECTION - m_in`` and ``m_in + m_out``
   * - 3
     - high half of the difference, low half of the lead (the pulse target
       before the offset, minus ``i_time``), drop check
   * - 4
     - ``o_time_offset`` and ``LINK_DELAY`` loaded when ``m_out`` was valid,
       high half of the lead
   * - 5, 6
     - low and high halves of the lead minus ``o_time_offset``
   * - 7
     - countdown loaded

The lead is taken against ``i_time`` in stage 3 and the countdown runs from
the cycle after stage 7, five cycles later, so 5 is taken off ``PULSE_OFFSET``
in stage 1. Because TIME flits arrive at most every second cycle, each stage
register is read only in the next cycle or the one after, and no stage needs a
hold register.

Pulse generation
----------------

The pulse comes from a 34-bit signed countdown of the cycles left to the next
target. Each cycle it falls by one, and when it is zero or negative it is
advanced by ``FRAME_PERIOD - 1`` instead, which moves the target on by one
period. The zero flag is registered from the next value, so the pulse is
decoded from flops only. A pulse in the cycle after a pulse is suppressed,
which can only happen when a new schedule lands one cycle after the old one. A
countdown that is negative after loading (a target already passed) catches up
by one period per cycle without pulsing.

A load replaces the countdown only when the 64-bit lead fits in 34 bits.
Otherwise the running schedule continues, which keeps a stale frame time from
a long link outage from upsetting it. Nothing is pulsed before the first
offset is known, which needs one TIME flit each way before the flit that
carries a valid ``m_out``.

The running schedule pulses every target up to the cycle before the load
(capture + 9), and the new one from capture + 10, so a load that agrees with
the running schedule neither repeats nor skips a pulse.

Dropped flits
-------------

``bl_flit_rx`` drops a TIME flit with a bad CRC without reporting its kind,
so a loss is inferred from the frame times. When a good TIME flit carries a
frame time more than 1.5 x ``FRAME_PERIOD`` after that of the previous good
TIME flit, and the link has stayed ACTIVE in between, ``o_time_dropped``
pulses once. Several flits lost in a row therefore count as one. A far die
that skips frame pulses, or runs with a longer frame period, is counted the
same way.
