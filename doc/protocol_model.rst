Link protocol models
====================

The ACK/NAK, selective replay, go-back-N and retrain protocol of a port is
checked with the explicit-state model checker rumur before and alongside the
RTL of lmg_replay and lmg_rx_order. Two Murphi models live in ``dv/model``:

* ``link.m`` is the message model. Every transmit, receive, loss, timer
  expiry and retrain is an atomic rule, and rumur explores every
  interleaving.
* ``pipe.m`` is the pipeline model. One step is one flit slot (two cycles),
  and inside a slot the two units read and write their tables in the order
  the RTL does, so that requests meeting on one sequence number collide.

``pipe.m`` is checked in two configurations. In ``pipe`` the in-order stage
takes a flit in every cycle, as in the link and default builds outside
engine mode, so a backlog in the reorder RAM drains at two flits per slot.
In ``pipe_stall`` (constant ``STALL`` set to 1) the stage may refuse a flit
in any cycle. This covers the security build, whose stage refuses a flit
while its keystream is not ready and otherwise takes one per cycle, and
engine mode, which refuses the cycle after each presentation.

Both models check the same properties. A message that a state does not expect
(an ACK beyond the newest flit, a NAK outside the window, a data flit beyond
the window, a credit limit beyond the buffer) stops the check with an error,
so every such case below is shown unreachable rather than ignored.

Running the models
------------------

You run both models with::

   dv/model/run.sh

The script needs the ``rumur`` package (``apt-get install rumur``). For each
configuration it generates the verifier into ``build/model`` (for
``pipe_stall`` from a copy of ``pipe.m`` with ``STALL`` set to 1), compiles
it with ``cc -O2 -mcx16`` and runs it. It prints every cover point with its hit
count, then ``PASS <model>`` with the states explored and the wall time, or
``FAIL <model>`` with the first lines of the error trace. It exits non-zero
when rumur is missing, a model fails to build, any property fails or any
cover point is never reached.

What is checked
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - How it is checked
   * - Exactly once, in order
     - Every stored flit carries its sequence extended by one epoch bit
       (modulo 32). The receiver checks on every delivery that the flit is
       the next one, and on every discard that the flit was delivered
       before. A flit taken for another across the wrap fails both checks.
   * - No unacknowledged flit freed
     - Invariant: ACK point <= release <= next new sequence, in extended
       sequence space, and at most one window apart. ``pipe.m`` also checks
       that the replay RAM holds every unacknowledged flit and that a replay
       never reads a freed or rewritten word.
   * - Credits conserved
     - Invariant: units sent minus units freed never exceed the buffer, and
       the limit known to the transmitter is never more than one buffer
       ahead of what it sent. A delivery into a full receive buffer is an
       error.
   * - No deadlock
     - rumur deadlock detection (``stuttering`` for ``link.m``, ``stuck``
       for ``pipe.m``, whose idle slots repeat a state legitimately).
   * - Progress
     - Any state may switch the channel to quiet (no loss, no retrain, no
       new data). From then on a fixed fair schedule runs, and the model
       fails if the link goes more than a set number of steps (16 in
       ``link.m``, 18 slots in ``pipe.m``) without releasing, acknowledging
       or freeing anything before it is drained: everything sent delivered,
       acknowledged, freed and its credit returned, both sides active.
       Because every state can go quiet, this shows that from every
       reachable state the link can deliver all outstanding messages once
       the channel stops losing.

