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
fields) and keeps a sixteen-cycle history of training word indices and flags per lane. Two cycles
later it takes the lane with the lowest index as the latest lane and searches the other lanes'
histories for the same index. The age at which the index is found is that lane's skew, so a
bubble in flight between the lanes does not disturb the measurement. The flags are read from each
lane's history at that age and must be equal on every lane. Comparing them within one receive
cycle instead would reject every cycle in which a skewed peer changes its flags, and the short
TS1 burst of a peer that restarts next to older TS2 words would then never be confirmed. Lane order, the flags and the skews
of one cycle form a candidate. When eight consecutive candidates are identical (``ConfirmWords``) the
candidate is confirmed: a legal one sets ``phy_status.locked``, the peer's flags and, outside flit
mode, the deskew taps and lane order. An illegal one pulses ``phy_status.fail``. Cycles with no
valid lane leave the count unchanged, and any other cycle that is not four good training words
with equal aligned flags clears it.

Flit phase is taken once the confirmed peer words are TS2 and their restart acknowledge equals
``phy_ctl.ts.restart_count``. The first aligned cycle that carries a valid word and no training
pattern on any lane is the first half of the first flit, and from then on the phase toggles on
every valid aligned cycle. That cycle must follow a training cycle, with only bubbles between.
A lock confirmed late on the tail of a TS2 run would otherwise start the phase on whichever flit
word arrives next, which is a second half as often as a first. In flit mode an aligned cycle in which every
valid lane carries a good training word is dropped like a bubble, so a peer that restarts training
does not feed training words into the decoder. Halves reach ``rx_half`` only while
``phy_ctl.rx_deliver`` is high, starting at a first half.

Link state machine
~~~~~~~~~~~~~~~~~~

``lmg_lsm`` holds the link state (``lmg_link_e``), a TS1 or TS2 sub-state while training, the
fresh-init flag, the four-bit restart count and the retrain counters. The count steps by one on
every entry to TS1 except into the reset state, and the restart acknowledge sent back is the count
in the last confirmed peer flags. A five-bit hold counter is loaded with 31 on each such entry and
counts down to zero. While it runs the port stays in TS1, an enable waits in the reset state, and a
training time-out waits as well. A training failure confirmed in that time is kept in ``fail_held``
and acts when the hold ends, because the lock pulses ``phy_status.fail`` only once per confirmation
run. Restarts are therefore at least ``RestartHoldCycles`` (32) apart. A count value comes back
only after 16 restarts, so an earlier use of it ended at least 480 cycles (15 x 32) before the
restart that uses it again. The echo delay measured in the peer restart case is the channel round
trip plus 45 cycles, so the count cannot wrap within it for channel delays up to 200 cycles each
way. The hold adds at most 32 cycles to a bring-up that would otherwise lock sooner. All its
outputs are decoded from registers. The state machine waits for the lane adapter's confirmation at
every step, and one 20-bit training timer bounds each wait. The timer is cleared on every state
change, on reaching TS2 and on its own expiry, and counts in training, retrain and resync. Its
compare with ``TRAINING`` is one 20-bit magnitude compare on a register, so it adds no long path.
An expiry in training or retrain takes the same path as a training failure (back to TS1, restart
pulse to clear the lock) and pulses ``timeout_event``. An expiry in resync is one more retrain
trigger and pulses both events.

The FEC decoder marks an uncorrectable flit three cycles before the CRC checker reports the
flits around it, so the uncorrectable pulse would overtake the CRC-good pulse of the flit before
it. That good pulse would then end a run of bad flits one flit late, and a flit would fall into
the wrong error window. The state machine therefore delays the uncorrectable pulse by
``UncorrectableLead`` cycles and sees every flit's verdict in flit order, one per flit.
Without the delay a run of ``LOCK_LOSS`` destroyed flits was counted one short and did not
retrain. The top test ``lsm_lock_loss`` fails on a copy of the RTL built with
``UncorrectableLead`` set to 0.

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
   * - ``lmg_lsm``
     - ``UncorrectableLead``
     - 3
     - Cycles by which ``fec_uncorrectable`` leads the CRC result of the same flit
   * - ``lmg_phy_pkg``
     - ``RestartCountBits``
     - 4
     - Width of the restart count and its acknowledge (a package constant, fixed by the word format)
   * - ``lmg_phy_pkg``
     - ``RestartHoldCycles``
     - 32
     - Least time between two restarts and in TS1 after one (a package constant)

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
       ``error_window_log2``, ``error_threshold``, ``lock_loss_run``, ``training_timeout``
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
   * - ``timeout_event``
     - out
     - ``logic``
     - One pulse per training time-out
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
the CRC check. Training words on the lanes are checked against the specified layout with CRC values
from zlib (``gen.py``). The generator writes the CRC of each lane and index with zero flags and
the change made by each of the 16 flag bits, and 256 whole words that the testbench checks its
sums against. The testbench covers every skew 0 to 8 on each lane in both lane orders,
16 random skew sets, bubbles at 2 to 5 percent of cycles, software retrain, a flipped fresh-init
or engine-mode bit with a bad CRC and with a good CRC in seven consecutive words, the heartbeat,
lock loss, error window and replay triggers, disable and enable, a one-sided reset, an illegal
lane order and a skew of nine. In the peer restart case one side disables and re-enables its
link, with new flags, right after the other side leaves training over a long channel
(``+restart_delay0``, ``+restart_delay1`` and ``+restart_gap`` set the two channel delays and
the disabled time). With ``+restarts`` set to 2 or 3 the side restarts that many times, with the
engine-mode flag inverted each time, and the test fails unless the restarts seen on its lanes
lie within one channel round trip (the sum of the two delays). Both sides must leave training on
the peer's latest count and engine mode, and every exit from training must acknowledge the count
that the side sends. The test counts the cycles in which a side is locked on TS2 whose restart
acknowledge is not the count it sends, and among them those that a one-bit parity would have
taken as current. With ``+restart_expect_stale`` it fails when there were none of the first, and
with ``+restart_expect_alias`` when there were none of the second. ``make test`` runs the case at
four channels with one restart and four with two or three restarts, besides the default one.
``make phy-restart-sweep`` runs one restart over delays 0, 10, 29, 60 and 100, delays 5, 38 and
80 and gaps 2, 10, 30 and 70, and two and three restarts over delays 60 and 100, delays 38 and
80 and gaps 2, 10 and 30. A copy of the RTL that compared only bit 0 of the count failed the
two-restart points on the exit check. For the training timer it silences one side: the other side
must time out in TS1 every period plus one cycle, the silent side's own receiver must time out
in TS2 one period plus one cycle after reaching TS2, and, with the heartbeat off and no good
flit, a side in resync must retrain with a time-out one period plus one cycle after entering
resync. Every time-out must come with ``training_failed`` set, and none may come while the
period is 0.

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
   * - Training time-out in TS1, in TS2 and in resync, period 700
     - 701 cycles each
   * - Peer restart sweep (``make phy-restart-sweep``)
     - 84 of 84 points pass. Of the 60 single-restart points 30 confirm TS2 that predates a
       restart. Of the 24 points with two or three restarts within one round trip 16 do, and 10
       confirm older TS2 with the parity of the latest restart
   * - Echo delay in the sweep, restart to confirmed acknowledge
     - Channel round trip plus 44 to 45 cycles, at most 225 cycles (delays 100 and 80)

The training word format and the training, resync and re-initialization rules are part of the
interface specification (section Training and link states).
