Lane adapter and link state machine
===================================

Each port has one ``lmg_phy_adapt`` and one ``lmg_lsm``. The lane adapter sits between the four
256-bit SerDes lanes and the FEC units. It sends training words while the link is down, stripes
half-flits onto the lanes once the link carries flits, and on receive deskews the lanes, restores
lane order and finds the flit phase. The link state machine decides when the link trains, resyncs,
runs and retrains, and tells the other link units of the port through ``lmg_link_ctl_t``.

Design notes
------------

Files
~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl/lmg_phy_pkg.sv``
     - Training word layout, control and status structs between the two modules, CRC-32 function
   * - ``rtl/lmg_phy_adapt.sv``
     - Transmit path, receive input register and per-lane word decode
   * - ``rtl/lmg_deskew.sv``
     - Per-lane deskew rings, lane order, flit phase and the ``rx_half`` register
   * - ``rtl/lmg_phy_lock.sv``
     - Skew and lane order measurement, confirmation of training words
   * - ``rtl/lmg_lsm.sv``
     - Link states, training handshake, retrain triggers, status

Add ``rtl/lmg_phy_pkg.sv`` to a file list after ``rtl/lmg_pkg.sv`` and before the modules.

Transmit
~~~~~~~~

The transmit path is one register stage. While ``phy_ctl.tx_enable`` is low the lanes are idle
(``tx_lane_valid`` low, data zero). While it is high and flits are not yet running, every lane
sends a training word every cycle. When ``phy_ctl.tx_flits`` rises, the adapter keeps sending
training words until ``tx_half`` carries a first half (valid high, second low) and from that beat
on stripes each half onto the lanes, lane L taking half bytes 32L to 32L+31. ``tx_lane_valid``
then follows ``tx_half.valid`` on all four lanes together. Dropping ``phy_ctl.tx_flits`` returns
the lanes to training words in the next cycle, even in the middle of a flit.

Receive
~~~~~~~

The receive data path has two register stages, so a lane word that arrives on the latest lane
appears on ``rx_half`` two cycles later. The first stage registers the lanes. Each lane then
writes its word into an eight-entry ring every cycle, and a tap selects the word that is ``skew``
cycles old (the input register itself for a skew of 0). A mux puts the lanes in logical order and
the second stage registers the half. The skew of a lane is the number of cycles by which it leads
the latest lane, so the deskew works in time, not in words. A cycle in which the transmitter or
the channel sent nothing reaches all lanes at the same aligned cycle and becomes a bubble
(``rx_half.valid`` low) that keeps the flit phase. A word lost on one lane only leaves the other
lanes aligned, and the half is passed on with that lane's data so that the CRC rejects the flit.

In parallel with the data path, the lock logic decodes every lane word (pattern, CRC-32, reserved
fields) and keeps a sixteen-cycle history of training word indices per lane. Two cycles later it
takes the lane with the lowest index as the latest lane and searches the other lanes' histories
for the same index. The age at which the index is found is that lane's skew, so a bubble in flight
between the lanes does not disturb the measurement. Lane order, the flags and the skews of one
cycle form a candidate. When eight consecutive candidates are identical (``ConfirmWords``) the
candidate is confirmed: a legal one sets ``phy_status.locked``, the peer's flags and, outside flit
mode, the deskew taps and lane order. An illegal one pulses ``phy_status.fail``. Cycles with no
valid lane leave the count unchanged, and any other cycle that is not four good training words
with equal flags clears it.

Flit phase is taken once the confirmed peer phase is TS2. The first aligned cycle that carries a
valid word and no training pattern on any lane is the first half of the first flit, and from then
on the phase toggles on every valid aligned cycle. In flit mode an aligned cycle in which every
valid lane carries a good training word is dropped like a bubble, so a peer that restarts training
does not feed training words into the decoder. Halves reach ``rx_half`` only while
``phy_ctl.rx_deliver`` is high, starting at a first half.

Link state machine
~~~~~~~~~~~~~~~~~~