The corner cases of the specification are cover points, and a cover point
that is never reached fails the run:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Corner case
   * - ``replay lost again with a second NAK across the wrap``
     - A replayed flit is lost again and the timer expires on it while a
       second NAKed sequence, on the other side of the sequence wrap, is
       outstanding.
   * - ``timer recovers a lost NAK``
     - The NAK of the hole at release was lost, nothing is in flight, and
       the timer replays the flit at the ACK point.
   * - ``retrain in mid-replay with the reorder RAM half full``
     - Retrain while a go-back-N pass or NAK replays are outstanding and
       half of the reorder RAM is occupied.
   * - ``retrain while a replay read is in flight`` (``pipe.m``)
     - Retrain in the slot after a replay was selected, with the reorder
       RAM half full.
   * - ``NAK for the sequence being read`` (``pipe.m``)
     - A NAK arrives for the sequence selected for replay in the same slot.
   * - ``ACK frees the entry being read`` (``pipe.m``)
     - An ACK passes the sequence selected for replay in the same slot.
   * - ``hole filled while release moves`` (``pipe.m``)
     - A flit fills a hole in the slot in which the drain moves release.
   * - ``two drains in one slot`` (``pipe.m``)
     - The drain takes a held flit in both cycles of a slot.
   * - ``flit stored in cycle 0 drained in cycle 1`` (``pipe.m``)
     - A flit written to the reorder RAM leaves it in the next cycle.
   * - ``flit at release stored while the stage refuses it``
       (``pipe_stall``)
     - The flit at ``release`` arrives to an empty reorder RAM and is
       written because the stage refuses it.
   * - ``held flit at release refused in cycle 0`` (``pipe_stall``)
     - The stage refuses the held flit at ``release`` in cycle 0 and takes
       it in cycle 1.

The two cover points of a refusing stage are hit trivially in ``pipe``,
where the stage never refuses, and are counted only in ``pipe_stall``.
Other cover points confirm go-back-N on the replay count and on NAK queue
overflow, the resync rewind into a pass, a null flit opening a gap, a
duplicate discarded across the wrap, a full window, exhausted credit, a lost
NAK header, a go-back-N start in a slot that selected a NAK replay, and a
drain in a slot with an arriving flit.

Sizes
-----

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 36

   * - Parameter
     - Design
     - ``link.m``
     - ``pipe.m``
     - Reason
   * - Sequence space
     - 1,024
     - 16
     - 16
     - Four bits, as the requirements ask.
   * - Window
     - 256
     - 4
     - 4
     - Same quarter of the sequence space as the design (see below).
   * - NAK queue
     - 8
     - 2
     - 2
     - A third outstanding NAK overflows, and three holes fit in the window.
   * - Replays before go-back-N
     - 3
     - 2
     - 1
     - Two lets the timer re-arm a replayed entry once. One still lets the
       slot hazard on the count occur.
   * - Receive buffer, credit space
     - 2,048, 8,192
     - 4, 8
     - 4, 8
     - The buffer equals the window, so either limit can stop the
       transmitter. The space is twice the buffer (four times in the
       design), more than the absolute compare needs.
   * - Flits in flight each way
     - many
     - 1
     - 1 slot
     - See below.
   * - Virtual channels
     - 4
     - 1
     - 1
     - See below.

The window must divide the sequence space (the RAMs are indexed by sequence
modulo the window), so 4 and 8 are the candidates in a 4-bit space. The
receiver sees data flits at distances from release of -W to W-1 and null
flits at 0 to W, so it needs W < 16 - W to tell a duplicate from a null that
reveals a full window. A window of 8 fails that test, and a window of 4
leaves, like the design, a protocol-error region between the two
(distances 5 to 11 here, 257 to 767 in the design).

A channel of one flit each way loses no behaviour of the endpoints. The
channel is FIFO, so a receive or loss at its head commutes with a send at its
tail, and any run with two flits in flight can be reordered into one with a
single flit in flight that reaches the same endpoint states. The properties
concern only endpoint state.

One VC is enough because the credit counters of different VCs never
interact. The receive buffers are all credit-protected, so the unpacker never
stalls and the sequence protocol never waits on a VC. Each flit of
``link.m`` carries one credit unit of the modelled VC.

The second direction of data is left out of both models. The only coupling
between the two directions is that the ACK/NAK and credit fields of one ride
in the headers of the other, and the models let the reverse direction send a
header at any moment (``link.m``) or in every slot (``pipe.m``), which
covers every timing that reverse data traffic can produce. Losses of those
headers are modelled.

What the models leave out
-------------------------

* Timer periods. The timer may expire at any moment while a flit is
  unacknowledged, outside a go-back-N pass, so early expiries are covered.
  On a quiet channel it expires after 6 slots without progress
  (``pipe.m``) or when nothing else can move (``link.m``).
