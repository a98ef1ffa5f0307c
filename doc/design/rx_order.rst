Receive ordering
================

The receive ordering unit (``lmg_rx_order``, one per port) takes every flit that passed the
receive CRC check, puts the data flits back into sequence order, passes each one through the
in-order stage, unpacks their granules into one receive buffer per VC and delivers whole
messages on ``m_axis``. In the security build the in-order stage is the decryption and tag
check of ``lmg_sec``. In the other builds ``Sec`` is 0 and ``lmg_port`` ties the stage
off. It is always ready, every presentation passes at once, so ``release`` moves with ``read``,
and the unpacker takes the presented flit directly from the reorder block instead of from
``plain_valid`` and ``plain_body``. Behaviour and latency are then cycle for cycle those of a
unit without the stage. The direct path keeps the route from the reorder RAM into the unpacker
inside the unit, where its synthesis run times it, rather than out through ``stage_body`` and
back in through ``plain_body``. It also produces the
cumulative ACK, the NAKs and the credit limits that the local transmitter places in its
headers. The unit is split into four blocks that form one pipeline.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``lmg_rx_reorder``
     - Sequence check, 256-flit reorder RAM in two banks, NAK frontier, hole pointer
   * - ``lmg_rx_unpack``
     - One flit per cycle, message framing per VC, engine-mode VC 2 to ``red_granules``
   * - ``lmg_rx_buffer``
     - Receive buffer of one VC with write-combining rows, head beat, freed-granule count
   * - ``lmg_rx_deliver``
     - Round-robin VC choice at message boundaries and the ``m_axis`` output register

Ports
-----

``lmg_rx_order`` takes the type parameters ``axis_req_t`` and ``axis_rsp_t`` (default
``lmg_axis_req_t`` and ``lmg_axis_rsp_t``), ``BufferGranules`` (default 2,048, a multiple
of 32 and a power of two) and ``Sec`` (default 0), which it passes on to ``lmg_rx_reorder``.
``lmg_port`` sets ``Sec`` to ``Cfg.EnableSec``. With ``Sec`` set, verdicts come one cycle after
each presentation and the unpacker takes ``plain_valid`` and ``plain_body``. With ``Sec`` at 0,
every presentation passes at once, ``read`` equals ``release``, and the unpacker takes the
presented flit. The selection is made at elaboration, so neither build has a path from it into
the unpacker.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - Core clock, asynchronous reset (active low)
   * - ``rx_flit``
     - in
     - ``lmg_rx_flit_t``
     - Whole flit with ``good``, at most one every other cycle
   * - ``link``
     - in
     - ``lmg_link_ctl_t``
     - Only ``reinit`` is used
   * - ``ctrl``
     - in
     - ``lmg_port_ctrl_t``
     - Only ``engine_mode`` is used
   * - ``adv``
     - out
     - ``lmg_rx_adv_t``
     - ACK point, offered NAK and the four credit limits
   * - ``nak_taken``
     - in
     - ``logic``
     - The header sent in this cycle carries ``adv.nak_seq``
   * - ``m_axis_req``, ``m_axis_rsp``
     - out, in
     - type parameters
     - Delivered messages
   * - ``m_vc_ready``
     - in
     - ``logic [3:0]``
     - The crossbar can take a message on VC v
   * - ``red_granules``
     - out
     - ``lmg_granule_t [6:0]``
     - Engine-mode VC 2 granules, in slot order, a valid bit each
   * - ``release_seq``
     - out
     - ``logic [9:0]``
     - Release pointer, the ACK point
   * - ``stage_ready``
     - in
     - ``logic [1:0]``
     - Bit k: the in-order stage can take a flit under key slot k
   * - ``stage_valid``, ``stage_body``
     - out
     - ``logic``, ``lmg_body_t``
     - Flit presented to the in-order stage, in release order. ``stage_valid`` is low in the
       cycle of a failed verdict, which withdraws the presentation behind the failed flit
   * - ``verdict_pass``
     - in
     - ``logic``
     - Verdict of the flit presented in the cycle before
   * - ``plain_valid``, ``plain_body``
     - in
     - ``logic``, ``lmg_body_t``
     - Flit from the in-order stage to the unpacker, used only with ``Sec`` set
   * - ``peek_seq``, ``peek_held``, ``peek_slot``
     - in, out, out
     - ``logic [7:0]``, ``logic``, ``logic``
     - Whether the reorder RAM holds the flit at a slot, and its key slot
   * - ``next_valid``, ``next_slot``
     - out
     - ``logic``
     - Key slot of the flit at the read pointer, held or arriving
   * - ``held_slots``
     - out
     - ``logic [1:0]``
     - Bit k: the reorder RAM holds a flit under key slot k
   * - ``flit_received``, ``duplicate``, ``out_of_window``, ``nak_sent``, ``lost_message``
     - out
     - ``logic``
     - Event pulses for the port counters