``lmg_lsm`` holds the link state (``lmg_link_e``), a TS1 or TS2 sub-state while training, the
fresh-init flag and the retrain counters. All its outputs are decoded from registers. The state
machine waits for the lane adapter's confirmation at every step and never times out during
training, because a link without a peer must simply stay down.

Parameters
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Parameter
     - Default
     - Meaning
   * - ``lmg_phy_adapt``
     - ``ConfirmWords``
     - 8
     - Identical consecutive training cycles needed to act on them (at least 2)
   * - ``lmg_lsm``
     - ``Ts2Words``
     - 32
     - TS2 words sent after the exit condition holds, before flits

Ports of ``lmg_phy_adapt``
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - Core clock, asynchronous active-low reset
   * - ``rx_lane_data``
     - in
     - ``logic [NumLanes-1:0][LaneBits-1:0]``
     - Receive lanes
   * - ``rx_lane_valid``
     - in
     - ``logic [NumLanes-1:0]``
     - Receive lane valids
   * - ``tx_lane_data``
     - out
     - ``logic [NumLanes-1:0][LaneBits-1:0]``
     - Transmit lanes
   * - ``tx_lane_valid``
     - out
     - ``logic [NumLanes-1:0]``
     - Transmit lane valids, equal on all lanes
   * - ``tx_half``
     - in
     - ``lmg_half_t``
     - Half-flits from the FEC encoder
   * - ``rx_half``
     - out
     - ``lmg_half_t``
     - Half-flits to the FEC decoder
   * - ``phy_ctl``
     - in
     - ``lmg_phy_ctl_t``
     - Control from ``lmg_lsm``
   * - ``phy_status``
     - out
     - ``lmg_phy_status_t``
     - Status to ``lmg_lsm``

Ports of ``lmg_lsm``
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - Core clock, asynchronous active-low reset
   * - ``ctrl``
     - in
     - ``lmg_port_ctrl_t``
     - Reads ``enable``, ``engine_mode``, ``retrain``, ``heartbeat_period``,
       ``error_window_log2``, ``error_threshold``, ``lock_loss_run``
   * - ``rx_ctl``
     - in
     - ``lmg_rx_ctl_t``
     - Reads ``valid`` only: one pulse per CRC-good flit
   * - ``crc_error``
     - in
     - ``logic``
     - One pulse per flit with a CRC mismatch
   * - ``fec_uncorrectable``
     - in
     - ``logic``
     - One pulse per flit that FEC marks uncorrectable
   * - ``replay_retrain``
     - in
     - ``logic``
     - Pulse from ``lmg_replay``
   * - ``local_sec``
     - in
     - ``logic``
     - Security build option, sent in training words
   * - ``link``
     - out
     - ``lmg_link_ctl_t``
     - Link control to the units of the port
   * - ``retrain_event``
     - out
     - ``logic``
     - One pulse per retrain
   * - ``status``
     - out
     - ``lmg_port_status_t``
     - ``tx_ack_point`` and ``rx_release`` are driven zero
   * - ``phy_ctl``
     - out
     - ``lmg_phy_ctl_t``
     - Control to ``lmg_phy_adapt``
   * - ``phy_status``
     - in
     - ``lmg_phy_status_t``
     - Status from ``lmg_phy_adapt``

Interface between the two modules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``phy_ctl.tx_enable``
     - Send on the lanes at all (low in the reset state)
   * - ``phy_ctl.tx_flits``
     - Switch to flits at the next first half (resync and active states)
   * - ``phy_ctl.rx_restart``
     - Clear lock, failure and flit phase (one cycle on entering TS1, held in the reset state)
   * - ``phy_ctl.rx_deliver``
     - Pass received halves to ``rx_half`` (resync and active states)
   * - ``phy_ctl.ts``
     - Flags for the transmitted training words (``lmg_ts_info_t``)
   * - ``phy_status.locked``
     - A legal training candidate has been confirmed since the last restart
   * - ``phy_status.ts``
     - Flags of the last confirmed candidate
   * - ``phy_status.fail``
     - One pulse per confirmed illegal candidate
   * - ``phy_status.reversed``
     - Lane order in use
   * - ``phy_status.skew``
     - Skew of each receive lane in cycles, 15 when beyond the measurable range