* The retrain triggers. A retrain may start in any state before the
  channel goes quiet.
* A reset of the peer (fresh init), lmg_sec and message packing across
  flits. Exactly-once delivery is not claimed across a peer reset. The
  credit rule across a re-initialization (interface specification, section
  Credits) is checked instead by the ``protocol`` unit testbench, with the
  two ends re-initializing at different times, by the top tests
  ``reset_credit_hold_a`` and ``reset_credit_hold_b``, and by the
  ``tx_credit`` proof against a modelled receiver.
* In ``pipe.m``, the crossbar frees one buffer unit per slot instead of at
  random, and the replay limit is 1. ``link.m`` keeps both free.
* Header processing takes one slot in ``pipe.m``. A deeper receive
  pipeline only delays headers, which ``link.m`` covers.
* The in-order stage of the security build appears in ``pipe_stall`` only
  as a stage that may refuse a flit in any cycle. Its verdict one cycle
  after each presentation, tag failures and the second NAK of a failed flit
  are left out, and are checked by the receive ordering unit testbench
  (phase 1b). ``pipe_stall`` lets the stage refuse any cycle, so its result
  holds whatever the sustained drain rate of the security build (8/7 of the
  line rate), except that on a quiet channel the stage takes at least the
  flit of cycle 0 of every slot, so that progress can be checked.
* The bank conflict of the reorder RAM is left out. A store that meets a
  drain read in its bank is written one cycle later, but its slot counts as
  held from the store, so the conflict changes no state the protocol sees.

Protocol rules
--------------

These rules are what the models check. lmg_replay and lmg_rx_order must
implement them as written. All sequence arithmetic is modulo 1,024, and
"distance from x to y" means (y - x) mod 1,024.

Receiver
~~~~~~~~

1. A data flit at distance d from ``release`` is in the window for
   d < 256, a duplicate for d >= 768 and a protocol error otherwise. A null
   flit is valid for d <= 256 and a protocol error otherwise. The models
   show that neither protocol error occurs, and that no null flit is ever
   behind ``release``.
2. Duplicates are recognised by distance only: a window flit whose reorder
   slot is occupied is discarded, and so is every flit at distance 768 or
   more. Across the wrap nothing else is needed, because a duplicate is at
   most 256 behind ``release`` and a new flit at most 255 ahead.
3. A data flit at ``release`` goes straight to the in-order stage when the
   reorder RAM holds nothing and the stage takes it. Any other window flit
   is written to the reorder RAM at sequence modulo 256. The flit at
   ``release`` is drained in every cycle in which it is held and the stage
   takes it, so up to two flits per slot.
4. ``top`` becomes s + 1 for a window data flit s beyond it and n for a
   null flit n beyond it (compared by distance from ``release``). A null
   flit n says that every sequence before n was sent, so raising ``top``
   to n puts every missing one of them behind the NAK frontier. Nothing is
   stored for a null flit.
5. The NAK frontier lies between ``release`` and ``top``. When ``release``
   passes it, it is moved up to ``release``. Each outgoing header may take
   one step: if the frontier is behind ``top`` it examines one sequence and
   advances by one. A sequence that is not held is NAKed. A held sequence,
   or one whose flit is being classified in the same slot, is skipped and
   the header carries an ACK. Every hole is NAKed at most once, and a lost
   NAK is recovered by the sender's timer.
6. The one ACK/NAK field carries a NAK only from the frontier step. It
   carries no NAK in resync, and none when the previous header carried a
   NAK and ``release`` has moved since the last ACK was sent. Every other
   header carries ACK = ``release``, so the ACK is repeated in every idle
   header and advances at most one header after ``release`` moves. Both
   bits (previous header was a NAK, ACK due) survive a retrain.
7. Every header carries the credit limit = units freed + buffer size
   (modulo 8,192) of the VC in turn.

Transmitter
~~~~~~~~~~~

8. A null flit carries one past the last new data flit that lmg_replay
   has sent. An idle transmitter sends a null flit in every slot, in
   resync too, because the peer leaves resync only on a CRC-good flit.
