Replay unit
===========

Each port has one ``lmg_replay``. It keeps every data flit that the port has sent until the peer
acknowledges it, picks what goes out in each flit slot (a go-back-N resend, a NAKed flit, a new
data flit or a null flit), fills the header at send time and hands the flit to the CRC generator
as two half beats. It also runs the replay timer and asks for a retrain when the timer keeps
expiring without progress.

Design notes
------------

Files
~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl/lmg_replay.sv``
     - Slot timing, selection, header, window and ACK handling, replay counts, timer, go-back-N,
       replay RAM instance
   * - ``rtl/lmg_replay_nak_queue.sv``
     - Eight-entry NAK queue kept in sequence order

The replay RAM is one ``lmg_ram_1p`` of 256 words of ``lmg_pkg::BodyBits`` bits, indexed by
sequence modulo 256. A word holds the flit body (key slot, descriptors and slots). Header, CRC and
parity are not stored.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``
     - in
     - ``logic``
     - Core clock
   * - ``rst_n``
     - in
     - ``logic``
     - Asynchronous reset, active low
   * - ``new_flit``
     - in
     - ``lmg_tx_flit_t``
     - New data flit (valid, seq, body). Valid must stay high and the flit unchanged until
       ``new_ready``
   * - ``new_ready``
     - out
     - ``logic``
     - The flit on ``new_flit`` is sent in this slot. Does not depend on ``new_flit.valid``
   * - ``rx_ctl``
     - in
     - ``lmg_rx_ctl_t``
     - Header of a CRC-good flit from the peer (ACK or NAK field used)
   * - ``adv``
     - in
     - ``lmg_rx_adv_t``
     - Own ACK, pending NAK and credit limits to advertise
   * - ``nak_taken``
     - out
     - ``logic``
     - Pulse with the first half of a header that carries ``adv.nak_seq``
   * - ``link``
     - in
     - ``lmg_link_ctl_t``
     - ``flit_enable``, ``data_enable``, ``resync``, ``rewind`` and ``reinit`` are used
   * - ``ctrl``
     - in
     - ``lmg_port_ctrl_t``
     - ``replay_period`` and ``replay_limit`` are used
   * - ``tx_half``
     - out
     - ``lmg_half_t``
     - Half beats to the CRC generator, CRC and parity bytes zero
   * - ``ack_point``
     - out
     - ``logic [SeqBits-1:0]``
     - Oldest unacknowledged sequence
   * - ``retrain_request``
     - out
     - ``logic``
     - Pulse on the expiry that completes a run of ``ctrl.replay_limit`` without ACK progress
   * - ``flit_sent``
     - out
     - ``logic``
     - Pulse with the first half of every flit, null flits included
   * - ``replay``
     - out
     - ``logic``
     - Pulse with the first half of every resent flit (selective or go-back-N)
   * - ``go_back_n``
     - out
     - ``logic``
     - Pulse when a go-back-N pass starts on a replay count or a ninth NAK (not on a rewind)
   * - ``timer_expiry``
     - out
     - ``logic``
     - Pulse per replay timer expiry
   * - ``nak_received``
     - out
     - ``logic``
     - Pulse one cycle after every NAK on ``rx_ctl``, in the window or not

Flit slot
~~~~~~~~~

A flit slot is two cycles. While ``link.flit_enable`` is high, a cycle in which no first half is
on ``tx_half`` is a select cycle. In it the unit chooses the flit, builds its header and registers
the first half, so the first half appears on ``tx_half`` one cycle later. The next cycle (first half
on ``tx_half``) registers the second half and is the read cycle for the next slot. Halves therefore
leave back to back, and the RAM is written only in select cycles and read only in read cycles.

A second half always follows its first half, even when ``link.flit_enable`` falls in between. No
new flit starts while ``link.flit_enable`` is low, and ``tx_half.valid`` is low then.

Transmit selection
~~~~~~~~~~~~~~~~~~

In the read cycle the unit chooses the replay for the next slot: the next flit of a go-back-N
pass, or else the oldest NAK queue entry not yet replayed. It reads that flit from the RAM, and
the data arrives in the select cycle. A go-back-N start in the read cycle drops the choice but
not the read, because the start is decoded from the peer header too late for the RAM enable.
The data of such a read is never sent. In the select cycle the flit sent is:

