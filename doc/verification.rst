Verification
============

The top-level testbench ``tb_top`` connects two ``bl_d2d`` instances, die A
and die B, through a PHY model and drives every port of both from bus
functional models. Expected values come from one transaction-level reference
model and one wire monitor, both written from the interface specification.
The design is never consulted for an expected value.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``dv/tb/tb_top.sv``
     - both instances, the BFMs, reset sequencing, the checks of ports in
       reset and the tests
   * - ``dv/tb/bl_tb_pkg.sv``
     - stimulus generation, the reference model ``bl_stream_model``, the wire
       monitor ``bl_flit_monitor`` and CRC-32
   * - ``dv/tb/bl_phy_model.sv``
     - 8 lanes of 32 bits each way with fixed latency, bit flips, training and
       the low-power handshake
   * - ``dv/tb/bl_axis_source.sv``, ``dv/tb/bl_axis_sink.sv``
     - one per stream port, with random gaps and random backpressure
   * - ``dv/tb/bl_apb_master.sv``
     - APB4 manager, one access at a time. With ``read_pwdata_noise`` set,
       PWDATA of a read takes a new value in its first access cycle and in
       every wait state.
   * - ``dv/tb/bl_axil_manager.sv``, ``dv/tb/bl_axil_subordinate.sv``
     - AXI4-Lite manager on the subordinate port and a subordinate model on
       the manager port. The manager runs one access at a time from a task,
       or in queued mode issues a list of accesses in order, with a read and
       a write overlapping, random W delay and random RREADY and BREADY. The
       subordinate serves one read and one write at a time with random ready
       and response delay (none by default), can hold the next read for a
       set number of cycles, logs every access it serves and answers a read
       of address ``a`` with ``a ^ 0x5A5A0000``. In hold-W mode
       (``hold_w_run``) the manager raises write address ``k`` at cycle
       ``4k``, or once the previous one was taken, and a read address two
       cycles later, and raises the write's WVALID only after the R
       handshake of that read. Tasks ``set_valids`` and ``set_fields`` set
       the valids and payloads at once, for a test that changes them within
       one cycle. In channel mode (``channel_start``) AW, W and AR each show
       their own list of items, each from a given cycle until its
       handshake, so a write's address can come before its data
       (``write_address_first``), after it (``write_data_first``), or the
       valids can be fully independent (``push_aw``, ``push_w``,
       ``push_ar``). BREADY and RREADY stay high in that mode. The
       subordinate can also hold the next write's response for a set
       number of cycles.

Every run starts from random initial state (``--x-initial unique`` and
``+verilator+rand+reset+2``) with assertions on. Every random choice comes
from a per-port xorshift generator seeded from ``+seed``, so a run repeats
exactly. ``i_time`` is a free-running counter on each die with different
start values, and ``i_frame_pulse`` stays low unless a test drives it. A test
can stretch one low phase of the clock by ``clock_hold`` time steps, so that
it can change inputs and sample outputs several times within one cycle.

Both instances are held in reset for 20 cycles and released in the same
cycle. Every reset release, at start-up or in a test, is followed by an APB
read of ``ID`` whose setup phase is the first cycle out of reset, and any
source with a packet queued offers its first beat in that cycle. At every
clock edge that samples ``i_rst_n`` low, an assertion requires ``TREADY``,
egress ``TVALID``, ``PREADY``, every AXI4-Lite ready and valid output,
``o_phy_tx_valid``, ``o_phy_train_req`` and ``o_phy_lp_req`` of that die to
be low.

PHY model
~~~~~~~~~

A beat that is on ``o_phy_tx_data`` at one clock edge is sampled by the other
die ``L`` edges later. ``L`` is 8 in each direction and is set by
``+phy_latency_ab=`` and ``+phy_latency_ba=`` (1 to 64).

.. list-table::
   :header-rows: 1

   * - behaviour
     - rule in the model
   * - training
     - the link is trained only while both sides hold ``o_phy_train_req``
       high and neither is in reset. ``i_phy_train_done`` of a side then
       rises 16 cycles later (``+train_delay=``), plus a per-side skew
       (``+train_skew_a=``, ``+train_skew_b=``), so the two sides can leave
       training at different times. A reset or a request drop of either side
       lowers both and discards the beats in flight.
   * - forced retrain
     - task ``force_retrain(cycles)`` holds ``train_done`` low on both sides
       and discards the beats in flight
   * - bit flips
     - task ``flip(direction, beats_ahead, mask)`` XORs ``mask`` into a chosen
       future beat
   * - flit corruption
     - function ``corrupt_beat(direction, beat, mask)`` XORs ``mask`` into a
       beat that is still in the line, found by its number among the valid
       beats of that direction
   * - INIT rewrite
     - ``init_clear[direction]`` clears those bits of INIT payload byte 0 and
       recomputes the CRC. A flit whose CRC was already wrong is passed
       unchanged.
   * - seen INIT loss
     - with ``corrupt_seen_init[direction]`` set, every INIT flit with the
       seen flag set gets a flipped CRC bit. The INIT kind and flag
       positions are looked up in one group of functions of the model
       (``is_init``, ``init_flags``, ``init_seen``, ``init_fresh``), which
       the tests also use.
   * - kind rewrite
     - the next ``kind_rewrites[direction]`` flits of kind
       ``kind_from[direction]`` get kind ``kind_to[direction]``, with the CRC
       recomputed, so the receiver sees a well-formed flit of an unknown kind
   * - low power
     - ``i_phy_lp_ack`` rises on both sides once both request, every beat in
       flight has been delivered and neither side drives a beat, and at the
       earliest one cycle after both requests. It falls one cycle after either
       request falls. An assertion checks that no beat is delivered while it
       is high.
   * - dropped beats
     - a beat sent while the sender's ``train_done`` is low or its
       ``lp_ack`` is high is not delivered. The wire monitor accepts such
       beats only in the two cycles after ``train_done`` falls.

Error injection
~~~~~~~~~~~~~~~

Directed errors are chosen from what the wire monitor decoded on the
transmit side. A rule names the direction and any of: flit kind, sequence
number, the NAK bit, a DATA flit holding an eop segment of a given channel,
its piece count, and whether replays count. It skips a number of matching
flits and then corrupts a number of them. The testbench flips bit 224 (a CRC
bit) of beat 1 of each chosen flit half a cycle after the beat entered the
line, so the receiver drops the flit whole and the sender's view is
unchanged. Random errors call ``flip`` after a valid beat with probability
one in ``+error_rate=`` and flip one random bit, or two in a quarter of the
cases.

Reference model
~~~~~~~~~~~~~~~

Every beat accepted at an ingress port is added to a packet record of that
channel: the kept bytes in order, the TUSER of the first beat, and for each
byte the acceptance cycle and whether it was the last kept byte of its beat.
Egress beats are collected until TLAST and then matched against the oldest
outstanding record of the channel. A packet passes when its bytes and TUSER
equal the record exactly. Anything else is reported with the test, seed,
cycle, direction, channel, packet number, expected and seen lengths and the
first differing byte.

Each egress beat is also checked on its own:

- TKEEP is set from byte 0 upward with no gaps.
- TKEEP is zero only on a TLAST beat.
- TUSER is the same on every beat of a packet.
- A packet of null beats only arrives as exactly one beat.
- A TKEEP-zero TLAST beat ends a packet with data only when that packet's
  last ingress beat was null, or after a reset (below).
- A beat held with TVALID high and TREADY low does not change or disappear.

At the end of every test all sources have emptied their queues, every
outstanding packet has arrived (a drain watchdog fails the test otherwise),
no egress port is inside a packet, and 700 further cycles show no extra
packet. The report prints per direction and channel the packets sent,
received, lost and cut short, and the bytes delivered. After the credit check
every test reads the eleven counters of both dies and prints them, so the
cover points below see every counter's final value.

Wire monitor
~~~~~~~~~~~~

The monitor watches ``o_phy_tx_valid`` and ``o_phy_tx_data`` of each die
before the PHY model. It checks:

- beat 1 of a flit follows beat 0 in the next cycle, and no beat 0 is sent
  while ``train_done`` is low or ``lp_ack`` is high
- the CRC-32 of every flit
- the header: kind 1 to 4, reserved bits zero, seq zero outside DATA flits,
  credit class 0 to 33
- the zero bytes of ACK, INIT and TIME payloads
- the segment stream across DATA flits: headers at offsets 0 to 53, channel
  0 to 17 or 31, length at most 56, reserved bits zero, tunnel segments not
  straddling
- at most three pieces per DATA flit, and a piece debt of at most one
- a replayed DATA flit (a seq already sent) carries the same payload as the
  original

For the directed tests it also counts segment headers per payload offset
(stream segments, and tunnel segments by kind), stream segments whose header
sits at offset 53 with data (a first piece with no data), payload words that
hold data of two stream pieces, DATA flits by piece count, new three-piece
flits sent right after a replay that held two three-piece flits, and data
bytes per channel.

With ``record_requests`` set it logs every tunnel request segment (tag, kind,
address and write data) with the cycle in which its DATA flit first started
on the wire. Every valid beat 0 counts as a start, also one that the PHY
drops after ``train_done`` falls, so a flit cut by a training drop keeps the
cycle of its first beat 0 when it is sent again.

It counts the segments sent per credit class since the sender's last fresh
INIT, and keeps the latest cumulative freed count that each die advertises
per class (header field, ACK vector or INIT vector). At the end of every test
the two must agree modulo 256 for all 34 classes in both directions, which
shows that no credit leaked. The monitor also measures payload efficiency
over a window (segment data bytes in DATA flits divided by 56 per DATA
flit, replays included).

AXI4-Lite port rules
~~~~~~~~~~~~~~~~~~~~

In the tests of the subordinate port's acceptance rules a checker watches the
port of die A at every clock edge and follows its state from the handshakes
alone. An access is held from its acceptance (for a write, from the
handshake of its first half) until its response is raised on B or R, and at
most four are held. The checker expects these readies in each cycle, from
the state at the start of the cycle:

.. list-table::
   :header-rows: 1

   * - free accesses
     - AWREADY and WREADY of a new write
     - ARREADY
   * - two or more
     - high
     - high
   * - one, a write (AWVALID and WVALID) seen waiting in the previous cycle
       and no read
     - high
     - low
   * - one, otherwise
     - high only when a write and a read were both seen waiting and an
       accepted read still waits to be queued
     - high unless an accepted read waits to be queued
   * - none
     - low
     - low