Verification
~~~~~~~~~~~~

The testbench ``dv/unit/phy_adapt/tb_phy_adapt.sv`` connects two adapter and state machine pairs
through a lane model with a skew per lane, lane order, bubbles inserted at the source and damage
to training words. Each side feeds numbered flits into ``tx_half`` while its link sends flits. The
receiving side checks every half against the flit function and checks that flits arrive in order
with ``second`` alternating, and it pulses ``rx_ctl.valid`` for every complete flit in place of
the CRC check. Training words on the lanes are checked against the layout below with CRC values
from zlib (``gen.py``). The testbench covers every skew 0 to 8 on each lane in both lane orders,
16 random skew sets, bubbles at 2 to 5 percent of cycles, software retrain, a flipped fresh-init
or engine-mode bit with a bad CRC and with a good CRC in seven consecutive words, the heartbeat,
lock loss, error window and replay triggers, disable and enable, a one-sided reset, an illegal
lane order and a skew of nine.

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - Receive latency, latest lane word to ``rx_half``, zero skew
     - 2 cycles (406 flits measured)
   * - Transmit latency, ``tx_half`` to lane word
     - 1 cycle
   * - Skew and order configurations brought up from reset
     - 53 (zero skew, 36 swept, 16 random)

Specification
-------------

Training word
~~~~~~~~~~~~~

A training word is one 256-bit lane word. Byte i is lane bits 8i+7 to 8i.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 15
     - Pattern, the 64-bit constant 0xD3A56C1E2B97F048 twice, each copy little-endian (byte 0 is
       0x48, byte 7 is 0xD3)
   * - 16
     - Bits 1:0 lane number of the transmitting lane, bits 7:2 zero
   * - 17
     - Index, incremented by one (modulo 256) for every training word the port sends and equal on
       all four lanes of one cycle
   * - 18
     - Flags: bit 0 phase (0 TS1, 1 TS2), bit 1 fresh-init, bit 2 re-initialization acknowledge,
       bit 3 security build, bit 4 engine mode of this port for inbound VC 2, bits 7:5 zero
   * - 19 to 27
     - Zero
   * - 28 to 31
     - CRC-32 of bytes 0 to 27, least significant byte in byte 28

The CRC is the reflected CRC-32 with polynomial 0xEDB88320 and initial value and final XOR all
ones (the zlib ``crc32`` function). A lane word is a good training word when its pattern, CRC and
zero fields all match. A lane word whose pattern matches is treated as a training word by the flit
phase rule even if its CRC fails.

Transmit rules
~~~~~~~~~~~~~~

- A port whose link is disabled sends nothing (``tx_lane_valid`` low).
- A port in training sends a training word on every lane in every cycle, with the lane number of
  each lane, one index for all lanes and the current flags.
- A port switches from training words to flits only at a first half, and every lane switches in
  the same cycle. The first flit word it sends is half 0 of a flit.

Receive rules
~~~~~~~~~~~~~

- A receive cycle counts toward confirmation when all four lanes carry good training words with
  equal flags. Skew is the number of cycles by which a lane carries a given index before the
  latest lane. Lane order is straight when receive lane L carries lane number L, reversed when it
  carries 3-L.
- Training words are acted on only after eight consecutive counting cycles with equal flags, lane
  order and skews. Cycles with no valid lane do not break the run. A cycle that carries any other
  lane content ends the run.
- A confirmed cycle with a skew above 8 on any lane, or a lane order that is neither straight nor
  reversed, fails training. ``status.training_failed`` is then set until training next completes,
  and ``status.lane_skew`` shows the measured skews (15 for a skew that cannot be measured). The
  port keeps retrying.
- Once a TS2 cycle has been confirmed, the first aligned cycle with a valid word and no training
  pattern on any lane is half 0 of the first flit. After that ``rx_half.second`` alternates on
  every valid half. A cycle with no valid word on any lane is a bubble (``rx_half.valid`` low) and
  keeps the phase. While flits are received, a cycle of good training words on every valid lane
  is dropped.
