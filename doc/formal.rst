Formal proofs
=============

``make formal`` runs every SymbiYosys proof listed in ``formal/formal.mk``.
Each proof has a property module in ``formal/`` that instantiates the RTL
unchanged, drives its inputs from an abstract environment and checks the
properties as immediate assertions. The RTL is read through ``read_slang``
with ``SYNTHESIS`` and ``FORMAL`` defined, which hides the RTL's own
concurrent assertions. Results go to ``$(BUILD)/formal``, one folder per
proof task.

The segment-buffer read allocator proof (``rd_alloc``) is described with its
unit in ``segbuf.rst``, and the credit-conservation proof (``sched_credit``)
with the scheduler in ``sched.rst``.

Each property module also carries its properties and environment rules as
concurrent assertions outside ``FORMAL``. ``make formal-sim``, which ``make
formal`` runs, simulates all three modules under Verilator with ``--assert``,
driven by ``formal/tb_rd_alloc.sv``, ``formal/tb_sched_credit.sv`` and
``formal/tb_gbn.sv``. Their inputs are drawn at random on seeds 1 to 4 within
the environment rules, for 20,000 cycles each (40,000 for go-back-N), and an
assumption that fires fails the run. A run also fails when its stimulus did
not reach the cases the testbench counts.

Go-back-N transmit state
------------------------

``formal/gbn.sby`` checks ``bl_flit_tx_replay`` at ``SEQ_WIDTH`` = 3, so
sequence numbers run modulo 8 and at most four flits are unacknowledged. The
property module ``formal/bl_gbn_props.sv`` closes the loop with a receiver and
a channel in each direction. All faults, delays and choices are free inputs
of the module.

.. list-table:: Environment
   :header-rows: 1

   * - part
     - behaviour
   * - slot choice
     - a new DATA flit or a replayed flit starts in any cycle that is not a
       beat 1, with the link ready and no resume. A new flit needs a window
       that is not full, no replay pending and a non-zero piece count, and a
       replay needs ``o_replay_ready``. ``i_data_beat1`` follows every new
       flit and never a replay.
   * - payload
     - ``i_row`` is free. Bits 32 and 223 of each row are the flit's tag,
       and the tags and piece count written for every sequence number are
       kept in the property module.
   * - forward channel
     - an in-order queue of two flits, entered in the flit's beat 1 cycle.
       A flit can be lost on entry (also when the queue is full), held in
       the queue for any number of cycles, or corrupted on delivery.
   * - receiver
     - the sequence check of ``bl_flit_rx``: accept when the seq equals the
       expected number, NAK on a bad CRC or a flit ahead, blocked until the
       next accept, and an ack resend on a duplicate
   * - return channel
     - an in-order queue of two messages, each holding the cumulative ack
       (expected number minus one) and the pending NAK. The receiver sends a
       message in any cycle it chooses. A message can be lost on entry or
       held for any number of cycles, and a corrupted one counts as lost.
   * - retrain
     - ``i_resume`` in any cycle without a flit start, with
       ``i_resume_seq`` set to the receiver's expected number. Both queues
       are emptied in that cycle.
   * - settings
     - ``i_replay_timeout`` and ``i_replay_limit`` are free but held after
       reset. ``i_link_ready`` is free.

Errors stop when the ``i_faults`` input is first low. From that cycle on, no
flit or message is lost, corrupted or held, the receiver sends a message in
every cycle in which its ack changed or it has a NAK or a resend to send, the
link stays ready, no resume occurs, and a replayed flit starts in the first
free cycle after ``o_replay_ready``. Reset is applied in the first cycle only,
and ``i_flush`` is held low.

.. list-table:: Properties
   :header-rows: 1

   * - property
     - meaning
   * - ``accepted_even_tag``, ``accepted_odd_tag``, ``accepted_pieces``
     - every flit the receiver accepts carries both payload tags and the
       piece count stored for its sequence number. Because the receiver
       accepts only its expected number and then advances, each number is
       accepted once and in order, and a stale flit from an earlier pass of
       the same number is never accepted.
   * - ``receiver_in_window``
     - the receiver's expected number lies between the base and the next
       new number, so no flit leaves the window before it was accepted
   * - ``window_bound``
     - at most four flits are unacknowledged
   * - ``replay_ptr_in_window``
     - the replay pointer lies between the base and the next new number
   * - ``replay_reads_own_flit``
     - a replay read returns the seq at the pointer
   * - ``ack_within_bound``
     - once errors have stopped, the base advances or the window empties
       within ``BOUND`` cycles (a counter that restarts on ack progress and
       on an empty window)