While a write's address is held AWREADY is low and WREADY high, and while
its data is held WREADY is low and AWREADY high. A response raised in the
cycle may already count as free, a read accepted in either of the two
previous cycles may still wait to be queued, and a write accepted in one of
the three previous cycles may still wait to be queued with AWREADY and
WREADY low, so the checker accepts either outcome in those cycles. It prints each kind of fault once. A write is
accepted in the cycle its second half is taken and is queued ahead of a read
accepted in the same cycle. Responses must come in the order of acceptance
with OKAY and the far model's read data, and the far manager port must issue
every accepted access once, in the same order, with its write data.

Running
-------

``make top`` compiles the testbench once into ``build/top/obj`` and runs
every line of ``dv/tests/top_tests.txt`` (``name seed [plusargs]``) through
``scripts/run_top.sh``, two at a time. A test passes only when the binary
exits with status 0 and prints ``TEST PASSED``. A time-out (600 s), a crash
or a missing binary is a failure. Each test prints one line ``PASS``,
``FAIL``, ``KNOWN FAIL`` or ``KNOWN ISSUE NOW PASSES``, and the target fails
on any ``FAIL``. Logs go to ``build/top/<name>_<seed>.log`` and every
``RESULT`` line to ``build/top/results.txt``.

.. list-table::
   :header-rows: 1

   * - variable
     - use
   * - ``TESTS="reset_a latency"``
     - run only the named tests
   * - ``TOP_GEN="-GTUNNEL_EN=0"``
     - build both instances without an option (``TIME_EN``, ``LP_EN`` alike)
   * - ``TOP_GEN="-GTUNNEL_EN_B=0"``
     - build die B alone without the tunnel (``TUNNEL_EN_A`` alike)
   * - ``TOP_JOBS``, ``TOP_TIMEOUT``
     - parallel runs and the time-out per run in seconds

A run can be repeated by hand with
``build/top/obj/tb_top +test=reset_a +seed=12 +verilator+seed+12
+verilator+rand+reset+2``. ``+max_cycles=`` changes the cycle watchdog
(200,000 by default).

A line of ``dv/tests/known_issues.txt`` (``name | message | reason``) names a
test with a known issue and the error message that the issue produces, as an
extended regular expression that must match the whole text after ``ERROR
cycle N:``. A failing run of that test is a ``KNOWN FAIL`` only when it ends
normally (exit status 0, ``TEST FAILED`` after the line that counts the
errors), prints the expected message at least once and no other ``ERROR``,
``%Error``, ``%Fatal`` or assertion line, and counts exactly the errors it
printed. Any other failure of the test, a time-out included, is a ``FAIL``,
so its other checks still hold. A run of a listed test that passes prints
``KNOWN ISSUE NOW PASSES`` and does not fail the target. A line of the list
that does not have the three fields fails the target.

Tests
-----

Unless a test says otherwise, traffic runs in both directions, sources leave
random gaps (20%) and sinks assert TREADY 80% of the time.