Sequence check
--------------

The reorder block keeps four pointers modulo 1024. ``read`` is the next sequence to present to
the in-order stage. ``release`` is the next sequence whose verdict is still to come, and it is
sent back as the cumulative ACK. ``read`` runs ahead of ``release`` by the presented flits that
wait for their verdicts, at most two. ``top`` is one past the highest sequence seen. The NAK frontier lies between them and marks how far the gap has been NAKed.
A bit map of 256 entries says which reorder RAM slots hold a flit. Only flits with ``valid``
and ``good`` set are looked at. The table gives the action for a data flit with sequence s,
where the offset is ``s - release`` modulo 1024.

.. list-table::
   :header-rows: 1

   * - Offset
     - Slot
     - Action
   * - 0 while a flit is under check
     - any
     - Discarded, ``duplicate`` (it is the flit under check)
   * - ``read - release``
     - empty, no flit held
     - Presented straight to the in-order stage if it is ready for the flit's key slot,
       ``read`` advances
   * - 0 to 255
     - empty
     - Written to the reorder RAM at s modulo 256, ``top`` moves to s + 1 if s is at or past it
   * - 0 to 255
     - held
     - Discarded, ``duplicate``
   * - 256 to 767
     - any
     - Discarded, ``out_of_window``
   * - 768 to 1023
     - any
     - Behind ``release``, discarded, ``duplicate``

A flit from a peer that keeps to the window is never more than 256 behind ``release``, so the
offsets 256 to 767 can only come from a faulty peer.

A null flit with sequence n moves ``top`` to n when n lies past ``top`` and no more than 256
past ``release``. Nothing else is stored for it. ``flit_received`` pulses for every good data
flit, duplicates included.

A flit at ``read`` goes straight only while the reorder RAM holds nothing, the in-order
stage is ready for its key slot and no verdict fails in this cycle. With the in-order check
(``Sec`` set) a straight flit also waits until no presentation is outstanding, so
that a withdrawn presentation is always a drained flit that is still in the RAM. Otherwise the
flit is written to the reorder RAM and drained from there. The drain reads the slot at ``read`` whenever it is held,
the in-order stage is ready for the held flit's key slot (kept in a bit map beside the held
map) and the same conditions hold.

The reorder RAM is two one-port banks of 128 flits, one for even and one for odd sequences,
each an ``lmg_ram_1p``. Consecutive drain reads alternate between the banks, so a backlog
drains at one flit per cycle, twice the line rate, while flits keep arriving. A store that
meets a drain read in the same bank waits one cycle in a defer register and is written in the
next cycle. That cycle has no arriving flit, and the drain reads the other bank, so the
deferred write always goes through. The slot counts as held from the cycle of the store. Giving
the store priority over the drain instead would lock the drain into the cycles between
arrivals and halve its rate. The bank address follows the drain, which never shares a bank with
a write, so the decode of the arriving flit reaches only the enables of the macros and not
their addresses.

Without the in-order check nothing else limits the drain. In engine mode ``lmg_rx_order``
lowers the stage-ready inputs of the reorder block in the cycle after each presentation, because
the reduction engine takes one half flit per cycle. In the security build the drain runs at one
flit per cycle while the in-order stage has keystream stored ahead, and at 8/7 of the line rate
after that (see the security unit notes).

