Register file
=============

The APB4 register file is ``bl_tunnel_regs`` inside ``bl_tunnel``. The map
itself is in the interface specification (Register map). This page gives what
the implementation adds to it.

Access timing
-------------

The completer takes one access at a time. The setup phase decodes the address
and registers the response, so an ordinary access completes in its first
access cycle with no wait state. A write takes effect at the end of that
cycle, and read data is sampled in the setup phase.

The ``RATE[c]`` registers of built channels sit in ``bl_sched``, which reads
them through the one select it also uses for scheduling, so every access to
them waits for the scheduler. ``o_rate_wr`` pulses in the first access cycle
with the channel, PWDATA bits 12:0 and PSTRB bits 1:0. A read is sent the
same way with both strobes clear, which stores the rate unchanged. The
scheduler merges the strobed bytes with the old rate, runs the admission
check and answers with ``i_rate_wr_done``, ``i_rate_wr_ok`` and the old rate
on ``i_rate_old``, which read data takes in the cycle of the answer. PREADY
stays low until that answer, and the access completes in the cycle after it,
with PSLVERR set when ``i_rate_wr_ok`` was low. A refusal also sets
``IRQ_STATUS`` bit 8 in the cycle of the answer. The number of wait states is
therefore the scheduler's answer time plus one.

PREADY is low while ``i_rst_n`` is low and after reset until an access
arrives. An access whose setup phase falls in the first cycle after reset is
served normally.

Errors and refused writes
-------------------------

.. list-table::
   :header-rows: 1

   * - access
     - outcome
   * - any address not in the map, or one with bit 1 or 0 set
     - PSLVERR, no effect, read data zero
   * - write of 0 to ``HOLD_CYCLES`` with strobe 0 set
     - PSLVERR, register unchanged
   * - write to ``RESERVE[c]`` of a built channel with strobe 0 set and a
       value outside 1 to 8
     - PSLVERR, register unchanged
   * - write to ``RATE[c]`` of a channel that is not built
     - PSLVERR at once, the scheduler is not asked
   * - write to ``RATE[c]`` refused by the admission check
     - PSLVERR, register unchanged, ``IRQ_STATUS`` bit 8 set
   * - write to a read-only register (``ID``, ``BUILD``, ``LINK_STATUS``,
       ``RATE_SUM``, ``TIME_OFFSET_LO``, ``TIME_OFFSET_HI``,
       ``LINK_DELAY``)
     - no effect, no error
   * - read of ``LINK_CTRL``
     - zero, no error

A write to a read-write register updates only the bytes whose PSTRB bit is
set. The checks above look at the value that the write would store, so a
write that leaves the checked byte unstrobed is accepted. A ``LINK_CTRL``
request needs strobe 0. A write to ``IRQ_STATUS`` clears only bits in strobed
bytes. Counter clears ignore the strobes and the data.

With ``NUM_CHANNELS`` below 16, ``RATE[c]`` and ``RESERVE[c]`` of a channel
that is not built read as zero. Writes to such a ``RESERVE[c]`` complete
without error and change nothing, and the configuration carries a reservation
of zero for the channel.

Counters and interrupt
----------------------

The eleven counters are 16 bits wide and stop at 0xFFFF. A write to a
counter in the cycle an event arrives clears it, and that event is lost. An
event on an ``IRQ_STATUS`` bit in the cycle a write clears it leaves the bit
set. ``o_irq`` is registered, so it follows a change of ``IRQ_STATUS`` or
``IRQ_ENABLE`` one cycle later. ``o_err_count`` and ``o_replay_count`` are the
``CNT_CRC_ERROR`` and ``CNT_REPLAY`` registers themselves.

.. list-table:: Counter and interrupt sources
   :header-rows: 1

   * - source
     - counter
     - ``IRQ_STATUS`` bit
   * - ``i_events.crc_error``
     - ``CNT_CRC_ERROR``
     - 0
   * - ``i_events.seq_error``
     - ``CNT_SEQ_ERROR``
     - 1
   * - ``i_events.dup_flit``
     - ``CNT_DUP_FLIT``
     - none
   * - ``i_events.proto_error``
     - ``CNT_PROTO_ERROR``
     - 2
   * - ``i_events.seg_drop``
     - ``CNT_SEG_DROP``
     - 3
   * - ``i_events.replay``
     - ``CNT_REPLAY``
     - 4
   * - ``i_events.retrain``
     - ``CNT_RETRAIN``
     - 5
   * - ``i_events.peer_reset``
     - ``CNT_PEER_RESET``
     - 6
   * - tunnel timeout
     - ``CNT_TUNNEL_TIMEOUT``
     - 7
   * - stale tunnel response
     - ``CNT_TUNNEL_STALE``
     - none
   * - dropped TIME flit
     - ``CNT_TIME_DROPPED``
     - none
   * - admission refused
     - none
     - 8

Configuration
-------------

``o_cfg`` carries every read-write field straight from its register, so a
write is visible to the other units in the cycle after the access completes.
The registers reset to the values in the map. Each byte of a register is
clock-gated through ``bl_clock_gate`` and loads only when it is written, so
the fields carry no hold multiplexers. ``LINK_CTRL`` writes pulse
``o_retrain_req`` and ``o_restart_req`` in the cycle after the access
completes.

``o_cfg.reserve_sum`` is the sum of all ``RESERVE[c]`` registers, kept in a
register of its own. An accepted write to ``RESERVE[c]`` with strobe 0 set
adds the new value and takes off the old one, which the read select already
holds during the access. ``bl_link`` takes the advertised pool from it, so
the sixteen reservations are never added up in one cycle. It resets to 4
times ``NUM_CHANNELS``.

Read data comes from one select over every readable field except
``RATE[c]``, registered in the setup phase.

``BUILD.SEQ_WIDTH`` reports ``bl_pkg::SEQ_WIDTH``, because ``bl_tunnel`` has
no sequence-width parameter. ``LINK_STATUS`` shows ``i_link_state`` and the
build options of the peer from ``i_peer_limits``, which read zero until the
first fresh handshake completes.

Tunnel and time transfer
------------------------

The register tunnel is described in ``doc/tunnel.rst``. Its timeout and stale
counts feed ``CNT_TUNNEL_TIMEOUT`` and ``CNT_TUNNEL_STALE``. With
``TUNNEL_EN`` at zero, every access on the subordinate port completes with
SLVERR and reads return zero. Time transfer is described in ``doc/time.rst``.
It drives ``TIME_OFFSET_LO``, ``TIME_OFFSET_HI``, ``LINK_DELAY`` and
``CNT_TIME_DROPPED``, all of which read zero with ``TIME_EN`` at zero.