.. list-table::
   :header-rows: 1
   :widths: 16 38 28 18

   * - test
     - stimulus and checks
     - pass criterion
     - covers
   * - ``one_channel``
     - channel 0 only, 60 packets each way of 1 to 300 bytes, 30% gaps, 70%
       ready
     - every packet exact, credits balanced
     - stream invariants
   * - ``all_channels``
     - 12 packets of 1 to 512 bytes on every channel, also at 16 cycles of
       PHY latency each way
     - as above
     - stream invariants, ingress order between channels free
   * - ``random_keep``
     - 6 packets of 1 to 1,024 bytes per port with random TKEEP on every
       beat, including null beats and a null TLAST beat, also at 8 and 16
       cycles of latency
     - as above
     - null-byte removal
   * - ``random_last_keep``
     - as ``random_keep`` with random TKEEP on the last beat only
     - as above
     - null-byte removal
   * - ``null_packets``
     - all-null packets of 1 to 3 beats, short packets ending in a null TLAST
       beat, some sources at 95% gaps so the hold timer closes a segment
       before TLAST
     - exact delivery and the egress beat rules
     - all-null beat with TLAST (requirements, corner cases)
   * - ``stalled_egress``
     - every port backlogged with 16 to 512 byte packets, die B egress port
       5 held not ready, throughput measured over 5,000 cycles, then the
       stall released
     - port 5 delivers nothing in the window, the other 15 channels from A
       to B carry at least 20 bytes per cycle in all and each at least 70% of
       their mean, then everything arrives
     - stalled port stops only its own channel
   * - ``rate_quad``
     - RATE of channels 0, 4, 8 and 12 set to 1,433 on both dies, those
       channels backlogged with full beats, 3 unrated packets on every other
       channel
     - each rated channel delivers at least 97% of its rate over 5,000
       cycles, ``RATE_SUM`` reads 5,732
     - design review, finding 9
   * - ``rate_five``
     - RATE of channels 0 to 4 set to 1,100
     - as above, ``RATE_SUM`` reads 5,500
     - design review, finding 9
   * - ``sparse_samples``
     - 16 ports each way present one 4-byte sample (TKEEP 0x0F) per beat at
       0.3072 beats per cycle, random phase, 32-sample packets, sinks always
       ready
     - at most 2 samples due at a port and TREADY low for at most 8
       consecutive cycles, latency at most 80 cycles
     - design review, finding 10
   * - ``latency``
     - as ``sparse_samples`` with every source on the same phase and one
       frame pulse on both dies inside the run
     - no paced source sees TREADY low, latency at most 80 cycles
     - latency target, design review findings 6 and 7
   * - ``efficiency``
     - every port backlogged with 16 to 1,024 byte packets, random TKEEP on
       the last beat, sinks always ready
     - payload efficiency at least 90% in each direction over 5,000 cycles
     - efficiency target
   * - ``reset_a``, ``reset_b``
     - random traffic on every port, the die reset for 40 cycles in
       mid-traffic, traffic continued for 3,000 cycles after both link
       states are ACTIVE again
     - the loss rule below, at least one packet sent after the link returned
       arrives on every channel in both directions, the surviving die counts
       one peer reset and sets ``IRQ_STATUS`` bit 6, the reset die counts
       none, credits balanced
     - reset of one die alone, design review findings 4 and 5
   * - ``reset_first_cycle``
     - on a quiet link, each die in turn reset with a packet queued on every
       port, an APB read of ``ID`` and an AXI4-Lite read started in the
       first cycle out of reset
     - ``ID`` reads 0x424C4432, the AXI4-Lite read ends within 6,000 cycles
       with OKAY and the subordinate's data or with SLVERR and zero, every
       packet arrives exactly
     - access in the first cycle after reset
   * - ``apb_registers``
     - on both dies: every register's reset value, read-back of every RW
       register with two patterns, refused values of ``HOLD_CYCLES`` and
       ``RESERVE``, undefined addresses, counter clear on write, and the
       admission sequence below, then traffic
     - every read as expected and PSLVERR exactly where expected
     - register map, admission cap
   * - ``bit_errors``
     - every port backlogged with 1 to 400 byte packets for 12,000 cycles,
       random bit flips in both directions at one beat in 50, 200 and 1,000
       (three runs)
     - every packet exact, credits balanced, ``CNT_CRC_ERROR`` of each
       receiver nonzero and at most the beats flipped toward it, equal to
       ``o_err_count``, ``CNT_REPLAY`` of each sender nonzero
     - go-back-N under random errors
   * - ``crc_eop_stalled``
     - die B egress port 3 held not ready, 6 packets of 40 to 150 bytes on
       channel 3 from A and 3 on every other channel, the first two DATA
       flits from A that hold an eop segment of channel 3 corrupted, the
       stall released 2,000 cycles later
     - nothing delivered on channel 3 during the stall, then every packet
       exact, ``CNT_SEG_DROP`` zero
     - requirements, corner cases
   * - ``crc_ack_flit``
     - traffic from A only, so B sends ACK flits. Three rounds each corrupt
       one ACK flit during traffic, and one more is corrupted on the idle
       link
     - every packet exact, credits balanced, A counts 4 CRC errors and no
       retrain
     - requirements, corner cases
   * - ``seq_wrap_replay``
     - every port of A backlogged. Once 80 DATA flits have been sent the
       original of seq 62 is corrupted, then the next flit with seq 63 and
       then seq 0, replays included
     - every packet exact, at least one replay
     - sequence wrap during a replay
   * - ``crc_three_piece``
     - ``HOLD_CYCLES`` 6, 75% source gaps and 1 to 40 byte packets on
       half the ports each way, so segments are short and DATA flits carry
       three pieces. Three three-piece flits are corrupted each way
     - every packet exact, piece debt at most one on the wire, replays
       included, at least four flits corrupted
     - design review, finding 1
   * - ``lost_nak``
     - 8 packets on channels 0 to 3 each way, one DATA flit from A corrupted
       and then the flit from B that carries the NAK
     - every packet exact, A counts 1 to 8 replays and no retrain
     - replay timer
   * - ``retrain``
     - every port backlogged for 9,000 cycles, the PHY model forces two
       retrains (40 and 300 cycles) mid-traffic
     - every packet exact, credits balanced, each die counts exactly 2
       retrains and no segment drop
     - retrain loses nothing
   * - ``retrain_replay``
     - as ``retrain``, with each retrain forced 2L + 12 cycles after a
       corrupted DATA flit (L the line delay), while the replay runs
     - as ``retrain``
     - retrain during a replay
   * - ``replay_limit``
     - ``REPLAY_TIMEOUT`` 300 on A, channels 0 to 7 backlogged, every DATA
       flit from A corrupted, replays included, until A leaves ACTIVE
     - A leaves ACTIVE within 6,000 cycles, counts exactly 1 retrain and at
       least 4 replays, every packet exact, no segment drop
     - replay limit
   * - ``reset_a_init``, ``reset_b_init``
     - as ``reset_a`` and ``reset_b``, with the first two INIT flits each way
       after the reset corrupted, an AXI4-Lite read started in the first
       cycle out of reset, and the die that was reset leaving training 37
       (A) or 53 (B) cycles after the other
     - as ``reset_a`` and ``reset_b``, and the read as in
       ``reset_first_cycle``
     - design review, finding 2
   * - ``reserve_retrain``
     - ``RESERVE`` set to 8 on channels 0 to 7 and 2 on the rest on both
       dies, every port backlogged, four egress ports held not ready on each
       die so the pool fills, a retrain forced mid-traffic, the stalls
       released 2,000 cycles later
     - every packet exact, credits balanced, ``CNT_SEG_DROP`` zero on both
       dies
     - limits latched until a fresh start
   * - ``error_counters``
     - ``IRQ_ENABLE`` bits 0 and 4 set, three rounds of a few packets from
       A with one DATA flit corrupted in each, every round drained before
       the next. Then the counters and status cleared, the causes disabled
       and one more flit corrupted
     - B counts exactly 3 CRC errors and A exactly 3 replays, in the
       registers and on ``o_err_count`` and ``o_replay_count``, nothing the
       other way. IRQ_STATUS bit 0 on B and bit 4 on A, ``o_irq`` high, low
       after the clear and with the causes disabled. B counts 1 after the
       clear
     - error counters and interrupt
   * - ``tunnel_traffic``
     - 48 random reads and writes from each die at once in queued mode, with
       60% ready on both AXI4-Lite ports, far responses delayed 0 to 24
       cycles and stream traffic on half the channels
     - every access OKAY, read data from the far model, the far manager
       port issues exactly those accesses with the same write data and in
       the order of acceptance (a write when its second half is taken, ahead
       of a read taken in the same cycle)
     - register tunnel
   * - ``tunnel_retrain``
     - a read held 300 cycles by the far model across a forced retrain of
       100 cycles. Then ``TUNNEL_TIMEOUT`` 600 and a write issued into a
       forced retrain of 1,500 cycles, then a read and a write
     - the first read OKAY with its data, the write SLVERR 600 to 664
       cycles after it was queued, ``o_irq`` high with bit 7 enabled,
       ``CNT_TUNNEL_TIMEOUT`` 1, the last two OKAY
     - access across a retrain
   * - ``tunnel_far_reset``
     - a read held by B, then B reset for 40 cycles, then a read, a write
       and a read
     - the first read SLVERR with zero within 2,500 cycles of the reset, A
       counts one peer reset, the later accesses OKAY with their own data
     - design review, finding 3
   * - ``tunnel_stale``
     - ``TUNNEL_TIMEOUT`` 800 on A, the first read held 1,200 cycles by B,
       then a read, a write and a read issued while B still holds it
     - the first read SLVERR 800 to 864 cycles after it was queued, the
       later accesses OKAY with their own data, ``CNT_TUNNEL_TIMEOUT`` and
       ``CNT_TUNNEL_STALE`` 1 on A
     - design review, finding 3
   * - ``tunnel_one_sided``
     - die B without a tunnel, either built so (``-GTUNNEL_EN_B=0``) or
       imitated in the default build by clearing the tunnel bit of its INIT
       flits on the way to A. 8 accesses from each die, then traffic
     - A's ``LINK_STATUS`` bit 4 clear, every access from A SLVERR with zero
       within 16 cycles of being queued, the same from B when B is built
       without the tunnel, nothing issued on B's manager port
     - tunnel absent on one side
   * - ``lp_idle``
     - ``LP_CTRL`` enabled with a delay of 100 on both dies, traffic, then
       idle. Wakes by a packet offered at A, one at B and a tunnel read
       from B, each followed by idle
     - both dies in LP with ``lp_ack`` high within 3,000 cycles of the
       drain after every wake, no flit sent in 600 idle cycles, every packet
       exact, the read OKAY, no replay, retrain or segment drop
     - low-power idle
   * - ``lp_outstanding``
     - ``LP_CTRL`` delay 50 on both, ``REPLAY_TIMEOUT`` 4,000 and
       ``REPLAY_LIMIT`` 15 on A. After entry a packet is offered at A while
       every flit from B is corrupted for 2,500 cycles
     - A never raises ``o_phy_lp_req`` in that window, then the packet
       arrives and both dies return to LP
     - no entry with flits unacknowledged
   * - ``lp_one_sided``
     - ``LP_CTRL`` enabled on A only (delay 50). Ten packets from B and three
       from A on random channels, 300 to 700 cycles apart
     - every DATA flit from B acknowledged in a flit from A within 128
       cycles of its transmission, ``lp_ack`` low, no replay, retrain or
       segment drop, every packet exact
     - low power enabled on one side
   * - ``time_transfer``
     - ``FRAME_PERIOD`` 10,000, ``PULSE_OFFSET`` -300 on A and 1,000 on B,
       ``ASYM_CORRECTION`` set on each die to the PHY latency into it minus
       the latency out of it. Ten frame pulses on each die, B's 3,217 cycles
       after A's, with 6 packets per port each way at the start. The fourth
       TIME flit from A to B is corrupted. Runs at 8/8, 16/16 and 8/16 cycles
       of PHY latency
     - every remote frame pulse within one cycle of the far die's pulse
       time converted with the true counter offset plus ``PULSE_OFFSET``,
       consecutive remote pulses one period apart (one cycle either way),
       ``o_time_offset`` within one cycle of the true offset at every
       remote pulse, at least 10 remote pulses per die (two periods are
       extrapolated after the last far pulse), ``TIME_OFFSET_LO/HI`` equal
       to ``o_time_offset``, ``LINK_DELAY`` half the sum of the two
       latencies, ``CNT_TIME_DROPPED`` 1 on B and 0 on A, every packet exact
     - time transfer, design review finding 11
   * - ``lp_short_delay``
     - ``LP_CTRL`` enabled with a delay of 0 (taken as 1) on both dies. Forty
       rounds of 1 to 4 packets from A, B or both, 60 to 400 cycles apart.
       Runs at PHY latencies 8/8 and 16/16
     - at least 20 low-power entries, at least one in which the PHY model
       held the acknowledgement for a beat in flight, no beat dropped by the
       PHY model or delivered under ``lp_ack``, every packet exact, no replay,
       retrain or segment drop
     - low power with a delay below the PHY latency
   * - ``lp_lost_credit_ab``, ``lp_lost_credit_ba``
     - ``LP_CTRL`` delay 100 on both dies. B (A in ``_ba``) offers 44 packets
       of 56 bytes on channel 6 while A's egress port 6 is held not ready, so
       B spends all 36 credits of the channel. Every flit from A is then
       corrupted from the release of the port until A raises
       ``o_phy_lp_req``, so the credit returns are lost
     - the case is reached (A requests with B still at 36 segments sent and
       packets waiting), every packet arrives within 1,000 cycles of that
       request, no retrain or segment drop on either die
     - lost credit return before low power
   * - ``retrain_one_active``
     - packets offered on every port before bring-up, with B leaving training
       23 cycles after A. The first cycle in which exactly one die is ACTIVE
       forces a retrain of 40 cycles, and later, in mid-traffic after a
       forced retrain, the same is done again (60 cycles). Runs at PHY
       latencies 8/8 and 16/16
     - both retrains hit the window (the other die is not ACTIVE when
       ``i_phy_train_done`` falls), every packet exact, ``CNT_PEER_RESET``
       and ``CNT_SEG_DROP`` zero on both dies
     - design review (second), finding 2
   * - ``tunnel_rsp_before_reset``
     - a read from A held 250 cycles by B's subordinate model. A is reset 50
       cycles after B issued it, for 400 cycles, and B's manager port takes
       the response during that reset. A read of another address is started
       in the first cycle after the reset
     - the response handshake at B falls inside A's reset, the new read ends
       OKAY with its own data (the timeout is far longer than the bring-up,
       so the read waits for the link), B counts one peer reset and issues
       the new read
     - design review (second), finding 4
   * - ``latency_time``
     - as ``latency``, with a frame pulse on both dies every 331 cycles from
       600 cycles after the sources start, so pulses fall in every phase of
       the 16-channel bursts
     - latency at most 80 cycles, sustained backpressure as in
       ``sparse_samples``, a TIME flit for every pulse, at least one pulse
       per direction between the first and last DATA flit of a burst of 8 or
       more (DATA flits at most one empty slot apart)
     - design review, finding 6
   * - ``debt_replay``
     - ``HOLD_CYCLES`` 6. Every 9 cycles three packets of 1 to 10 bytes on
       neighbouring channels, so most DATA flits hold three pieces with empty
       slots between them. When a new three-piece flit follows a three-piece
       flit with the previous seq, the earlier one is corrupted, so the
       replay starts with both. Repeated every 300 cycles for 20,000 cycles,
       at PHY latency 16/16 (the earlier flit must still be in the line)
     - piece debt at most one on the wire, at least 4 pairs corrupted each
       way, at least one new three-piece flit right after a replay that held
       two three-piece flits, every packet exact
     - design review (area revision), finding 15
   * - ``close_two_blocked``
     - ``HOLD_CYCLES`` 255. Channel 3 from A and 12 from B with the far
       egress port held not ready, 36 packets of 56 bytes to spend the
       channel's credits, then one more (a closed segment waiting), then a
       packet of a 4-byte beat, six full beats and a full TLAST beat (52
       bytes open, then a close at 56 and one at TLAST), then a 20-byte
       packet. The ports are released 300 cycles later
     - exactly 36 segments sent until the release, every beat of the
       double-close packet accepted, nothing delivered during the stall,
       then every packet exact, no segment drop
     - design review (area revision), finding 16
   * - ``shared_word``
     - channels 0 to 3 each way backlogged at full rate with 9-byte packets
     - at least one payload word holding data of two stream pieces in each
       direction, every packet exact
     - receive buffer writes of two pieces from one word
   * - ``hdr_offset_53``
     - as ``shared_word`` with 50-byte packets, so header offsets step down
       by 3 from 53 across packed flits
     - at least one segment header at offset 53 with data in each direction
       (its first piece holds no data), every packet exact
     - segment header at the last offset
   * - ``egress_stall_all``
     - every port backlogged at full rate with 16 to 512 byte packets for
       8,000 cycles. Each egress port has its own ready rate (30% to 90%)
       and, with a chance of 1 in 300 per cycle, stalls for 20 to 200 cycles
     - every port refused beats and had at least one stall of 100 cycles or
       more, every packet exact
     - design review (area revision), finding 13
   * - ``one_channel_rate``
     - channel 9 each way offers one full beat per cycle in 1,024-byte
       packets, sink always ready, measured over 5,000 cycles
     - at least 0.95 beats per cycle at egress
     - single output register per port
   * - ``tunnel_offsets``
     - 3,000 random reads and writes from each die in queued mode, far
       responses delayed 0 to 6 cycles, with 1 to 120 byte stream packets on
       every port at 60% gaps to move the offsets
     - every access OKAY in order as in ``tunnel_traffic``, and in each
       direction headers of read requests at every offset 0 to 47, write
       requests 0 to 43, read responses 0 to 47 and write responses 0 to 51
       (53 minus the segment length), none beyond
     - design review (area revision), finding 14
   * - ``restart_a``, ``restart_b``
     - random traffic on every port, then a read from the die held 3,000
       cycles by the far subordinate model and ``LINK_CTRL.RESTART`` written
       on that die once the far manager port has issued the read. Traffic,
       a read and a write follow for 3,000 cycles after both link states are
       ACTIVE again
     - the die leaves ACTIVE within 100 cycles, the held read ends with
       SLVERR and zero within 2,500 cycles, the loss rule of a reset, at
       least one packet sent after the link returned arrives on every
       channel in both directions, the later accesses OKAY, the far die
       counts one peer reset and sets ``IRQ_STATUS`` bit 6, the restarting
       die counts no peer reset and no tunnel timeout, credits balanced
     - link restart from software
   * - ``malformed_segment``
     - on a quiet link, a 20-byte packet on channel 5 from A, whose one-piece
       DATA flit is rewritten in the PHY line with the CRC redone: first the
       segment length set to 60, then, for a second packet, the channel set
       to 20. Then 4 packets on every port each way
     - B's ``CNT_PROTO_ERROR`` 1 and then 2, ``IRQ_STATUS`` bit 2 set, no CRC
       error on B and no replay on A, both rewritten packets lost and every
       other packet exact, credits balanced with the two rewritten segments'
       credits not returned
     - protocol errors
   * - ``retrain_lost_init``
     - every port backlogged for 6,000 cycles. Two retrains of 40 cycles
       forced by the PHY model, 2,000 cycles apart, the first two INIT flits
       from B lost after the first and the first two from A after the second
     - both dies ACTIVE within 1,000 cycles of the second lost INIT, every
       packet exact, each die counts exactly 2 retrains and no peer reset
     - the answer of an ACTIVE side to an INIT with seen set
   * - ``rate_weights``
     - RATE of channels 0 and 1 set to 1,400 and of the other 14 channels to
       200 on both dies, every port backlogged with packets of 4 to 60
       beats and random TKEEP on the last beat, sinks always ready. From
       4,000 cycles after the rates are written, for 24,000 cycles, the wire
       bytes of each channel (segment data plus the 3-byte header, segments
       followed from the transmitting wire to the egress beat that carries
       their last byte) are summed over windows that start every 256 cycles
       and span 17 periods of 256 cycles plus 128 cycles
     - in every window each channel delivers at least 15 x RATE wire bytes,
       the rate guarantee of the interface specification for 16 whole
       periods (a window not aligned with the scheduler's periods holds 16
       whole ones, and 128 cycles cover the grant-to-egress delay), and
       ``RATE_SUM`` reads 5,600. The minimum window of each channel is
       reported as ``rate_window_min``
     - rate weighting under oversubscription
   * - ``rate_weights_eight``
     - as ``rate_weights`` with channels 0 to 7 only, RATE 1,433 on channel
       0 and 500 on channels 1 to 7
     - as ``rate_weights``, ``RATE_SUM`` reads 4,933
     - rate weighting under oversubscription
   * - ``reserved_first``
     - both dies from reset with the default limits and rates. Before the
       link is up, six packets of 16, 24, 20, 40, 12 and 32 bytes wait on
       channel 15 of A, and B's egress port 15 is held not ready, so the
       first segment keeps its slot and no credit of the channel is freed
     - on A's wire the six segments of channel 15 have those lengths, the
       first four carry the pool bit clear and the fifth and sixth set, B
       advertises no freed slot of the channel, then every packet exact
       after the port is released
     - reserved credit spent before pool credit
   * - ``egress_share_15``, ``egress_share_13``
     - traffic from A only: 1,008-byte packets of full beats (56-byte
       segments) on channel 15 (13), packets of 1 to 12 beats with random
       TKEEP on the last beat on the other 15 channels. B's other ports are
       ready with probability 0.6 in each cycle. 14 rounds of B's port 15
       (13) held not ready for 2,500 cycles and then ready until at most two
       of its segments are stored. A segment counts as stored in B from the
       cycle its last byte is decoded on B's PHY receive port until the
       egress beat with its last byte
     - over the cycles in which the port is ready and more than two of its
       segments are stored, at least 7 beats in 8 cycles, the RX buffer's
       target beside 15 busy ports. Reported as ``egress_share_channel``
     - egress lane sharing on a high-numbered port
   * - ``egress_wait_all``
     - traffic as ``egress_share_15``, every egress port of B held not ready
       for 3,000 cycles and then always ready while traffic goes on for
       6,000 cycles and drains. Stored segments are counted as in
       ``egress_share_15``
     - no port that is ready with a stored segment goes more than 128 cycles
       without a beat, the bound of the interface specification (Stream
       channels). Reported as ``egress_wait_max``
     - egress lane sharing after a stall of every port
   * - ``egress_share_every_port``
     - as ``egress_share_15`` for each of B's ports in turn, 0 to 15, with
       packets of 56 to 64 full beats on the measured channel. Each round
       holds the port not ready for 2,500 cycles and then ready for exactly
       400 cycles, and the traffic drains before the next port. A round that
       starts with two or fewer segments stored is an error
     - over the cycles in which the port is ready and more than two of its
       segments are stored, at least 0.63 beats per cycle on every port (the
       7-in-8 target stays with ``egress_share_15`` and ``egress_share_13``).
       One error names every port under the floor with its beats, cycles and
       figure. No port that is ready with a stored segment goes more than
       128 cycles without a beat at any time in the test, drains included.
       Reported per port as ``egress_share_channel`` and as
       ``egress_wait_max``
     - egress lane sharing on every port
   * - ``rate_after_reset``
     - channel 9 backlogged with full 1,024-byte packets each way for 3,000
       cycles, B reset for 40 cycles, then ``one_channel_rate``
     - as ``one_channel_rate`` after the link returns: at least 0.95 beats
       per cycle each way, so the shared pool is whole again after the peer
       reset
     - credit state cleared by a peer reset
   * - ``proto_kind``
     - ``IRQ_ENABLE`` bit 2 set on A, traffic from A only, so B sends ACK
       flits. The PHY model gives three of them kind 7 with a good CRC
     - every packet exact, credits balanced, A counts exactly 3 protocol
       errors and no CRC error, B none, ``IRQ_STATUS`` bit 2 and ``o_irq``
       high on A, no replay, retrain or segment drop
     - unknown flit kind
   * - ``init_cross_reset``
     - at bring-up, B is reset for 40 cycles in the cycle that A sends its
       first INIT with seen set, before A is ACTIVE, then 4 packets per
       port each way
     - both dies ACTIVE, ``CNT_PEER_RESET`` zero on both (A was still fresh,
       so the fresh INIT with seen clear is not a peer reset), every packet
       exact, no replay or segment drop
     - INIT crossing a reset during bring-up
   * - ``tunnel_hold_w_one``, ``tunnel_hold_w_four``
     - ``TUNNEL_TIMEOUT`` 200 on A, far model answering at once. A's manager
       in hold-W mode with one pair, and with four pairs (so the port takes
       as many write addresses without data as it will, each followed by a
       read)
     - every access ends. Each read OKAY with the far model's data, or
       SLVERR with zero 200 to 264 cycles after it was taken. Each write OKAY
       or SLVERR in the same window after its data arrived. B's manager port
       issues each OKAY access once, with its write data, and read ``k``
       before write ``k``. A watchdog fails the test when no B or R arrives
       for 1,000 cycles
     - AXI4-Lite write data held until a later read returns
   * - ``reset_one_cycle``
     - traffic on every port each way for 2,000 cycles, then A's
       ``i_rst_n`` low for exactly one cycle, the link restored and 2,000
       more cycles of traffic, then the same for B. A second run resets B
       first (``+first_reset_die=1``)
     - no assertion fires, the loss rule of a reset, a packet sent after
       each return arrives on every channel each way, the other die counts
       one peer reset and the reset die none, credits balanced
     - one-cycle reset under traffic
   * - ``close_beat_tuser``
     - a packet with TUSER 9 on channel 11 from A, its first 56 bytes sent
       and no TLAST yet. B's egress port 11 stalls after 24 bytes, holding a
       beat. A writes ``LINK_CTRL.RESTART`` and then ends the packet at its
       ingress. Once the link is ACTIVE a 100-byte packet with TUSER 3 is
       sent on channel 11, and port 11 is released 40 cycles after its first
       segment left A's wire plus the line delay
     - the cut packet arrives as a prefix closed by a TKEEP-zero TLAST beat
       with TUSER 9, the new packet exact
     - close beat of a cut packet
   * - ``restart_discard``
     - die B's egress port 6 stalled, so that a 4,000-byte packet on A's
       channel 6 blocks A's ingress port. A writes ``LINK_CTRL.RESTART`` and
       the PHY stays untrained for 1,500 cycles
     - A's ingress port takes the rest of the cut packet before the link is
       ACTIVE again (interface specification, Link states), and the streams
       check against the reference model
     - discard of a cut packet while the link is down
   * - ``apb_read_pwdata``
     - ``RATE[3]`` written with 1,234 on A and 777 on B, then read on both
       with PWDATA changing in every wait state
     - no assertion fires, the reads return the written values, at least one
       wait state on each die
     - PWDATA in read wait states
   * - ``tunnel_withdraw``
     - ``TUNNEL_TIMEOUT`` 409 on A, traffic on every port each way, far model
       answering within 20 cycles. A write and, one cycle later, a read from
       A. The raw transmit wire of A is searched for each request by its
       segment header, flags and address. Once the flit carrying the write's
       request has left, the PHY model holds ``train_done`` low for 860
       cycles
     - the read's request is not on the wire before the fall, and the read
       ends with SLVERR and zero 409 to 473 cycles after it was issued. For
       1,500 cycles after the link returns the read's request (by address
       or by the tag after the write's) never appears on A's wire, and B's
       manager port issues no read. A later read and write end OKAY,
       ``CNT_TUNNEL_TIMEOUT`` reads 2 on A
     - request withdrawn at its timeout across a retrain
   * - ``init_stale_credit``
     - every INIT with seen set from B is lost at bring-up, so A stays in
       INIT sending fresh INITs with seen set while B is ACTIVE. B sends
       packets of 1 to 16 bytes on every channel for 1,500 cycles, which A
       delivers and frees. B is then reset for 4 cycles and no flit is lost
       from then on. The test checks that A's first INIT with seen set after
       the reset left A's wire before B's fresh INIT reached A. Then 3,000
       cycles of traffic each way
     - no assertion fires, both dies ACTIVE, the loss rule of a reset, a
       packet sent after the link returned arrives on every channel each
       way, no segment drop, credits balanced
     - a restarted side meeting an INIT of the peer's previous epoch
   * - ``tunnel_train_drop``
     - ``TUNNEL_TIMEOUT`` 305 on both dies, far model answering within 20
       cycles, reads and writes issued steadily from both dies in queued mode
       and traffic on every port each way. 64 training drops of 1,000 to
       1,040 cycles, each placed 0 to 15 cycles after an access was accepted
       on one die. The dies alternate and the offset steps by one from drop
       to drop. Eight seeds
     - every packet exact. Each access either ends OKAY with the far model's
       data and is issued once on the far manager port, or ends with SLVERR
       (zero for a read) 305 to 369 cycles after it was accepted. An access
       that ended with SLVERR before its request started on the wire never
       has its request on the wire and is never issued. The far port issues
       nothing else, in the order of acceptance, and the request tags on the
       wire follow the same order. Each die has at least one access that
       ended before its request was sent
     - request taken by the transmitter in the cycle of a training drop
   * - ``tunnel_ready_comb``
     - link ACTIVE and each die's subordinate port idle in turn. One cycle's
       low phase is stretched, AWVALID, WVALID and ARVALID step through all
       eight combinations in Gray order, one time step each, and are low
       again before the next edge. Then a read and a write
     - ``o_s_axil_awready``, ``o_s_axil_wready``, ``o_s_axil_arready``,
       ``o_s_axil_bvalid`` and ``o_s_axil_rvalid`` keep the values they had
       with every valid low. No B or R follows and the far manager port
       issues nothing. The read and the write end OKAY and are the only
       accesses issued on the far die
     - no combinational path through the AXI4-Lite subordinate port
   * - ``tunnel_aw_first``
     - A's manager in channel mode, far model answering at once. A write
       address, then four reads from two cycles later, the fourth beyond
       the four accesses, and the write's data 60 cycles after the last
       read returned. Then two write addresses, a read and the two data
       beats 40 and 80 cycles later
     - the port rules. The reads are accepted before the write and the
       write completes after them. The later read is accepted before the
       first of the two writes, and the writes in order
     - write address before its data
   * - ``tunnel_w_first``
     - as ``tunnel_aw_first`` with the write data first: data, a read and
       the address 30 cycles after the read returned, then two data beats,
       a read and the addresses 30 and 60 cycles later. Last, an address,
       data and a read shown in one cycle with every access free
     - the port rules and the order of acceptance as above. The last write
       and read are accepted in the cycle they are shown, the write queued
       first
     - write data before its address
   * - ``tunnel_four_writes``
     - the far model holds the first write's response for 300 cycles while
       A shows five writes, each with address and data together
     - the port rules, four writes open at once, and the fifth accepted in
       the cycle the first one's B is raised or the next
     - four writes outstanding
   * - ``tunnel_last_access``
     - the far model holds one read for 150 cycles behind which A keeps
       three or four reads open. Four cases: with none free, a write and a
       read both waiting when the first access frees. With one free, a
       write and a read shown together, a write shown alone, and a write
       address without data followed by a read
     - the port rules, and for the cases in turn: the read accepted when
       the first access frees and the write when the next one does, the
       read accepted in the cycle it is shown, the write in the cycle after
       it is shown, and the read in the cycle it is shown while the write
       waits for a free access
     - the last free access