The safety properties are checked with any timeout and limit. The progress
property needs ``i_replay_timeout`` at most ``TIMEOUT_MAX`` (1 in the proof)
and a non-zero ``i_replay_limit``, because a limit of zero stops every replay
and only a retrain recovers. ``BOUND`` is 20 cycles. The base flit is then
acknowledged within 20 cycles of becoming the base or of the end of errors,
so every outstanding flit is acknowledged within 80.

The same properties, and the environment rules as assumptions, are written as
concurrent assertions in the property module outside ``FORMAL``, and
``formal/tb_gbn.sv`` drives them in simulation. There the progress assumption
and ``ack_within_bound`` apply in every run, so the testbench keeps to the
progress settings: ``TIMEOUT_MAX`` 1, ``BOUND`` 20, a timeout of 0 or 1 and a
limit from 1 to 15, drawn per instance and held. Larger timeouts are left to
the safety proof.

The window and pointer properties are also concurrent assertions in
``bl_flit_tx_replay`` itself.

.. list-table:: Proof tasks
   :header-rows: 1

   * - task
     - properties
     - engine and mode
     - result
   * - ``safety``
     - all but ``ack_within_bound``
     - ``abc pdr``, prove
     - pass, unbounded (PDR closes near frame 30), 95 to 110 s
   * - ``progress``
     - ``ack_within_bound``
     - ``abc bmc3``, bmc
     - pass, bounded at depth 36, 35 to 65 s

The progress result is bounded, so a stall that starts late in a longer run
is not excluded. PDR did not close the progress counter within five
minutes. Runs by hand calibrated the bound at depth 36 to 40. With a timeout
of at most 1, a bound of 16 fails (a stall of 16 cycles is reached at step
28) and 20 passes. With a timeout of at most 3, 20 fails at step 32 and 24 and
28 pass.

Two faults planted by hand in a copy of ``bl_flit_tx_replay`` were caught by
the safety properties, checked with ``abc bmc3`` to depth 24, within 6 cycles.
A replay that starts from the base plus one fails ``replay_ptr_in_window``,
and the odd row of a new flit written at the next number instead of its own
fails ``accepted_odd_tag``.

In ``formal/tb_gbn.sv``, errors end once in a property module and never
return, so eight instances run side by side, each with its own stimulus. An
instance keeps ``i_faults`` high until a cycle drawn between 4,000 and 32,000.
Until then its fault rate (0, 2, 10 or 40 percent for each loss, corruption,
hold and delayed replay), its load and its ack rate change in phases, and
retrains and stretches without ``i_link_ready`` become more frequent as the
fault rate rises. Once quiet, it starts a replay whenever one is ready and
sends new flits at its load. A run fails unless NAKs, timeouts, replays, limit
hits, replayed flits and retrains all occur, and every instance accepts flits
and holds a non-empty window while quiet. The longest stall is the highest
value ``stall_r`` reached.

.. list-table:: Simulation of the proof properties, eight instances per seed
   :header-rows: 1

   * - seed
     - accepted
     - NAKs
     - timeouts
     - replays
     - limit hits
     - retrains
     - longest stall
   * - 1
     - 40,631
     - 1,209
     - 65,988
     - 63,363
     - 3,369
     - 709
     - 5
   * - 2
     - 43,857
     - 1,092
     - 53,174
     - 45,939
     - 8,024
     - 701
     - 6
   * - 3
     - 46,346
     - 959
     - 40,464
     - 37,305
     - 3,879
     - 592
     - 9
   * - 4
     - 43,662
     - 1,226
     - 58,477
     - 49,114
     - 10,185
     - 731
     - 5

Timeouts outnumber NAKs because a timeout of 0 or 1 expires before most
acks can return. The longest quiet stall seen, 9 cycles, is well inside the
bound of 20, in runs far longer than the proof depth. Two faults planted by
hand in a copy of ``bl_flit_tx_replay`` were caught on seed 1. A replay from
the base plus one fails ``replay_ptr_in_window``, and a replay count that is
not cleared on a limit hit fails ``ack_within_bound``.

Not covered
-----------

The proof leaves out ``i_flush`` and resets after the first cycle, a timeout
above 1 for progress, and payload bits other than the tag bits. CRC is
assumed to catch every corruption. The slot choice, piece debt and headers of
``bl_flit_tx`` and the real ``bl_flit_rx`` are replaced by the abstract
environment above, and each channel holds at most two entries.
