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
   * - ``i_init_valid``
     - in
     - good INIT flit from ``bl_flit_rx``, which replaces the message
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

A good TIME flit is worked through by one shared 32-bit adder over 19 steps,
the low half of each 64-bit sum in one step and the high half, with the
registered carry, in the next. The flit's measurement ``m_out``, its frame
time, its stamp and its capture time are read from the ports throughout,
because ``bl_flit_rx`` holds them in its payload register until the next good
INIT or TIME flit, so the unit keeps no copy. A good INIT flit
(``i_init_valid``) therefore ends the steps in its own cycle, and the flit
that was being worked on keeps only the results it had finished. A new TIME
flit restarts the steps at step 0 in the same way. Only the previous frame
time is a register of the unit, loaded in the last step of a flit whose steps
ran to the end. ``m_in`` is the capture time minus
the received stamp, and ``lag`` is ``i_time`` minus the capture time in the
cycle of ``i_time_valid`` (low 8 bits) plus 14.

.. list-table:: Steps, 0 in the cycle of ``i_time_valid``
   :header-rows: 1

   * - steps
     - sum
     - result
   * - 0, 1
     - stamp minus capture time, less one
     - its complement is ``m_in``, stored as the own measurement
   * - 2, 3
     - ``m_out - m_in``
     - accumulator
   * - 4, 5
     - plus ``ASYM_CORRECTION``
     - shifted right by one into ``o_time_offset`` when ``m_out`` was valid
   * - 6, 7
     - frame time plus ``PULSE_OFFSET``
     - accumulator
   * - 8, 9
     - minus ``o_time_offset``
     - accumulator
   * - 10, 11
     - minus the capture time
     - accumulator
   * - 12, 13
     - minus ``lag``
     - the countdown value, loaded when it fits in 34 bits and an offset is
       known
   * - 14
     - low halves of ``m_in + m_out``
     - bits 32:1 into ``LINK_DELAY`` when ``m_out`` was valid
   * - 15, 16
     - frame time minus the previous frame time
     - high half tested for zero
   * - 17, 18
     - low half minus ``FRAME_PERIOD``, then minus half of it
     - the two carries give the drop check

The step table picks the two adder operands from eight and fourteen sources
through one-hot AND-OR selects, which map to fewer cells than index
multiplexers. The accumulator, the own measurement, ``o_time_offset`` and
``LINK_DELAY`` are each loaded through a clock gate. The own measurement is
written whole in step 1, so a TIME flit sent in any cycle carries one
consistent value.

The countdown takes its value from the cycle after step 13, so a target
``lag`` cycles after the capture time lands on a countdown of zero. Because
``lag`` is measured rather than assumed, the pulse does not depend on the
receiver's capture latency.

Pulse generation
----------------

The pulse comes from a 34-bit signed countdown of the cycles left to the next
target. Each cycle it falls by one, and when it is zero or negative it is
advanced by ``FRAME_PERIOD - 1`` instead, which moves the target on by one
period. ``FRAME_PERIOD - 1`` is registered from the configuration, and one
34-bit adder makes both moves by adding either all ones or that value. The
zero flag is registered from the next value, so the pulse is decoded from
flops only. A pulse in the cycle after a pulse is suppressed, which can only
happen when a new schedule lands one cycle after the old one. A countdown that
is negative after loading (a target already passed) catches up by one period
per cycle without pulsing. A target that falls within those cycles is not
pulsed, which can happen only when the countdown is loaded with
``-FRAME_PERIOD`` or less.

A load replaces the countdown only when the 64-bit lead fits in 34 bits.
Otherwise the running schedule continues, which keeps a stale frame time from
a long link outage from upsetting it. Nothing is pulsed before the first
offset is known, which needs one TIME flit each way before the flit that
carries a valid ``m_out``.

With the receiver's capture lag of 3 cycles, the running schedule pulses
every target up to the capture time plus 16 and the new one from the capture
time plus 17, so a load that agrees with the running schedule neither repeats
nor skips a pulse.

Dropped flits
-------------

``bl_flit_rx`` drops a TIME flit with a bad CRC without reporting its kind,
so a loss is inferred from the frame times. When a good TIME flit carries a
frame time more than 1.5 x ``FRAME_PERIOD`` after that of the previous good
TIME flit, and the link has stayed ACTIVE in between, ``o_time_dropped``
pulses once. Several flits lost in a row therefore count as one. A far die
that skips frame pulses, or runs with a longer frame period, is counted the
same way.

The drop check runs in the last steps, so a flit whose steps are cut short by
a good TIME or INIT flit is not checked itself, and the next TIME flit is not
checked either, because the previous frame time was not updated. Far frame
pulses are normally millions of cycles apart, and every flit is worked
through in full when good TIME flits arrive at least 19 cycles apart and no
INIT flit arrives in between. INIT flits arrive only while the link
initializes and as the single answer to the last INIT of an ACTIVE side.