The threshold of ``one_channel_rate`` comes from the payload arithmetic. One
channel of full beats needs 8 x 59 / 56 = 8.4 of the 28 payload bytes that the
link carries per cycle, and its credit round trip of about 60 cycles holds
about 9 of its 36 slots, so only the port rates bound it, at one beat per
cycle. The 5% margin covers ACK flits and pipeline bubbles.

The admission sequence writes ``RATE[0]`` = 5,000 and ``RATE[1]`` = 734
(sum 5,734, accepted), then ``RATE[2]`` = 1 (refused, register unchanged,
``RATE_SUM`` unchanged, ``IRQ_STATUS`` bit 8 set and ``o_irq`` high with the
bit enabled), then ``RATE[0]`` = 5,001 (refused) and ``RATE[0]`` = 4,000
(accepted, sum 4,734), and ``RATE[3]`` = 8,191 on an empty sum (refused).
The undefined addresses tried are 0x01C, 0x03C, 0x04C, 0x07C, 0x12C, 0x13C,
0x14C, 0x200 and 0xFFC.

Measurements
------------

.. list-table::
   :header-rows: 1

   * - result
     - test
     - definition
     - target
   * - ``payload_efficiency``
     - ``efficiency``
     - segment data bytes in DATA flits / (56 x DATA flits) between cycles
       2,000 and 7,000 after the link came up, both directions together (also
       printed per direction)
     - at least 90%
   * - ``latency_max``, ``latency_mean``
     - ``latency``, ``latency_time``
     - per ingress beat, the first cycle the egress beat holding its last
       byte has TVALID high, minus its acceptance cycle, minus the PHY latency
       of that direction, over beats accepted from 500 cycles after the
       sources start
     - at most 80 cycles
   * - ``egress_beats_per_cycle``
     - ``one_channel_rate``
     - egress bytes of the channel / 8 / cycles, over 5,000 cycles
     - at least 0.95
   * - ``lost_credit_recovery``
     - ``lp_lost_credit_ab``, ``lp_lost_credit_ba``
     - cycles from the low-power request to the last packet delivered
     - at most 1,000 cycles