In the security build the verdict of each presented flit comes one cycle after the
presentation, so the ACK moves one cycle later than without security. Presentations can follow
each other in every cycle, so ``read`` runs up to two ahead of ``release``. A pass moves
``release`` on by one. A fail moves ``read`` back to ``release`` and leaves the slot empty,
because the drain already cleared it, so the failed sequence is the hole at ``release``. The
flit presented in the cycle of the fail is withdrawn (``out_valid`` is the presentation register
gated by the failed verdict) and marked held again, so it drains after the replay of the
failed flit. Nothing can overwrite its slot meanwhile, because an arrival with its sequence
lies below ``read`` and counts as a duplicate. The
failed sequence is then NAKed again, ahead of the frontier walk, unless a copy of it arrives
first. The frontier itself does not move back, so no hole it has passed is NAKed a second
time.

The frontier steps over held slots at one sequence per cycle and never falls behind ``read``. At a slot that is not held it
loads that sequence into the offered NAK (``adv.nak_valid``, ``adv.nak_seq``) and steps on.
The offered NAK stays unchanged until ``nak_taken``, with one exception: a good data flit with
the offered sequence withdraws the offer in the cycle it arrives. ``adv.nak_valid`` is
therefore combinational on ``rx_flit``, so a header built in the arrival cycle already carries
an ACK, and a flit that arrives before its NAK has left is never NAKed. Every hole is NAKed at
most once by the frontier, a failed flit once more per failure, and a hole whose NAK or replay
is lost is left to the sender's replay timer.

The block also counts the held flits of each key slot (``held_slots``) and answers ``peek``
with the held bit and key slot of any RAM slot, for the keystream prediction and the key-load
rule of the security unit.

Unpacking
---------

The unpacker frames a whole flit in the cycle it arrives and can take a flit in every cycle.
For every granule it finds its VC, its position among the granules of that VC in the flit, and
its end and error bits. The framing rules per VC are the following.

* A granule with the start bit while a message is open ends the open message at the granule
  before, which gets the end and error bits. The buffer sets these bits in place when that
  granule was written in an earlier cycle.
* A valid cut mark in the flit ends the open message of its VC after the last slot. Its last
  granule gets the end and error bits, in place when it was
  written in an earlier cycle. A mark for a VC with no open message is ignored, and so is a
  mark for VC 2 in engine mode.
* A message that reaches 32 granules without an end bit is closed there with the error bit.
  The peer sends one for a message cut at its 32nd granule on ``s_axis``, and the cut mark that
  follows in the same flit or the next then finds no open message. The rule also keeps the
  start of a partial message within two buffer rows of the write pointer.
* A granule without the start bit while no message is open is dropped. Its credit is returned
  at once through the freed count.

With ``ctrl.engine_mode`` set, VC 2 granules bypass the framing rules and leave on
``red_granules`` at the slot they occupied, those of the first half one cycle after the flit
was unpacked and those of the second half, held in a register, one cycle later. VC 2 then uses
no buffer space, and its advertised limit stays at the full buffer size above its freed count.

Receive buffers
---------------

Each VC has a RAM of ``BufferGranules / 16`` rows, each row holding 16 granules with an end
and an error bit per granule (2,080 bits). It is built as two one-port banks, one for even and
one for odd rows. Granules are written through two combining rows, selected by row parity. A
row is written to the RAM in the cycle after it fills, and a row whose last granule is cut
later is written again. The reader keeps two row registers. For the beat at its read pointer it
takes each of the two rows it needs from the combining rows if they still hold it, from the RAM
data returning in this cycle, or from its row registers. When a combining row is overwritten
while the reader still needs it, the row is copied into the reader's register, so a reader that
follows closely behind the writer needs no RAM read.

Up to 14 granules are written per cycle, fewer than a row, so at most one row fills per cycle
and its commit in the next cycle still finds it in its combining row. The two rows the reader
needs lie in different banks. Each bank reads its missing row in any cycle in which that bank
is not written, because row writes take priority in their bank. Consecutive rows alternate
between the banks, so while a backlog drains into one VC at 14 granules per cycle, a reader
that has fallen behind the combining rows still finds its bank free in about every other cycle.
With a single one-port RAM the row writes took nearly every cycle of the port, the reader
starved, and one-VC goodput at 1e-2 fell to 92.4% (``make top-run-goodput CFG=link``).