- Receive latency is 2 cycles from a word on the latest lane to ``rx_half``.

Training handshake
~~~~~~~~~~~~~~~~~~

1. When enabled, a port enters training (from reset) or retrain (from resync or active) in TS1
   and clears its receive lock.
2. It sends TS1 until it has confirmed the peer's training words (TS1 or TS2), then sends TS2.
   Its acknowledge flag is the peer's confirmed fresh-init flag, and 0 until it has confirmed.
3. The exit condition holds while the confirmed peer words are TS2 and the peer's acknowledge flag
   equals the local fresh-init flag. After the condition has held for 32 consecutive cycles the
   port enters resync. If the condition drops, the count restarts.
4. A confirmed training failure sends the port back to TS1 and clears its lock.

Because the peer must confirm 32 identical TS2 words, and each side requires the other's
acknowledge to match its own fresh-init flag, both sides decide on the same re-initialization.

Resync and active
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - ``flit_enable``
     - ``data_enable``
     - ``resync``
   * - reset, training, retrain
     - 0
     - 0
     - 0
   * - resync
     - 1
     - 0
     - 1
   * - active
     - 1
     - 1
     - 0

In resync the port sends flits (null flits with the resync flag, as the other units produce them)
until it receives a CRC-good flit (``rx_ctl.valid``). It then pulses ``link.rewind`` for one cycle,
in the first active cycle, and goes active. The reorder buffer and all sequence state are kept
through a retrain. ``link.peer_engine_mode`` and ``link.peer_sec`` are taken from the confirmed
peer flags when training completes and hold until the next completion, so a change of
``ctrl.engine_mode`` reaches the peer only through a retrain.

Re-initialization
~~~~~~~~~~~~~~~~~

A core reset sets the fresh-init flag of the port. The flag is cleared when the port next goes
active. When training completes and either the local fresh-init flag or the peer's confirmed
fresh-init flag is set, ``link.reinit`` pulses for one cycle in the first resync cycle. Both sides
come to the same decision (see the training handshake), and a link that comes up for the first
time after both sides were reset is re-initialized on both sides. If the peer completes its
re-initialization but this side misses the end of training, the peer's fresh-init flag is still
set at the next training, so this side re-initializes then.

Retrain triggers
~~~~~~~~~~~~~~~~

In resync or active, any of the following starts a retrain and pulses ``retrain_event`` once, in
the first retrain cycle.

.. list-table::
   :header-rows: 1

   * - Trigger
     - Condition
   * - Software
     - ``ctrl.retrain`` high
   * - Replay
     - ``replay_retrain`` high
   * - Heartbeat
     - No ``rx_ctl.valid`` for ``ctrl.heartbeat_period`` cycles since the last one or since entering
       resync (0 disables)
   * - Loss of flit lock
     - ``ctrl.lock_loss_run`` consecutive flits with ``crc_error`` or ``fec_uncorrectable`` and no
       ``rx_ctl.valid`` between them (0 disables)
   * - Error rate
     - More than ``ctrl.error_threshold`` flits with ``crc_error`` or ``fec_uncorrectable`` within a
       window of 2^``ctrl.error_window_log2`` received flits. A received flit is one pulse of
       ``rx_ctl.valid``, ``crc_error`` or ``fec_uncorrectable``. Windows restart when full and on
       every entry to resync.
   * - Peer retrain
     - The peer's TS1 words are confirmed

``ctrl.enable`` low puts the port in the reset state in the next cycle from any state and holds the
lanes idle from the cycle after. Sequence state is kept, so enabling the port again retrains
without re-initialization unless the peer was reset.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``link_state``
     - Current ``lmg_link_e``
   * - ``lane_reversed``
     - Lane order in use
   * - ``training_failed``
     - Set by a training failure, cleared when training completes
   * - ``lane_skew``
     - Skew of each receive lane in cycles, from the last confirmed cycle
   * - ``peer_engine_mode``, ``peer_sec``
     - Peer flags taken when training last completed