RX buffer unit testbench
------------------------

``tb_rxbuf`` drives ``bl_rxbuf`` alone through its piece inputs, as
``bl_flit_rx`` presents them, and checks the 16 egress ports, ``o_credit`` and
``o_seg_drop`` against a model written from the RX buffer manual and the
piece outputs of the receiver. It runs with ``make unit-rxbuf`` on every seed
in ``dv/unit/rxbuf/seeds``, and a seed passes only when the binary prints
``TEST PASSED`` and exits with status 0. A run that takes longer than
``UNIT_TIMEOUT`` seconds (600 by default) fails. A seed listed in
``dv/unit/rxbuf/known_issues.txt`` (``seed | message | reason``) is judged
as a listed top-level test is, except that the testbench ends a failing run
with ``$fatal`` and ``TEST FAILED with N errors``.

The model keeps one queue of expected beats per channel. A kept segment adds
its data as 8-byte beats with TKEEP set from byte 0 upward, TLAST on the last
beat of an eop segment and the TUSER of the packet's sop segment on every
beat. A zero-length segment with eop adds one beat with TKEEP zero and TLAST,
and one without eop adds nothing. The model decides at the first piece
whether a segment is kept: it needs sop or a channel inside a packet, and a
free slot.

Each segment header is placed at a random payload offset (one in ten at 53),
so the data starts at any offset from 3 to 56, and a segment whose data
crosses the end of the payload is driven as two pieces with idle cycles
between them. Payload bytes outside the mask and every input in an idle
cycle are random. In most phases segments are placed one at a time, each in
a payload of its own. The packed phase lays segments out as the transmitter
does, with headers at offsets 0 to 53, padding where fewer than three bytes
remain, at most three pieces per flit and early closes, and presents the
pieces of a flit on consecutive cycles with the same ``i_piece_data``.
Outside the drop phases a sender model spends credits as the interface
specification says (reservation 4, pool 64, cap 32).

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - when
     - check
   * - every beat taken
     - data under TKEEP, TKEEP, TLAST and TUSER equal the head of the
       channel's queue
   * - every cycle
     - a beat held with TVALID high and TREADY low does not change
   * - every cycle
     - ``o_seg_drop`` is high exactly one cycle after the first piece of a
       dropped segment, and at no other time
   * - every cycle
     - each credit counter moves by at most one, and at most one counter
       moves
   * - every cycle
     - a credit is on ``o_credit`` within 4 cycles of a drop's first piece
       or of the handshake of a segment's last beat
   * - every cycle
     - no counter has returned more than its class's drops, zero-length
       segments without eop and segments whose last beat was taken, plus one
       (a segment is freed when its last beat lands in the output register)
   * - after reset, and 3 cycles after a flush
     - every counter reads zero
   * - end of each phase
     - every queue is empty, and 8 cycles later every counter equals the
       segments sent on its class modulo 256 and the drops seen equal the
       drops expected

From the second clock edge of a reset on, TVALID and ``o_seg_drop`` must be
low, and at the first edge out of reset every counter must read zero. A reset
discards everything the unit held, so no beat from before it and no close
beat may follow.

At a flush the beat in an output register (TVALID high and TREADY low at the
flush edge) must still go out, and every other beat of the old queues is
lost. A port whose last beat left a packet open must then give one
TKEEP-zero TLAST beat, and a port at a packet boundary must give none.

Phases
~~~~~~

Every seed runs these phases in order. TREADY is random per port and cycle
at a rate drawn per port, and where stated a port also stalls for 10 to 100
cycles with a chance of 1 in 200 per cycle.

