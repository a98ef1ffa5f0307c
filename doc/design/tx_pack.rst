Transmit packer
===============

``lmg_tx_pack`` turns the ``s_axis`` stream and the reduction results of one port into numbered
data flits for ``lmg_replay`` (or ``lmg_sec``). Beats are written into a small queue per VC, a
weighted round-robin arbiter picks whole messages from the four VC queues and the result queue,
and a granule gearbox packs the chosen beats into flit bodies of up to 14 granules. A flit leaves
as soon as the flit register is free, partly filled or not, so the latency does not depend on
the load.

=================== ================================================================
Module              Job
=================== ================================================================
``lmg_tx_pack``     Top, lost-message counter
``lmg_tx_ingress``  ``s_axis`` framing, TKEEP rounding, room promises, four VC queues
``lmg_tx_queue``    Flop FIFO of beats (one per VC)
``lmg_tx_result``   Result queue, two results, presented as two beats each
``lmg_tx_credit``   Granules sent and credit limit per VC
``lmg_tx_arbiter``  Message-boundary arbitration and the staging register
``lmg_tx_gearbox``  Granule store, flit assembly, sequence numbers, 256-flit window
``lmg_tx_pkg``      Beat type and sizes shared by these modules
=================== ================================================================

Ports
-----

Parameters: ``axis_req_t`` and ``axis_rsp_t`` (default ``lmg_axis_req_t`` and
``lmg_axis_rsp_t``, fields accessed by name) and ``Sec`` (default 0). With ``Sec`` set, slot 13
of every flit is left empty for the tag and a flit carries 13 granules.

=================== ====== ====================================================================
Port                Dir    Meaning
=================== ====== ====================================================================
``clk``, ``rst_n``  in     Core clock, active-low asynchronous reset
``s_axis_req``      in     TVALID, TDATA, TKEEP, TLAST, TUSER of the crossbar stream
``s_axis_rsp``      out    TREADY
``s_vc_ready``      out    Bit ``v``: the VC ``v`` queue can take a whole 32-granule message
``result_valid``    in     Pushes one whole result; allowed only while ``result_ready`` is high
``result``          in     ``lmg_red_msg_t``, sent as a 9-granule VC 2 message
``result_ready``    out    The result queue has room for one more result
``ctrl``            in     Only ``vc_weight`` is used
``link``            in     ``data_enable``, ``reinit`` and ``peer_engine_mode`` are used
``rx_ctl``          in     ``credit_vc`` and ``credit_limit`` of every good received header
``ack_point``       in     Oldest unacknowledged sequence, from ``lmg_replay``
``flit``            out    ``lmg_tx_flit_t`` with valid, sequence and body (key slot 0)
``flit_ready``      in     The flit is taken in a cycle with valid and ready high
``tkeep_error``     out    Pulse per beat whose TKEEP broke the rules
``overlength``      out    Pulse per message cut at 32 granules whose further beats are dropped
``lost_message``    out    Pulse per message dropped by a re-initialization
``framing_error``   out    Pulse per stray beat, per message cut by a start beat, and per start
                           beat right after a cut at 32 granules
=================== ====== ====================================================================

Every output pulse is registered. TREADY depends combinationally on the TUSER of the offered
beat.

Stream ingress
--------------

A beat carries eight granules. A beat that is not the last of its message always counts as
eight granules. On the last beat the granule count runs to the highest granule with any kept
byte, at least one. ``tkeep_error`` pulses when TKEEP differs from the all-ones mask of that
many granules, and the data of the rounded-up granules is sent as it was on TDATA.

The ingress tracks one open message for the whole stream and takes its VC from the start beat.

* A fourth beat without TLAST cuts the message after its 32nd granule. The beat is queued
  with its granules as a cut beat, without an end-of-message mark. A start beat offered next
  makes ``framing_error`` pulse and opens the next message. Otherwise the beats up to TLAST are
  dropped, and ``overlength`` pulses once, at the first of them. A start beat among them opens
  the next message without a pulse.
* A beat without the start bit while no message is open is dropped and ``framing_error`` pulses.
* A start beat offered while a message is open ends that message at once, in the cycle in which
  it first appears, whether or not it is taken then. ``framing_error`` pulses. The open message
  is closed without an end-of-message mark.

The open message is closed on offer rather than on acceptance to avoid a deadlock. The start
beat may have to wait for its own queue to drain, and that queue can drain only once the open
message is complete.