A message is offered only when its last granule is in the buffer. A beat carries up to eight
granules of one message and stops at its end bit.

Delivery
--------

At a message boundary the delivery block picks, round-robin from the VC after the last one
started, a VC whose head message is complete and whose ``m_vc_ready`` bit is high. It loads
the first beat into the output register in the same cycle, so the crossbar must take a message
whose first beat appears one cycle after it lowered ``m_vc_ready``. The message then runs to
TLAST under TREADY. A VC whose ``m_vc_ready`` is low, or whose next message is not complete,
is passed over. TKEEP is whole granules from byte 0, TUSER carries the VC, the start bit on
the first beat and the error bit on the last beat of a cut message. Unused granules of a last
beat are driven as zero.

Credits and re-initialization
-----------------------------

Each buffer counts freed granules modulo 8192, adding the granules of every beat taken and
every granule dropped by the framing rule. ``adv.credit_limit[v]`` is the freed count plus
``BufferGranules``.

While ``link.reinit`` is high the unit ignores arriving flits, clears the reorder state and
the NAK offer, and sets ``release``, ``top`` and the frontier to 0. Each buffer moves its write
pointer back to the end of its last complete message and pulses ``lost_message`` once if that
dropped a partial message (pulses from several VCs are spread over consecutive cycles). If
the row of the new write pointer has already left the combining rows, it is read back from the
RAM. The freed count is set to minus the granules still held, so that the next limit equals
the free space. Since delivery starts only on complete messages, a partial message is never
being delivered at this point, and the error-bit case of the interface specification does not
arise here. The first flit may arrive in the cycle after ``link.reinit`` falls.

Messages whose first granule has not reached a buffer are counted in ``lmg_rx_order`` itself.
A pending count adds the start descriptors of every flit that the reorder block takes (neither
duplicate nor out of window) and subtracts them again when they leave. A start leaves in the
cycle after the unpacker has handled its half, or in the verdict cycle of a failed tag check.
On ``link.reinit`` the pending count, less the engine-mode VC 2 starts unpacked in the cycle
before, is added to the lost-message pulses and the count restarts at zero. Those VC 2 starts
are excluded because ``red_granules`` still carries them in the re-initialization cycle,
while the buffers ignore the unpacker output of that cycle. So a start is counted either here
or by its buffer as a partial message, never both.

The pulses leave one per cycle from a 16-bit backlog, and ``lmg_port`` merges them with the
lost-message pulses of the transmitter through a small backlog of its own, so that no pulse is
lost when both come in the same cycle.

Latency
-------

A flit valid on ``rx_flit`` in cycle t that arrives in order gives its first ``m_axis`` beat
in the following cycles, with TREADY high and no other message waiting.

.. list-table::
   :header-rows: 1

   * - Message
     - First beat valid
   * - Ends in the first half of the flit
     - t + 4
   * - Ends in the second half of the flit
     - t + 4

The four register stages are the straight-flit register, the unpacker output, the combining
row and the ``m_axis`` output register. A flit that must wait in the reorder RAM adds one
cycle. Two messages that complete together are delivered one after the other, so the second
can take one more cycle. In the security build the in-order stage registers the verdict and the
plaintext, which adds one cycle to every figure.

Assertions
----------

Each module ends with concurrent assertions. They check that flits arrive at most every other
cycle, the order ``release`` <= frontier <= ``top`` <= ``release`` + 256 and ``release`` <=
``read`` = ``release`` + the number of flits under check (at most two), that ``release`` moves
only on a pass and no flit is presented in a failing verdict cycle, that a withdrawn
presentation is a drained flit whose slot no store takes, that a straight flit never follows
an outstanding presentation, that presentation n after a re-initialization, counting passes
and the flit under check, is sequence n, that a stored flit lies in the
window, that the held counts per key slot match the held map, no write and drain read in one
bank, no store while a deferred store waits, a deferred store that is held and is not the flit
at ``read``, one presentation per cycle, a drain within three cycles of a held flit at ``read`` while the stage
is ready for it, and that the offered NAK is stable until taken or withdrawn and never names a
held slot. The buffers check that the buffer never holds more than
``BufferGranules`` granules and is never written past the credit, that a message starts only
when complete, one row write per cycle, that a cut granule is still in a combining row and
belongs to an open message, and that a cut mark ends its message. The unit checks that the pending start count never goes
below zero and equals the starts unpacked in the cycle before whenever the reorder RAM, the
in-order stage and the unpacker are empty.
The delivery block checks AXI4-Stream stability until TREADY, a start only on a ready VC, and
one VC read per cycle.