.. list-table::
   :header-rows: 1

   * - phase
     - traffic
   * - no sop after reset
     - one segment without sop, dropped
   * - latency
     - eight segments on idle ports, TVALID at most 3 cycles after the link
   * - offsets
     - a segment at every data offset from 3 to 56, each with one piece and
       with two (at 56 the one-piece segment is zero-length), then zero-length
       segments with every combination of sop and eop
   * - no sop
     - segments without sop on channels outside a packet, with one piece, with
       two, zero-length and with the header at offset 53
   * - random
     - 3,000 segments, TREADY 20% to 100%
   * - packed
     - 3,000 segments packed into flits, TREADY 20% to 100%, long stalls
   * - busy
     - 3,000 segments back to back, TREADY 90% to 100%
   * - stalled port
     - 2,000 segments with one port stalled, which must hold data while the
       others drain
   * - rate alone, rate shared
     - 32 segments of 56 bytes on one stalled port, whose sink then becomes
       always ready. In the shared run the other 15 ports get 1,500
       segments paced at 19.6 payload bytes per cycle, with long stalls.
   * - full
     - two stalled ports open a packet, then 134 segments of 56 bytes go to a
       third stalled port, so 126 are kept and the rest dropped. While no slot
       is free, 8 whole packets on other ports (reserved and pool, one piece
       and two) are dropped, and so are a middle segment and an eop segment
       of the open packets. Once the ports drain, the first open packet must
       end with its next eop segment and a segment without sop on the second
       must be dropped.
   * - flush
     - a flush with four ports holding a beat inside a packet, four drained
       inside a packet, four holding the last beat of a packet and four at a
       packet boundary, and one segment cut between its pieces. The
       continuation is ignored and a segment without sop is then dropped.
   * - after flush
     - 2,000 segments with long stalls, counters restarted at zero
   * - reset
     - a reset of 6 cycles in mid-traffic, just after the first piece of a
       segment, then a first piece in the first cycle out of reset and 400
       more segments

The shared rate run feeds the other ports at the link rate less the 8.4
payload bytes per cycle that one beat per cycle of 56-byte segments needs.
The measured port must take its 224 beats at 7 beats in 8 cycles or better.
That is the one beat per cycle that the RX buffer manual (Egress) gives a
port that takes every beat, with one cycle per 56-byte segment allowed for
the change of segment. The rate is counted from its first beat to its last.

A seed also fails unless every one of these cases occurred: a kept segment at
each data offset from 3 to 56 with one piece and with two, a kept zero-length
segment with each combination of sop and eop, drops without sop and drops
without a slot with one piece and with two, a drop on pool credit, and at
the flush four ports of each kind that gives a close or holds a last beat.

Results
~~~~~~~

Seeds 1 to 12 run every phase except the shared rate (``+skip_rate_shared``),
and seeds 101 to 112 run the shared rate alone after reset
(``+rate_shared_only``). Seeds 1 to 12 pass every check. The shared rate
misses its threshold on every one of seeds 101 to 112, which
``dv/unit/rxbuf/known_issues.txt`` lists as expected failures.

.. list-table::
   :header-rows: 1

   * - measurement
     - threshold
     - measured
   * - rate alone (seeds 1 to 12)
     - 0.875 beats per cycle
     - 224 beats in 226 cycles (0.991)
   * - rate shared (seeds 101 to 112)
     - 0.875 beats per cycle
     - 0.626 to 0.862

In the shared run the measured port loses cycles at segment boundaries,
where its last beat, its next fetch and its next lane binding each compete
with the other ports. The failure is a known issue of the RX buffer.

Readings of the specification
-----------------------------

Where the interface specification does not settle a point, the testbench
uses the reading below.

- The rule that ready and valid outputs are low "in the cycle it is sampled
  low" is checked at every clock edge that samples ``i_rst_n`` low, so the
  outputs must already be low in the first cycle of a reset.
- After a reset of one die, a packet may be lost whole or cut short with a
  TKEEP-zero TLAST beat when its first byte was accepted before both link
  states returned to ACTIVE and it had not fully arrived when the reset
  began. Nothing may be corrupted, duplicated or reordered, and every packet
  whose first byte was accepted after that must arrive exactly. A packet
  that the reset die had partly accepted is dropped by its source, because
  the die discards it. The narrower rule of the Link states section (the
  surviving side loses only packets it had started sending) cannot be told
  apart at the ports and is not checked.
- A TKEEP-zero TLAST beat ending a packet with data is accepted only when the
  last ingress beat was null. A TLAST beat with data whose bytes reach 56
  closes one segment with eop and produces no separate zero-length segment.
- The piece debt falls by one for every cycle that carries no DATA beat
  (non-DATA flits included), which is the receiver's rate of one piece per
  cycle, and it is floored at zero after every step. A padding header is not
  a piece.
- A DATA flit after a fresh INIT may start at any sequence number.
- A segment with the pool bit set uses class 16 + channel, a tunnel request
  class 32 and a tunnel response class 33.
- Register bits outside the listed fields read as zero and ignore writes.
  ``RESERVE`` is checked on bits 3:0 only. A RATE write is checked against the
  sum with the register's old value replaced, and a sum of exactly 5,734 is
  accepted.
- A rated, always backlogged channel must deliver at least 97% of its rate.
- "No sustained backpressure" means at most 2 samples due at a port and
  TREADY low for at most 8 consecutive cycles while TVALID is high.
- An AXI4-Lite access issued before the link is up may complete either way,
  OKAY after the link comes up or SLVERR, within the tunnel timeout.
- A flit with a wrong CRC is counted once in ``CNT_CRC_ERROR`` whatever its
  kind. Every delivered flit with a flipped bit fails the CRC, so the count
  is at most the number of beats flipped toward that die.
- Every NAK starts exactly one replay, counted once in ``CNT_REPLAY``. With
  one corrupted DATA flit at a time and no lost NAK the replay timer never
  expires, so each such flit costs exactly one replay.
- A retrain forced by the PHY, where ``i_phy_train_done`` falls on both
  sides, is counted once in ``CNT_RETRAIN`` on each die. A retrain after the
  replay limit is counted once on the die that reached the limit, and the
  fall of ``i_phy_train_done`` that it causes is not counted again.
- A ``RESERVE`` change before a retrain is checked only for its effect at
  the ports: nothing is lost and no segment is dropped. Which limits the
  sender then uses is not observed.
- Tunnel timeouts are measured from the cycle the access is queued (the AR
  handshake for a read, the later of the AW and W handshakes for a write).
  An access that times out must end within 64 cycles of its timer expiring.
  "At once" is read as within 16 cycles of being queued.
- An access outstanding at a peer reset must end with SLVERR within 2,500
  cycles of the reset, the time the survivor needs to retrain and receive
  the fresh INIT.
- A peer without a tunnel can be imitated by clearing bit 2 of the INIT
  payload on the way, because the peer options are taken only from INIT.
  The accesses of the die that still sees a tunnel at its peer may end
  either way and are not checked.
- Low-power entry is checked as ``o_link_state`` LP on both dies with
  ``i_phy_lp_ack`` high. ``LP_CTRL.DELAY`` is kept below ``ACK_REFRESH`` so
  that the test does not depend on whether an ACK refresh restarts the
  entry delay.
- "Acknowledged at once" is read as an ack covering the DATA flit in a flit
  sent by the receiving die within 128 cycles of the DATA flit leaving the
  sender, which is far below ``REPLAY_TIMEOUT``. A die with LP enabled may
  hold ``o_phy_lp_req`` high while its peer never requests, and
  ``i_phy_lp_ack`` then stays low.

Build options
-------------

``make top-minimal`` builds both instances with the tunnel, time transfer and
low-power idle removed and runs the main-path tests on them: the stream
tests, the rate sets, sparse sources, efficiency, both one-sided resets, the
first cycle after reset, the registers, bit errors, a CRC error in a burst of
three-piece flits, a forced retrain, and the wire cases of the area revision
(``debt_replay``, ``close_two_blocked``, ``shared_word``, ``hdr_offset_53``,
``egress_stall_all`` and ``one_channel_rate``). ``make test`` runs it after
``make top``.

Static checks
-------------

``make lint`` runs Verilator ``-Wall`` and slang ``-Werror`` on each of the
five shipped builds with that build's options, and then
``scripts/comb_paths.sh`` on each build with the same options. The script
elaborates the build in Yosys (``read_slang``, ``hierarchy``, ``proc``,
``flatten`` and ``memory -nomap``) and, for every input port except
``i_clk`` and ``i_rst_n``, selects the output ports in the input's fan-out
cone. The cone stops at every flip-flop and latch cell, so any output reached
is a combinational path from input to output, which AMBA AXI (Clock) forbids
on the AXI4-Lite ports. The script names each input and output pair and fails
on any pair, and it also fails when Yosys fails or when its log does not show
every input traced. ``i_rst_n`` is left out because every ready and valid
output must be low in the cycle the reset is sampled low (interface
specification, Reset). Every build is traced even when an earlier one fails.

Unit testbenches
----------------

Ingress with segment buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_ingress`` drives ``bl_ingress`` and ``bl_segbuf`` together through the
harness ``dv/unit/ingress/bl_ingress_pair.sv``. It plays the 16 stream
sources on the AXI-Stream ports and the transmitter on the other side: it
pops descriptors (at most one per cycle), queues a read for each segment that
has data and pushes the reads into the read window, one per cycle while
``o_rd_push_ready`` is high. Every returned word is checked. The checks come
from a reference model of the pair written from the interface specification
and the microarchitecture page, and the RTL is not consulted.

The model keeps, per channel, every accepted byte with its acceptance cycle
and the TUSER of its packet's first beat, and a packet-end marker for every
TLAST beat, marked when the beat had no kept bytes. Each popped descriptor
takes its bytes from the front of that stream and is checked against the
rules below.

* The bytes read back equal the accepted bytes with null bytes removed, in
  order, each word from bank ``(k + c) mod 4`` with the right index and byte
  count. Words of one channel return in push order and without gaps, and a
  read waits at most 8 cycles for its next word.
* sop is set exactly on the first segment of a packet, TUSER of a sop segment
  is that of the packet's first beat (also when that beat is null), and eop is
  set exactly on the segment that ends at TLAST. A segment never crosses
  TLAST, and ``o_desc_word`` follows from the lengths before it (word 0 after
  reset).
* No segment is longer than 56 bytes. A segment shorter than 56 bytes without
  eop is a hold-timer close. Its descriptor is not visible before its first
  byte's acceptance cycle plus ``i_hold_cycles``, and a byte (or null TLAST
  beat) accepted more than 2 cycles before that time must be in it.
* No segment holds a byte accepted 2 or more cycles after its first byte's
  hold time. While a channel's descriptor queue has been empty for 3 cycles
  and its region has had room for the open segment for the close latency,
  the open segment must be visible by the earliest of: TLAST plus the close
  latency, the 56th byte plus the close latency, or the first byte plus the
  hold time plus the close latency. The close latency is 4 cycles in the
  scenarios with one active port, which is the part of the 80-cycle latency
  target given to ingress, and 36 cycles otherwise, which lets each of the
  two words a port can hold wait for its bank behind the 15 other ports.
