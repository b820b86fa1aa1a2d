Protocol models
===============

The link protocol and the transmit pipeline were model-checked in Murphi
before their go-back-N logic was written. ``make model`` runs both with Rumur
(the generated C is compiled with ``-O2 -mcx16``) and fails when a model
reports an error or runs past five minutes. The models are not part of CI.

Link messages
-------------

``model/link.m`` holds two sides. Side A sends DATA, side B returns ACKs with
its ack, NAK and cumulative credit count, and both run the link state machine
with INIT (fresh, seen, active and heard flags), retrain and reset. A reset
stands for ``LINK_CTRL.RESTART`` too, since both discard the side's state and
retrain both sides. B takes DATA in INIT as in ACTIVE, as the receiver does, a
fresh side with seen set flushes on a fresh INIT with seen clear, and A takes
the credit count of every ACK and INIT except while it is fresh. A message
that a state does not expect is an error.

.. list-table::
   :header-rows: 1

   * - size
     - value
   * - sequence numbers
     - 2 bits, window of 2 flits
   * - receive slots (credits)
     - 1
   * - messages in flight per direction
     - 2, any of them can be corrupted
   * - faults per run (corruptions, retrains, resets)
     - 2
   * - replays without progress before a retrain
     - 2

It checks that every DATA flit is delivered once and in order within an epoch,
that no segment arrives without a free slot, that the transmitter never holds
more than the window, that credits in use plus segments in flight plus slots
held stay constant while both sides are ACTIVE in one epoch, and that from
every reachable state the link can come up and deliver everything (a Rumur
liveness property). Ghost state follows whether B's receive state belongs to
A's current transmit epoch. After a flush of A it does when B has taken no
DATA since its own last flush. After a flush of B it does when A has sent no
DATA since its last flush, or when it did before and B had taken no DATA since
its previous flush. Two invariants use it: no side is ACTIVE while B's receive
state belongs to an earlier epoch of A, so no handshake completes on an INIT
of the peer's previous epoch, and A never holds a credit count that B sent
while its receive state belonged to one. The constants ``HEARD_AGREE`` and
``FRESH_NO_CREDIT`` switch off the two rules of the heard flag. With
``HEARD_AGREE`` false, a fresh side with seen clear agrees with every fresh
INIT with seen set, and the model fails "one epoch when active" in 15 steps:
B, fresh with seen set, takes A's DATA in INIT, A's answer to B is lost, A is
reset, and A completes on B's next INIT, which still acknowledges A's previous
epoch. With ``FRESH_NO_CREDIT`` false, a fresh side takes every count, and the
model fails "credit of the current epoch": a reset A takes the count of an
INIT that B sent before it learned of the reset.

The model leaves out data in the B to A direction, the tunnel credit classes
and the INIT period, and fires the ACK refresh only when it carries news. To
stay within five minutes the replay timer expires only while nothing is in
flight in either direction. An expiry with flits or acks in flight is checked
by the transmit pipeline model below and by the go-back-N proof. The run
explores 3.7 million states in 111 s.

Transmit pipeline
-----------------

``model/flit_tx.m`` follows the transmitter cycle by cycle: slot choice, the
replay-table write or read, beat 0 and beat 1, then the receiver's checks and
its one-piece-per-cycle unpacking. Its sizes are the proof sizes: 3-bit
sequence numbers and a 4-entry window. Every ack field can be delayed or
overwritten by a newer one, the replay timer can expire in any cycle with
flits outstanding, and two flits per run can be corrupted. It checks that a
replayed flit reads back what was written for its sequence number, that the
receiver's piece queue never holds more than four pieces, that the window and
replay pointer stay consistent across sequence wrap, and that everything is
delivered once errors stop.

Findings
--------

.. list-table::
   :header-rows: 1

   * - finding
     - decision
   * - Two ACTIVE sides that answer every agreeing INIT with seen set keep
       answering each other forever.
     - INIT carries an active bit. A side answers only INITs with active
       clear.
   * - A lost ACK that carried the last credit return stalls the
       transmitter with nothing left to send, so nothing triggers a new ACK.
     - The periodic ACK refresh is required, not optional.
   * - After a reset of side A, a stale resuming INIT and a stale DATA flit
       from before the reset completed side B's handshake, and B accepted the
       old flit while A restarted at sequence zero.
     - A reset retrains the PHY on both sides, so nothing sent before the
       reset survives it. The specification states this as a property of the
       PHY that the protocol relies on.
   * - With agreement only between equal states, a retrain while one side is
       ACTIVE and the other still fresh leaves both sending INITs forever
       (liveness violated).
     - A fresh side with seen set and a resuming side agree, and seen is kept
       through a retrain.
   * - A replay that ignores the piece debt overflows the piece debt bound.
     - Replays wait for an empty slot, as the specification states.
   * - A side that was reset while its peer was fresh with seen set, after
       the peer had taken DATA in INIT, completes on the peer's next INIT,
       whose seen flag, counts and expected sequence number belong to the
       side's state before the reset. A reset side also takes the credit
       counts of INITs that it ignores.
     - INIT carries a heard flag, cleared on every training. A fresh side
       with seen clear agrees with an INIT with seen set only when heard is
       set, and a fresh side takes no credit counts.