9. An ACK a at distance d from the ACK point must satisfy d <= next - ACK
   point (otherwise a protocol error, shown unreachable). It frees the d
   oldest entries, removes every NAK queue entry it passed, moves a
   go-back-N pointer that it passed up to a, and ends the pass if the
   pointer then equals ``next``.
10. A NAK s is dropped during a go-back-N pass. Otherwise, if entry s has
    been replayed 3 times, go-back-N starts. If s is already queued, the
    NAK is dropped. If the queue holds 8 entries, go-back-N starts.
    Otherwise s is queued as unsent. A NAK outside the unacknowledged
    window is a protocol error, shown unreachable.
11. The NAK queue serves the unsent entry nearest the ACK point. Sending it
    marks it sent and counts one replay of the entry. An entry leaves the
    queue only when the ACK passes it.
12. The replay timer runs while a flit is unacknowledged, the link is
    active and no go-back-N pass is running. It restarts when the ACK point
    advances or when the flit at the ACK point is selected for resending. An
    expiry in the same slot as either of these is dropped. On expiry, if the
    entry at the ACK point has been replayed 3 times, go-back-N starts. If
    it is queued, it is marked unsent again. If the queue is full,
    go-back-N starts. Otherwise it is queued as unsent.
13. Go-back-N sets its pointer to the ACK point, clears the NAK queue and
    every replay count, and then sends every entry from the pointer to
    ``next`` - 1 in order, ahead of any other source. It ends when the
    pointer reaches ``next``. The timer is held during the pass.
14. A replay selected in the slot in which an ACK frees its entry is still
    sent. The receiver discards it as a duplicate, so no squash logic is
    needed.

Retrain and resync
~~~~~~~~~~~~~~~~~~

15. A retrain loses every flit on the wire and the flit selected but not
    yet sent. A new data flit in that position keeps its sequence and its
    replay RAM word, so the rewind resends it.
16. In resync the transmitter sends null flits and every header carries
    ACK = ``release``. The receiver leaves resync on its first CRC-good
    flit. The transmitter leaves it on its first CRC-good header: it applies
    the header's ACK if it carries one, clears the NAK queue and replay
    counts, and starts a go-back-N pass from its ACK point if any flit is
    unacknowledged. The ACK point, ``next``, the replay RAM, ``release``,
    ``top``, the frontier, the reorder RAM and all credit counters survive.

Credits
~~~~~~~

17. The transmitter keeps the last limit it received and may send while
    limit != sent (modulo 8,192). The models show that limit - sent
    (modulo 8,192) never exceeds the buffer size. With 2,048 units of buffer
    the half-range test "limit - sent in 1 to 4,095" therefore gives the
    same answer in the design.

Slot order in the RTL
~~~~~~~~~~~~~~~~~~~~~

18. lmg_replay decides on the arriving header, the timer and the next
    selection from the state at the start of the slot, and writes back at
    the end of the slot in this order: the selection (mark sent, count,
    pointer advance), the ACK (free, trim, go-back-N pointer), the timer
    re-arm, the NAK queue insert, a go-back-N start (which clears the
    queue and counts written in the same slot), and the resync rewind.
19. The replay RAM is read for a replay in cycle 1 of the selection slot
    and written with a new flit in cycle 0 of the next slot. A word is
    rewritten only after the ACK has removed its sequence from the NAK
    queue and the go-back-N range in the same write-back, so a replay never
    reads a freed word.
20. lmg_rx_order classifies an arriving flit in cycle 0 against the state
    at the start of the slot, and in the same cycle hands it over straight
    or drains the flit at ``release``. The reorder RAM write and the update
    of ``top`` take effect at the end of cycle 0. The header is built in
    cycle 1 and sees the drain and the write of cycle 0. In cycle 1 the flit
    then at ``release`` is drained, which can be the flit written in
    cycle 0.

How the RTL follows rule 6
~~~~~~~~~~~~~~~~~~~~~~~~~~

lmg_rx_order offers one NAK at a time from its frontier and holds the offer until a header
takes it. lmg_replay builds the header and decides whether the offer goes out. It sends the
offered NAK unless the port is in resync, or the previous header carried a NAK and ``release``
differs from the ACK of the last ACK header it sent. A held offer waits for the next header. Both
bits survive a retrain and are cleared by a re-initialization, together with ``release``. An
earlier RTL sent a NAK in resync and never sent two NAK headers in a row. Both cost only
performance, and the model was not changed for this.