Verification
------------

The testbench ``dv/unit/rx_order/tb_rx_order.sv`` contains a sender model written from the
link rules. It takes ``Sec`` and passes it to the unit. The unit test ``rx_order`` builds it
with ``Sec`` at 0, and its in-order stage model then passes flits through as a build without
security does. The unit test ``rx_order_sec`` builds it with ``Sec`` set
(``dv/unit/rx_order_sec``), and the stage model then answers one cycle after each
presentation in every phase, which adds one cycle to the latency budget of phase 0. It packs random messages of 1 to 32 granules on all four VCs into flits, honours
the advertised credits (a message starts only with 32 granules of credit), keeps at most 256
flits unacknowledged, answers each NAK with a replay and goes back to the ACK point when its
replay timer runs out. Headers travel back with a delay of 24 cycles, one credit VC per header.
The channel loses flits and headers, passes bad flits, and injects duplicates and flits beyond
the window. ``m_axis`` sees random TREADY and long random stalls of ``m_vc_ready`` per VC,
which fill the buffers to their limit. Every granule is checked against its message and
position, every message exactly once and in order per VC, and cut messages with the error bit.
A cut message is ended in one of three ways, each of which must occur: by the next start on its
VC, by a mark in the flit of its last granule, or by a mark alone in the next flit. Marked cuts
need no later message on the VC, so a mark that is not acted on leaves a message undelivered.

.. list-table::
   :header-rows: 1

   * - Phase
     - Content
   * - 0
     - Latency, two messages per flit, no errors and no backpressure
   * - 1
     - Link mode with errors, duplicates, out-of-window flits, cut messages and backpressure
   * - 1b
     - With ``Sec`` only. As phase 1, with a stage model that stalls 10% of cycles and fails
       3% of flits. Every failure must be NAKed again or replaced by an arriving copy, and at
       least 20 failures must occur
   * - 2
     - Engine mode, VC 2 checked on ``red_granules``
   * - 3
     - Two re-initializations (four cycles and one cycle long) in mid-traffic
   * - 4
     - Twelve re-initializations inside messages of 24 to 32 granules, with the VC stalled so
       that complete messages wait in the buffer. Exactly one message and one ``lost_message``
       pulse are expected for each
   * - 5
     - Bursts of 12 and 40 lost flits with the replay timer off. Every lost sequence must be
       NAKed exactly once and no other sequence may be NAKed
   * - 6
     - Sixteen re-initializations at random points under the traffic of phase 1 (errors,
       cut messages and backpressure), with ``Sec`` also the stalls and tag failures of
       phase 1b. At least
       four must find flits in the reorder RAM and two a flit presented, under check or in
       the unpacker
   * - 7
     - Four re-initializations with 2, 30, 120 and 200 flits held behind a lost flit whose
       NAK is ignored, after 20 idle cycles. The lost messages are predicted from where each
       message lies (taken start, end not released), and at least one start must be held.
       The release point of the reference and its taken but unreleased flits must match
       ``release`` and the held map of the reorder RAM