1. the chosen replay, if one was chosen and the ACK point has not passed it meanwhile,
2. else the new flit, if ``new_flit.valid``, no go-back-N pass is running and fewer than 256 flits
   are unacknowledged (``new_ready`` is high exactly then),
3. else a null flit.

No slot starts in the cycle of ``link.reinit``. The header of a flit started then would carry
the ACK point and credit limits of the old link, and a peer that re-initialized first would take
them as limits of the new one. Data flits (new and replayed) go out only while
``link.data_enable`` is high and ``link.rewind`` is not asserted. Otherwise the slot carries a
null flit. A new
flit bypasses the RAM. Its body goes straight to ``tx_half`` and is written into the RAM in the
same cycle.

A NAK that arrives after the read cycle is served in the following slot, so a new flit may go out
once between a NAK and its replay.

Header
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``seq``
     - The flit's own sequence. For a null flit, one past the last new data flit this unit has
       sent
   * - ``data``
     - 1 for new and replayed flits
   * - ``key_slot``
     - From the body (0 for a null flit)
   * - ``resync``
     - ``link.resync``
   * - ``ack_type``, ``ack_seq``
     - NAK of ``adv.nak_seq`` when ``adv.nak_valid`` and the previous header carried no NAK,
       otherwise ACK of ``adv.ack_seq``. At least every other header carries an ACK
   * - ``credit_vc``, ``credit_limit``
     - VCs in turn, one per header, with ``adv.credit_limit`` of that VC
   * - ``reserved``
     - 0

Header fields are taken from the inputs in the select cycle. The descriptor reserved bits, the
CRC and the parity bytes are zero.

ACK, NAK queue and go-back-N
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window is ``[ack_point, next)``, where ``next`` is one past the last new data flit sent. An
ACK of ``s`` with ``s`` in ``(ack_point, next]`` moves ``ack_point`` to ``s`` and removes every
queue entry before ``s``. Other ACKs are ignored, so the ACK point never moves backwards. A NAK
outside ``[ack_point, next)`` is ignored.

The NAK queue holds up to eight sequences in order of distance from the ACK point, each with a
sent flag. An entry stays until the ACK passes it. A NAK of ``s`` in the window is handled in
this order:

1. During a go-back-N pass, or while ``link.resync`` is high, it is dropped. The pass that
   ``link.rewind`` starts when resync ends covers every NAK dropped in resync.
2. If ``s`` has been replayed three times, a go-back-N pass starts.
3. If ``s`` is already queued, nothing happens.
4. If the queue holds eight entries, a go-back-N pass starts (the ninth outstanding NAK).
5. Otherwise ``s`` is queued, not yet sent.

Every window entry counts its selective replays (NAK and timer replays, not go-back-N resends),
up to three. The count is cleared when the entry is written with a new flit, when a go-back-N pass
starts and on ``link.rewind``.

A go-back-N pass clears the NAK queue and resends every flit from the ACK point to the newest in
order. If an ACK passes the pass pointer, the pass continues from the ACK point. New flits wait
until the pass has sent the newest flit.

Replay timer
~~~~~~~~~~~~

The timer runs while a flit is unacknowledged, ``link.data_enable`` is high and no go-back-N pass
is running. It restarts when the ACK point advances and when the flit at the ACK point is sent
again. It expires ``ctrl.replay_period`` cycles after the last restart (the period must exceed the
round trip). An expiry acts on the flit at the ACK point like a NAK, except that an entry already
queued is marked not sent, so it is replayed again. A count of three, or a full queue without
that entry, starts go-back-N instead. A NAK on ``rx_ctl`` in the same cycle goes first and the
expiry is applied one cycle later. An ACK that advances, or a resend of the flit at the ACK point,
cancels a pending expiry. An expiry applied in the read cycle that picks the flit at the ACK point
finds its entry not yet sent and leaves it as it is, and the send in the next cycle restarts the
timer and cancels any expiry due then. An entry is therefore never re-armed after its third
replay, and the next expiry or NAK for it starts go-back-N.

An expiry that is due when ``link.data_enable`` falls is dropped, because the rewind at the end
of resync starts a go-back-N pass over every unacknowledged flit.

Expiries without ACK progress are counted. The expiry that brings the run to
``ctrl.replay_limit`` pulses ``retrain_request`` and starts a new run. ACK progress,
``link.rewind`` and ``link.reinit`` clear the run. A limit of 0 never requests a retrain.