* A zero-length segment has eop and answers a null TLAST beat that found no
  open segment, either because nothing of the packet had been accepted or
  because the previous segment had closed at 56 bytes or by the hold timer.
* No beat is accepted in reset, and from the second cycle of a reset
  ``o_desc_valid``, ``o_rd_valid`` and ``o_rd_push_ready`` are low. In the
  first cycle after a reset no descriptor or read word is presented,
  ``o_busy`` is low and every offered beat is accepted, because nothing is
  full. The model restarts empty, and a word of a read pushed before the
  reset is an error.
* The unread words of a channel (popped segments not yet read, plus its
  accepted bytes without a descriptor) never exceed the 32-word region by
  more than 6 words, which covers the 16-byte port buffer and the reads
  granted but not yet returned. TREADY must not stay low for more than 24
  cycles while the channel's descriptor queue is empty and it holds at most
  64 bytes without a descriptor and 8 unread words.
* ``o_busy`` is high while a byte accepted 3 or more cycles ago has no
  descriptor and the channel's queue has been empty for 3 cycles.
  ``o_rd_idle`` is low while a read pushed 2 or more cycles ago has words
  outstanding, and not low for 5 cycles with nothing outstanding.
* Concurrent assertions: a beat is held stable while TVALID is high and
  TREADY low, TREADY is low in reset, a descriptor is held until popped and
  has a length of 56 or less (zero only with eop), at most one pop per cycle
  and only of a valid descriptor, and a read is pushed only while the window
  has room, with a length from 1 to 56.
* A watchdog fails the run after 2,000 cycles without an accepted beat, a pop
  or a read word, after 5,000 cycles of draining, or at 200,000 cycles
  (``+max_cycles=``).

Every run ends by stopping the sources and draining. It passes when every
accepted byte has been read back, every expected segment has arrived, the
read window is idle and ``o_busy`` is low.

The scenario is picked by the seed modulo 10, or by name with ``+test=``.
``+trace=`` followed by a channel number prints that channel's accepted beats
and popped descriptors.

.. list-table::
   :header-rows: 1

   * - seed mod 10
     - name
     - stimulus and scenario checks
   * - 0
     - ``random``
     - all ports, random TKEEP (full, contiguous, scattered, single byte,
       all null), packets of 1 to 20 beats, rates of 5 to 100%, gaps near
       the hold time, hold time of 1, 2, 3, 8, 16, 32, 64 or 255 cycles,
       pop and push rates of 40, 80 or 100%, one read in 16 discarded,
       pauses of all pops and pushes, and single channels left unpopped or
       unread for a while. Every close rule and TKEEP kind must occur.
   * - 1
     - ``close_rules``
     - one channel at a time, each rule as an exact list of segments: 56 and
       57 bytes, 52 bytes and an 8-byte TLAST beat, a null TLAST beat after
       an open segment and after a hold close, a packet of null beats, TUSER
       on a null first beat, scattered TKEEP, hold closes inside a word
       followed by more of the packet, 112 bytes, 56 bytes and a late null
       TLAST, a single top byte, and bytes 5 cycles on either side of the
       hold time. Then one channel sends each of the 256 TKEEP patterns as a
       TLAST beat behind 0 to 7 bytes, so every pattern meets every fill
       byte. Nothing fills up, so TREADY must never be low.
   * - 2
     - ``hold_in_word``
     - beats of mostly one to three kept bytes with gaps near a hold time of
       8 or 16 cycles on all ports, so most hold closes fall inside a word
       and the packet continues. At least 100 such closes.
   * - 3
     - ``region_full``
     - ports 0 to 3 at a full beat per cycle are not read for 500 cycles,
       three times, while ports 4 to 15 carry light traffic. TREADY must stay
       low for 50 cycles or more, and each port must take 40 beats in the
       100 cycles after reading resumes.
   * - 4
     - ``desc_full``
     - packets of one or two beats and a hold time of 4, 8 or 32 cycles,
       with pops held back on half or all of the channels for 300 to 400
       cycles. TREADY must stay low for 100 cycles
       or more.
   * - 5
     - ``full_rate``
     - full TKEEP, packets of 16 to 1,024 bytes, a reader that keeps up. Each
       port alone for 140 cycles must see TREADY high in every cycle, three
       ports together must each take 95% of the cycles, and all 16 together
       are measured, with each port carrying at least a quarter of its fair
       share.
   * - 6
     - ``sparse``
     - 16 phase-aligned sources of one 4-byte sample every 3.255 cycles
       (122.88 Msps at 400 MHz), packets of 16 to 256 samples. Over 10,000
       cycles no port may have more than 2 samples due or TREADY low for more
       than 8 cycles.
   * - 7
     - ``reset``
     - random traffic with four resets of 1 to 5 cycles in mid-packet. Every
       source offers a beat through the reset and in the first cycle after it.
   * - 8
     - ``two_closes``
     - one beat that closes two segments while a descriptor waits: a
       channel with one descriptor waiting and its pops held back, 52 open
       bytes and an 8-byte TLAST beat, which must give 56 bytes and then 4
       bytes with eop, so no eop is lost. Then with
       the queue full, with 50 open bytes, on all 16 channels in the same
       cycle, and with 49 to 55 open bytes, a scattered TLAST beat and one
       or two waiting on every channel. At least 18 beats must close two
       segments. Last, every channel meets a null TLAST beat from 4 cycles
       before to 4 cycles after its hold close, with none to two descriptors
       waiting.
   * - 9
     - ``sparse_random``
     - sparse sources at random periods of 3 to 4 cycles and phases, hold
       time of 20, 24 or 32, reader at 90%

The specification leaves a few points open, and the testbench reads them as
follows.

- While a channel's descriptor queue is full, TREADY may drop at any beat, so
  the exact segments of the two-waiting cases are left to the model checks.
- A segment that reached 56 bytes may take the eop of a null TLAST beat that
  arrives before its hold time, or leave it to a zero-length segment.
- Sixteen ports at a beat per cycle offer 128 bytes per cycle, four times
  what the four banks can write and the read side can return, so TREADY
  cannot stay high on all of them. The ``full_rate`` scenario requires it on
  one port alone and measures the 16-port case.
- No sustained backpressure means at most 2 samples due at a port and TREADY
  low for at most 8 consecutive cycles, as in the top-level tests.

``make unit-ingress`` builds the testbench and runs every seed in
``dv/unit/ingress/seeds``. Each run prints ``RESULT`` lines with the
throughput it measured and the count of every close kind it saw. The runs and
figures below were taken on the reworked ingress with per-port compacting
buffers.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ``make unit-ingress``, seeds 1 to 30, 40, 50 and 60
     - pass
   * - seeds 9000 to 9399 by hand, 40 of each scenario, and 1,700 further
       seeds on earlier states of the rework
     - pass
   * - six faults put on the harness ports in a copy of the testbench (eop
       dropped from 4-byte segments, a read data bit flipped, TUSER changed,
       ``o_rd_idle`` stuck high, hold time driven 3 cycles long and 3 cycles
       short) and two in the testbench's own driving (a beat changed while
       stalled, a descriptor changed while valid)
     - each caught on at least one of seeds 1, 2, 4, 8 and 10, the last two
       by the concurrent assertions

.. list-table:: Throughput measured by the ``full_rate``, ``sparse``, ``sparse_random`` and ``region_full`` scenarios
   :header-rows: 1

   * - case
     - result
   * - one port alone at a beat per cycle, every port
     - 8.00 bytes per cycle, TREADY never low
   * - ports 0 to 2 together at a beat per cycle
     - 24.00 bytes per cycle, TREADY never low
   * - all 16 ports at a beat per cycle
     - 30.1 to 30.3 bytes per cycle in all, 0.23 beats per cycle per port
   * - 16 phase-aligned sparse sources
     - 19.66 bytes per cycle, at most 2 samples due, TREADY low for at most
       3 cycles in a row
   * - 16 sparse sources at random periods and phases
     - 18.4 to 19.0 bytes per cycle, at most 1 sample due, TREADY low for at
       most 2 cycles in a row
   * - ports 0 to 3 in the 100 cycles after their reads resume
     - 17.9 to 19.0 bytes per cycle together

Receiver segment walk
~~~~~~~~~~~~~~~~~~~~~

``tb_flit_rx_unpack`` drives ``bl_flit_rx_unpack`` alone in the timing of
``bl_flit_rx``: a flit slot is two cycles, the flit register input changes
after the beat 1 cycle (``i_flit_load``), and an accepted flit is committed in
the cycle after. Its transmitter model builds DATA flits from random stream
and tunnel segments under the piece rule (at most three pieces, and a piece
debt that never passes one), continues a straddling segment at the start of
the next flit, closes a flit with a padding header of random fields, and
fills unused bytes with random data. The checks come from that model, not
from the RTL.

* Every segment arrives once and in order, with its header, the payload
  offset of its first data byte (header offset plus three, or 0 for a header
  at offset 53), and every data byte at payload position
  ``(offset + k) mod 56``. No byte is delivered twice or past the length.
* A tunnel segment arrives whole on ``o_tun_seg_*``, with bytes past its
  length zero.
* The count of ``o_proto_errors`` equals the number of malformed headers
  sent (a stream length over 56, a channel of 18 to 30, a tunnel length over
  12, a tunnel segment that ends past the flit), and each of them ends its
  flit.
* The run fails unless it sent stream and tunnel headers at every offset from
  0 to 53, a continuation, a header at offset 53 with data, and a DATA flit
  without pieces.

The run has six phases of 6,000 slots: random gaps, flits back to back,
mostly tunnel segments, mostly long segments (straddles), flits that start
with padding, and malformed headers. ``make unit-flit_rx_unpack`` runs seeds 1
to 4, and every receiver assertion, ``a_queue_overflow`` included, is on.
Faults put into a copy of the unit (a walk cycle lost at each flit boundary,
the tunnel length mask off by one, the malformed-length rule applied to
padding, and offset 56 reported for a header at offset 53) were each caught
on all four seeds. ``i_flush`` is held low here, and flush is covered by the
top-level reset tests.

Planted faults
--------------

The rows of ``dv/tests/cases/mutants.tsv`` are one-line faults planted in
the RTL on purpose to test the tests. They are deliberate test bugs, and
each is applied only to a copy of ``rtl/`` in the build folder, never to the
design. The lines were drawn once with ``shuf`` from fixed seeds across the
units, half of them control lines (conditions, handshakes, state, grants and
enables), and each fault is the first operator of a fixed list that matches
its line (``==`` to ``!=``, ``&&`` to ``||``, a constant bit inverted, an
adder turned into a subtractor and so on).