The protocol testbench ``dv/unit/protocol/tb_protocol.sv`` connects ``lmg_replay`` and
``lmg_rx_order`` of two endpoints through a flit channel (16 cycles each way, a lost flit is
passed with ``good`` low) and controls exactly which flits and headers are lost. Endpoint A
sends one message per flit within B's credit limits, and B sends null flits that carry its
headers. Every message must leave B's ``m_axis`` exactly once and in order per VC. Every NAK
header of B is checked: for a lost flit only, at most once per hole, never for a flit that had
arrived by the cycle in which the header was built, never in a resync header, and never two in
a row while an ACK is due. The expected outcomes come from the link protocol model document.
A model of the link state machine drives the link control of each end. An end takes flits only
in resync and active, and after a core reset it pulses ``reinit`` in its first resync cycle.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Expected
   * - Timer expiry at the third replay (period 1, flit 5 and two replays lost)
     - Three selective replays of flit 5, then go-back-N. An expiry in the read cycle that picks
       the third replay is covered
   * - Frontier meets an arriving flit (flit 0 lost, B's first header built in the cycle the
       timer replay of 0 arrives, with the NAK for 0 already loaded)
     - No NAK header, ``nak_sent`` 0, one replay, no duplicate
   * - Retrain after a NAK (flits 0 to 3, flit 1 lost, retrain after the NAK for 1)
     - First header of B after resync is ACK 1. The rewind pass is not counted as go-back-N
   * - Replay lost again across the wrap (1022 lost twice, 1 lost once)
     - One NAK each, one timer expiry with the NAK of 1 outstanding, no go-back-N
   * - Lost NAK, then 300 cycles of lost headers
     - One expiry and one replay recover the NAK. Each expiry gives one replay and one duplicate
   * - Retrain in mid-replay with 128 flits held (flit 10 and its replay lost)
     - Flit 10 sent three times, no expiry. At least one flit that B had taken arrives again,
       and B counts every such copy as a duplicate. The drain releases the held flits faster
       than the rewind pass resends them, so the ACK stops the pass before all 128
   * - Bursts of 12 and 40 lost flits
     - Go-back-N exactly when a NAK finds eight outstanding (the ninth), as a reference of the
       NAK queue rules predicts. All 12 holes NAKed once, at least the first nine of 40
   * - Core reset with one end re-initializing 4 or 43 cycles before the other, in each order.
       B has freed at least 512 granules on every VC, then stalls ``m_vc_ready`` and holds over
       1,024 granules on VC 2 when it re-initializes
     - Every header that an end takes after its re-initialization has a limit no higher than
       the peer's free space plus the granules it has freed since, and an ACK and sequence of
       the new link. The complete messages that B held are delivered once and in order ahead of
       the new ones. The new limits fill VC 2 to exactly 2,048 granules, and every VC has
       2,048 granules of credit once the link is idle

In phases 3, 4, 6 and 7 the ``lost_message`` pulses must equal the messages that each ended
link life dropped. The testbench records the life in which the receiver took each message's
start (from the flit it drove and the ``duplicate`` and ``out_of_window`` outputs) and clears
it when its stage model fails the flit. A message taken in an ended life and never delivered
was dropped by the re-initialization that ended it. The reference releases a taken flit once
every sequence before it is taken. A tag failure takes back the release of the failed flit and
of every flit behind it, because the failed slot is empty and the later flits wait in the
reorder RAM for a copy of it. The failure must fall on the sequence that follows the passes of
the life.

The testbench also counts drains in the cycle after a drain, drains beside a store, deferred
stores and receive buffer row reads beside a row write, and fails if any of them never occurs.

Build and run both as for every unit testbench (fixed seed 1, ``make
build/unit_rx_order/Vtb_rx_order`` and ``make build/unit_rx_order_sec/Vtb_rx_order_sec``). In
phase 0 every second-half message completes together with a first-half message, so it is
delivered one cycle later. Neither run read a receive buffer row from both banks in one cycle.

.. list-table::
   :header-rows: 1

   * - Measurement (seed 1)
     - ``rx_order``
     - ``rx_order_sec``
   * - Latency, message ending in the first half
     - 4 to 5 cycles
     - 5 to 6 cycles
   * - Latency, message ending in the second half
     - 5 cycles
     - 6 cycles
   * - Flits stored in the reorder RAM
     - 11,303
     - 18,404
   * - Drains after a drain in the cycle before
     - 7,898
     - 13,507
   * - Drains beside a store
     - 2,152
     - 4,066
   * - Stores deferred
     - 1,040
     - 1,976
   * - Longest run of drains
     - 129 cycles
     - 129 cycles
   * - Receive buffer row reads beside a row write
     - 932
     - 835
   * - Tag failures (phase 1b), all NAKed again
     - not run
     - 88