Link control
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Input
     - Effect
   * - ``flit_enable`` low
     - No new flit starts
   * - ``data_enable`` low
     - Null flits only. The timer is held at zero. ACKs and NAKs are still processed
   * - ``rewind`` (pulse)
     - The NAK queue and replay counts are cleared and a go-back-N pass starts from the ACK point.
       The slot selected in that cycle carries a null flit
   * - ``reinit`` (pulse)
     - Everything is discarded. ACK point, next sequence, queue, counts, pass and timer go to 0.
       No slot starts in that cycle, and the first flit of the new link starts in a later one

Latency
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - ``new_flit`` accepted (valid and ready) to its first half on ``tx_half``
     - 1
   * - NAK on ``rx_ctl`` to the first half of the replayed flit on ``tx_half``, no other replay
       pending
     - 3 or 4, by slot phase

The NAK path is one cycle into the queue, a wait of 0 or 1 cycle for the read cycle, one cycle of
RAM read and one cycle of header and output register.

Assertions
~~~~~~~~~~

The modules carry concurrent assertions for: RAM read and write never in one cycle, halves back to
back, the ACK point moving only on an ACK in the window (or reinit), at most 256 flits
unacknowledged, the NAK queue within eight entries and packed in sequence order with no
duplicates, no insert into a full queue, new flits in sequence, ``new_flit`` held until
accepted, replay reads inside the window, no selective replay past three, no timer re-arm of
the entry being replayed in the same cycle, and never two NAK headers in a row.

Verification
------------

The unit testbench is ``dv/unit/replay/tb_replay.sv``. It drives the unit through a channel model
with 16 cycles of delay each way and a peer receiver written from the link protocol rules. The peer
holds a 256-flit reorder window, NAKs every hole once (a gap found from a later data flit or a
null flit), sends one header per flit slot with at least every other header an ACK, and
acknowledges cumulatively. The testbench decodes every flit on ``tx_half`` and checks it against
its own record of the accepted flits and the rules above: header fields from the inputs of the
select cycle, null sequence, body of every replay, window limit, order of go-back-N passes, that
every selective replay answers a NAK or timer expiry still in force, ``ack_point`` every cycle,
and every event pulse. It runs on a fixed seed and ends with ``PASS tb_replay``.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Checks
   * - basic
     - 500 flits with and without gaps, no replay, no expiry
   * - single NAK
     - Eight single losses at both slot phases, one replay each, NAK-to-replay latency at most 5
   * - bursts of 8, 9, 12 and 40
     - 8 losses recover without go-back-N. With 9 or more, go-back-N starts the cycle after the
       ninth NAK arrives. NAKs during the pass are dropped
   * - third replay lost, timer
     - A flit and its three replays lost. Three expiries, each a period after the replay before it,
       then go-back-N
   * - third replay lost, NAK
     - The peer NAKs every lost replay. NAKs of a queued flit add no replay, and the fourth NAK
       starts go-back-N
   * - replay lost again after go-back-N
     - Counts cleared by the pass, so the next expiry replays the flit without another pass
   * - oldest NAK first
     - Three NAKs queued out of order while data is disabled are replayed in sequence order
   * - lost NAK, lost ACKs
     - The timer replays the flit at the ACK point and the link drains without go-back-N
   * - progress limit
     - ``retrain_request`` on the third expiry with a limit of 3
   * - window full
     - Exactly 256 flits outstanding with ACKs blocked, then drains
   * - out-of-window ACK and NAK
     - Ignored. A NAK in the window is replayed, a second NAK of it is not
   * - rewind
     - Retrain in mid-traffic with losses, resync null flits, then a pass from the ACK point
   * - re-initialization
     - Pulse in the first resync cycle, sequences restart at 0
   * - random
     - 3,000 flits at 1% loss each way, and 3,000 at 0.1% forward loss

The protocol testbench ``dv/unit/protocol/tb_protocol.sv`` joins two ports (``lmg_replay`` and
``lmg_rx_order`` each) through a flit channel with 16 cycles of delay each way and runs the
directed tests of the link protocol model document. It is described in the receive ordering
document.

Build and run it from the repository root::

   make build/unit_replay/Vtb_replay
   build/unit_replay/Vtb_replay +verilator+rand+reset+2 +verilator+seed+1