TREADY is low while the unit is in reset and in the first cycle after it, and for a start beat
while its VC queue holds more than four beats. It is never low for any other beat. Each VC
queue holds eight beats. A start beat reserves four beats (a whole 32-granule message), so
``s_vc_ready[v]`` is high while the beats queued on VC ``v`` plus the unused reservation of an
open message on VC ``v`` come to at most four. The four spare beats let a source start the
next short message (a two-beat reduction contribution) in the cycle its last beat is taken,
so one contribution per flit slot is taken without a gap. A source that starts a message while
``s_vc_ready`` of its VC is high therefore never sees TREADY drop inside it.

Results are pushed whole into a two-entry queue and leave as a beat of eight granules (the
header and block granules 0 to 6) and a beat of one granule. ``result_ready`` is high while the
queue holds fewer than two results.

Arbitration and credit
----------------------

The arbiter has five sources: the four VC queues and the result queue, which is charged to VC 2
and uses the VC 2 weight. It picks a source only at a message boundary and then takes one beat
of that message per cycle until its end. A source is eligible when the beat at its head starts
a message and the VC has credit for a whole message. The source holding the turn keeps it for
``vc_weight`` messages (a weight of 0 counts as 1). After that, or when it has nothing
eligible, the turn passes to the next eligible source after it in the order VC 0, 1, 2, 3,
results.

Credits are absolute. For each VC the unit keeps a 13-bit count of granules sent, increased
when a beat is taken from its queue, and the last ``credit_limit`` received for that VC. A
message may start only while ``(limit - sent) mod 8192`` is at least 32. Because limits only
move forward, a message that starts always finishes within its credit, so the continuing beats
are not checked again. Until a limit is received after reset or re-initialization the limit is
0. VC 2 is not gated while ``link.peer_engine_mode`` is set.

A source that pauses in the middle of a message holds the arbiter on that message, because
messages are contiguous in the granule stream.

Gearbox and flits
-----------------

The arbiter stages one beat at a time. The gearbox keeps a head-aligned store of 24 granules
and appends the staged beat only when all of it fits. Whenever the flit register is empty, it is
loaded with the first 14 (13 with ``Sec``) stored granules, or fewer if fewer are stored, and
the store shifts down. A taken flit leaves the register empty in the next cycle, so the refill
waits one cycle. The replay unit and the security unit take a flit at most every other cycle,
so the flit rate is kept, and ``flit_ready`` drives nothing but the valid flag of the flit
register. No path runs from ``flit_ready`` to an output or into the store. Slots are filled from slot 0 and every unused slot and
descriptor is zero. Descriptors carry valid, VC, start and end of message per slot. Messages of
different VCs can share a flit.

A message cut at ``s_axis`` reaches the arbiter in one of three forms: a cut beat of eight
granules (cut at 32 granules), a cut entry without granules in its queue (another VC started),
or a start beat at the head of the queue it is reading (the same VC started). The arbiter
passes a cut beat or entry on as it is, and for a start beat it stages a cut marker, a beat
without granules. In every case it then leaves the message. Because the arbiter stays on one
message until it ends, the last stored granule belongs to the cut message, so the gearbox
records the cut as a position in its store, behind the granules of the cut beat, with the VC.
The flit that reaches that position takes no granule past it and carries the cut mark (flit
bits 118 to 120). A cut beat places the mark in the flit of its last granule. After a marker,
when the last granule had already left the store, the position is 0 and the next flit carries
only the mark. A second cut waits in the stage register until the first cut has been sent,
which holds the arbiter for a few cycles at most.

Each loaded flit takes the next sequence number, starting at 0. A flit is not loaded while
``(next_seq - ack_point) mod 1024`` equals 256, so at most 256 assigned flits are
unacknowledged. ``flit.valid`` is low while ``link.data_enable`` is low and in the cycle of
``link.reinit``.

Re-initialization
-----------------

In the cycle of ``link.reinit`` the unit clears the sent counters, the limits, the sequence
number, the staged beat, the gearbox store and the flit register. If the arbiter was inside a
message, the rest of that message is dropped from its queue, including beats that arrive later,
up to its end. Complete messages still waiting in the queues are kept, so traffic restarts on a
message boundary. ``lost_message`` then pulses once for every message with a start in the
discarded flit, store or staged beat, plus one if the last flit handed over left a message open.
The pulses follow one per cycle.