The unit testbench of lmg_replay checks every header against this rule and fails unless the run
sent a NAK header right after a NAK header with no ACK due, held a NAK back for a due ACK and
held one back in resync. The ``protocol`` unit testbench fails on a NAK in a resync header and
on two NAK headers while an ACK is due.

Results
-------

The figures below come from ``dv/model/run.sh`` (``make model``) with rumur
2025.02.02 on an 8-core machine that was shared with a top-level testbench
build and other jobs (load average 17 to 30), so the wall times are longer
than an idle machine gives. The whole script took 23 minutes. ``link.m`` is
unchanged since the run before, and gives the same state count.

.. list-table::
   :header-rows: 1
   :widths: 16 22 22 14 26

   * - Configuration
     - States
     - Rules fired
     - Wall time
     - Result
   * - ``link``
     - 19,403,936
     - 61,926,112
     - 227 s
     - No error, every cover point hit
   * - ``pipe``
     - 1,046,022
     - 5,549,244
     - 103 s
     - No error, every cover point hit
   * - ``pipe_stall``
     - 3,726,246
     - 75,481,761
     - 1,014 s
     - No error, every cover point hit

With the drain at two flits per slot, ``pipe`` reaches fewer states than the
earlier model with one flit per slot (1,502,534), probably because a backlog
leaves the reorder RAM sooner. Neither configuration found a fault in the
rules above. At model size, exactly-once delivery, the credit bound and
progress therefore hold with the drain of the link and default builds and
with an in-order stage that refuses flits, as in the security build and in
engine mode.

Counterexamples and directed tests
----------------------------------

The models found the faults below in rules that the architecture states or
leaves open. Each fix is part of the rules above, and each trace is a
directed test for the top-level testbench. Sequences are given for the
design (replay limit 3). Every test ends with the scoreboard checks of the
invariants.

Timer expiry re-arms a flit that is being replayed
   With the count read at the start of the slot, a timer expiry in the slot
   that selects the flit at the ACK point for its third replay saw a count of
   2, marked the entry unsent again, and the next slot replayed it a fourth
   time instead of starting go-back-N. Fixed by rule 12: resending the flit
   at the ACK point restarts the timer, so the expiry is dropped.

   Directed test: set the replay timer to its minimum. Send flit 5 and
   corrupt it and its first two replays. Let the timer expire in the slot in
   which the third replay of flit 5 is selected. Expected: flit 5 is
   replayed exactly 3 times, the next expiry or NAK for it starts go-back-N,
   and it is delivered once.

The NAK frontier NAKs a flit that arrives in the same slot
   The header is built in cycle 1 and read the reorder RAM occupancy before
   the cycle-1 write of the flit classified in that slot. In the trace, flit
   0 is lost, null flit 1 opens the gap, and the timer replay of flit 0
   arrives in the slot in which the frontier reaches sequence 0. The header
   NAKed 0 although it had arrived, which costs a replay and one of the
   three replays of the entry. Fixed by rule 5: the flit classified in the
   slot counts as held.

   Directed test: from sequence 0, corrupt data flit 0, let null flit 1
   through, and delay the receiver's next header so that the timer replay of
   flit 0 arrives in the slot in which the frontier examines 0. Expected: no
   NAK for 0 is sent, flit 0 is delivered once, and the NAK counter stays at
   zero.

Two NAK headers while an ACK is due
   A first version of rule 6 cleared the "previous header was a NAK" bit on
   retrain. A NAK header was sent while ``release`` had moved, the link
   retrained, the receiver left resync on the first null flit, and the next
   header was a NAK again, so the ACK waited two headers. Fixed by keeping
   the bit across a retrain.

   Directed test: send flits 0 to 3, corrupt flit 1, let flit 0 be
   delivered, and force a retrain right after the receiver sends the NAK
   for 1. Expected: the first header after resync that is not an
   ACK-only resync header carries ACK = 1, and flits 0 to 3 are delivered
   once, in order.