.. list-table::
   :header-rows: 1

   * - column
     - meaning
   * - ``id``, ``unit``, ``file``, ``line``, ``kind``
     - the row, the unit and line drawn, control or data
   * - ``old``, ``new``
     - the line's text before and after the fault
   * - ``test``
     - the test that kills the row: ``top:name`` (the first line of that
       test in ``dv/tests/top_tests.txt``), ``top:name:seed``,
       ``unit:name`` (the first seed of ``dv/unit/name/seeds``) or
       ``unit:name:seed``
   * - ``waiver``
     - the reason a surviving row is accepted, empty otherwise
   * - ``next``
     - the first nonblank line after the row's line, which tells lines of
       equal text apart

``make mutants`` builds one testbench per row on its own copy, up to
``MUTANT_JOBS`` at a time (every core by default), and runs the row's test
on one seed. Mutant builds are compiled at ``-O0`` (``MUTANT_CFLAGS``),
because the C++ build takes most of the time of a row. Every test named in
the table is also run on an unmutated copy, where it must pass. The run
prints one line per row and a summary, and fails on any outcome marked
below.

.. list-table::
   :header-rows: 1

   * - outcome
     - meaning
     - fails the run
   * - killed
     - the test failed: a check, an assertion, the cycle watchdog or a crash
     - no
   * - survived
     - the test passed
     - yes, unless the row has a waiver
   * - no build, build time-out
     - the copy did not build, or not within 900 s. An elaboration check
       that fires (``$error`` or ``$fatal``) is a build error
     - yes
   * - time-out
     - the test ran past 900 s of wall-clock time
     - yes
   * - line gone
     - the row's text is no longer in its file
     - yes
   * - test fails unmutated
     - the row's test fails on the design itself
     - yes

A build error or a time-out is never counted as a kill. ``MUTANT_UNITS`` and
``MUTANT_ROWS`` select rows, and ``make mutants-hunt MUTANT_ROWS=4,8``
(optionally with ``MUTANT_TESTS``) runs every top-level test that is not a
known failure against the named rows, to find a test that kills a survivor.
``make mutants-eqy MUTANT_ROWS=4`` compares the row's unit with and without
the fault in eqy and lists the partitions that differ. At most two rows may
carry a waiver, and the run fails when more do.

When the RTL changes, ``make mutants-replace`` follows each row's text to its
new line. A row leaves the table when its text is gone, when the text occurs
more than once and none of the occurrences is followed by the row's next
line, or when the mutated copy no longer builds, an elaboration check that
fires included. For each row
that leaves, a new line of the same unit and kind is drawn with ``shuf``
(seed 2027), skipping lines that do not build, and gets the unit's default
test. Rows are otherwise never removed, and later draws only add rows.

The last full run took 811 s with ``MUTANT_JOBS=8`` on a machine shared with
other builds, and each build uses one core. Rows 4 and 41 survived with
their waivers. Row 40 survived its first test and is killed by
``rate_after_reset``, which ``make mutants-hunt`` found and which now is its
test. Row 15 survived ``retrain`` and every reset and tunnel test that
``make mutants-hunt`` tried, because it only delays the discard of a cut
packet until the link is ACTIVE, and ``restart_discard`` was written for it.
Every other row was killed.

.. list-table::
   :header-rows: 1

   * - rows
     - killed by
   * - 1, 7, 11, 25
     - ``all_channels``
   * - 5, 12, 35, 42
     - ``rate_quad``
   * - 8, 18, 20, 38
     - ``reset_a``
   * - 15
     - ``restart_discard``
   * - 19, 21, 24
     - ``restart_a``
   * - 23
     - ``retrain_lost_init``
   * - 30
     - ``malformed_segment``
   * - 36
     - ``apb_registers``
   * - 37
     - ``latency`` (over the limit of 80 cycles)
   * - 40
     - ``rate_after_reset``
   * - 9, 16, 29
     - ``tb_segbuf_alloc``, seed 1
   * - 28, 39
     - ``tb_rxbuf``, seed 1
   * - 31, 32
     - ``tb_ingress``, seed 1

Coverage
--------

``make coverage`` builds the top-level testbench (the full build and the
build without options) and the four unit testbenches with Verilator line
coverage and cover points (``--coverage-line --coverage-user``). Every line of
``dv/tests/top_tests.txt`` runs on the full build, and the tests of ``make
top-minimal`` run on the build without options, together with
``tunnel_one_sided``, which there drives the subordinate port of a die built
without the tunnel. Every seed of each unit's ``seeds`` file runs as well,
and each run is made once. The data are merged with ``verilator_coverage``,
and ``scripts/coverage.py`` reports the line and branch coverage of each file
in ``rtl/bl_d2d.f``, of each unit and in total. The pass rule of every run is
that of ``make top`` and ``make unit``, so the target also fails on any test
failure that is not a known issue. It fails as well when:

- the total line or branch coverage is below 90%,
- a cover point below was not hit,
- a run left no data file, or a file of ``rtl/bl_d2d.f`` has no points and
  no waiver,
- a waiver no longer finds its text on its first line, or matches no point.

Verilator places a line point on every run of statements that execute
together, which includes every ``case`` item, and a branch point on each arm
of every ``if`` and conditional operator in procedural code. Continuous
assignments carry no points. Points are counted per source location, so a
line of a module that is instantiated sixteen times counts once and is
covered when any instance reaches it. Note that Verilator 5.052 never
counts an ``if`` arm that ends in ``return`` inside a function, which a
ten-line example shows (the arm is taken three times and zero is recorded).

The report, the list of uncovered points, lcov data (``merged.info``) and an
annotated copy of every source are written to ``build/coverage``.

Results
~~~~~~~

The figures below were measured by ``make coverage`` on an earlier revision
of the RTL, before the second area pass, with ten waivers. On the present
RTL ``make coverage`` measured 99.8% of lines (1,729 of 1,733) and 99.7% of
branches (732 of 734) in total, with five waivers (19 line and 6 branch
points), and every cover point was hit. The first column counts
every point, the others leave out the waived ones.

.. list-table::
   :header-rows: 1

   * - unit
     - lines, no waivers
     - lines
     - branches, no waivers
     - branches
   * - ``bl_ingress``
     - 100%
     - 63 of 63
     - 100%
     - 48 of 48
   * - ``bl_segbuf``
     - 100%
     - 172 of 172
     - 98.1%
     - 52 of 52
   * - ``bl_sched``
     - 100%
     - 200 of 200
     - 100%
     - 118 of 118
   * - ``bl_flit_tx``
     - 98.2%
     - 329 of 329
     - 99.3%
     - 134 of 134
   * - ``bl_flit_rx``
     - 97.9%
     - 93 of 95
     - 100%
     - 48 of 48
   * - ``bl_rxbuf``
     - 100%
     - 189 of 189
     - 98.2%
     - 108 of 108
   * - ``bl_link``
     - 100%
     - 95 of 95
     - 94.4%
     - 32 of 32
   * - ``bl_tunnel``
     - 100%
     - 420 of 420
     - 100%
     - 124 of 124
   * - wrappers, CRC and top
     - 66.7%
     - 26 of 26
     - 85.7%
     - 12 of 12
   * - total
     - 98.7%
     - 99.9%
     - 98.8%
     - 100%

Every cover point was hit. The two uncovered lines are the protocol-error
count in ``bl_flit_rx`` for more than four errors in one cycle, which no test
produces. Before ``proto_kind`` and ``init_cross_reset`` were added, and
without the build without options, lines stood at 98.4% and branches at 98.8%
with no waivers. The whole target took 25 minutes with ``JOBS=2`` on a
shared machine, of which the two top-level builds took about 20 and the 138
runs 4.4.

Waivers
~~~~~~~

``dv/tests/coverage_waivers`` holds one line per exclusion:
``file:lines | text on the first line | reason``, with ``*`` for a whole file.
A waiver removes every point on its lines.

.. list-table::
   :header-rows: 1

   * - kind
     - waivers
   * - files without points (``bl_pkg``)
     - 1
   * - constant functions evaluated at elaboration (CRC matrix and start
       value)
     - 2
   * - ``if`` arms ending in ``return`` inside a function, not counted by
       Verilator
     - 1
   * - conditions that the design rules out (replay timer saturation)
     - 1

Cover points
~~~~~~~~~~~~

The cover points of the test plan are SVA covers in
``dv/tb/bl_tb_cover.sv``. Each is hit when the event occurs in either
direction in any run of the top-level lists. The last column counts the runs
that hit it, out of the 88 top-level runs. Wire events come from the wire
monitor on the transmit side, and counter events from an APB read that
returns a nonzero value.

.. list-table::
   :header-rows: 1

   * - cover point
     - event
     - runs that hit it
   * - ``c_close_last``
     - a stream segment with eop and data (close at TLAST)
     - 86
   * - ``c_close_null_last``
     - a zero-length stream segment with eop (all-null TLAST beat)
     - 2
   * - ``c_close_full``
     - a 56-byte stream segment without eop (close at 56 bytes)
     - 71
   * - ``c_close_hold``
     - a shorter stream segment without eop (hold timer)
     - 57
   * - ``c_nak``
     - a flit with the NAK bit set
     - 25
   * - ``c_replay``
     - a DATA flit sent again with a seq already sent
     - 21
   * - ``c_duplicate``
     - ``CNT_DUP_FLIT`` nonzero
     - 6
   * - ``c_peer_reset``
     - ``CNT_PEER_RESET`` nonzero
     - 10
   * - ``c_lp_entry``
     - ``o_link_state`` enters LP
     - 6
   * - ``c_lp_wake``
     - ``o_link_state`` returns from LP to ACTIVE
     - 4
   * - ``c_tunnel_timeout``
     - ``CNT_TUNNEL_TIMEOUT`` nonzero
     - 2
   * - ``c_pool_exhausted``
     - a sender's pool segments not yet advertised as freed reach the pool
       size in the receiver's INIT, with both dies ACTIVE for 300 cycles
     - 1
   * - ``c_admission_refused``
     - a write to ``RATE[c]`` completes with PSLVERR
     - 2
   * - ``c_time_dropped``
     - ``CNT_TIME_DROPPED`` nonzero
     - 3