Receivers
---------

A cut message has no end-of-message descriptor on the link. Its cut mark comes in the flit
with its last granule or in the next data flit, and the receiver ends the message there and
delivers it with the TUSER error bit. A message cut at 32 granules is already closed by the
receiver's own 32-granule rule at its last granule, so its mark finds no open message and is
ignored.

Timing
------

================================================= =================================
Path                                              Cycles
================================================= =================================
``s_axis`` beat taken to its flit offered          4 (queue, arbiter stage, store,
                                                  flit register)
``result_valid`` to its flit offered              4
================================================= =================================

The pipeline sustains one 14-granule flit every two cycles from one VC (112 message bytes per
cycle), because the store keeps at least 14 granules at every flit slot once a backlog exists.
A consumer that takes a flit in every cycle gets one at most every other cycle.
The arbiter reads at most one beat per cycle, so a stream of short messages, and results with
their 8-plus-1 split, fills flits less fully.

Assertions
----------

The modules carry concurrent assertions for: queue overflow and underflow, results pushed only
with room, TREADY kept inside a promised message, ``s_vc_ready`` only with room, the reservation
fitting its queue, one pop per cycle from a valid head, message starts only with credit and
only from start beats, no granule sent beyond its credit, the flit held until taken, the
256-flit window, no flit while ``data_enable`` is low, and an empty tag slot with ``Sec``. For
cuts they check that the ingress cuts only a fourth beat without TLAST, and always one, that
a cut is staged only inside a message, ends it, and carries no granule or a whole beat, that a
pending cut lies inside the store behind an open granule of its VC, and behind the granules of
a cut beat, that a second cut waits, and that a flit without granules carries a mark.

Verification
------------

The testbench (``dv/unit/tx_pack``) keeps its own reference model of the stream rules and of
the peer. It drives random messages of 1 to 32 granules on all VCs and honours ``s_vc_ready``,
with bad TKEEP, over-long messages, cut messages and stray beats mixed in, and it pushes random
results. A replay model takes flits with random, alternating or constant ``flit_ready`` and
returns acknowledgements with long pauses. A credit model frees granules and advertises limits
for one VC per cycle. The link drops ``data_enable`` at random and re-initializes six times,
once into peer engine mode. Every flit is de-packed by its descriptors, and every message must
appear exactly once and in order per VC, with results as VC 2 messages, its cut flag as
predicted, every cut ended by a mark in the flit of its last granule or the next one (both
placements must occur), no data flit without granules or a mark, never beyond the advertised credit and never started with less than 32 granules of
credit. Sequences must be consecutive and inside the 256-flit window. Event pulses are compared
cycle by cycle, and ``lost_message`` pulses must equal the messages skipped after each
re-initialization. A directed case checks the weighted round-robin order, and the run ends with
a core reset in mid-traffic.

Directed cases at 32 granules run on every VC: a message with TLAST on its fourth beat, which
must arrive whole, and a fourth beat without TLAST followed by a start beat on the same VC, by
a start beat on another VC, or by two beats up to TLAST. Each cut must arrive marked, with its
32 granules, and the case compares the changes of ``overlength``, ``framing_error``, the tail
beats dropped and the whole or marked 32-granule messages seen with the rule. A sweep then
queues a lead message of 1 to 13 granules (12 with ``Sec``) behind a held link, so the cut
message starts at that slot, and fails unless a cut message that starts in the second half of
a flit has its last beat spread over two flits.

Build and run it from the repository root::

    verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique \
      --x-assign unique -f dv/unit/tx_pack/files.f --top-module tb_tx_pack \
      -Mdir build/unit_tx_pack
    build/unit_tx_pack/Vtb_tx_pack +verilator+rand+reset+2 +verilator+seed+1

Add ``-GSec=1`` and another ``-Mdir`` for the security build.

=============================================== ===================== ====================
Measurement (seed 1)                            ``Sec`` = 0           ``Sec`` = 1
=============================================== ===================== ====================
First beat to flit offered, idle                4 cycles              4 cycles
Result push to flit offered, idle               4 cycles              4 cycles
One VC, 32-granule messages, one flit per slot  14.000 granules/slot  13.000 granules/slot
Four VCs and results, one flit per slot         13.96 granules/slot   13.00 granules/slot
Results alone, one flit per slot                9.000 granules/slot   9.000 granules/slot
=============================================== ===================== ====================
