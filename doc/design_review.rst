Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and were given
only the requirements and the plan. They worked concrete cases through it and reported faults
that they could show. A second review of the plan added the three rows before the last two, and
the last two rows are faults found later in simulation. The table keeps each failing case, its
severity, the fix now in the design or the reason for none, and the test or run that covers
it. A test marked *not yet written* is listed in the known-issues document.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Contributions and results shared the VC 2 receive buffer. A result waiting on a low
       ``m_vc_ready[2]`` held back every contribution behind it, and through the multicast the
       peer's engine stopped too.
     - High
     - Each port is in engine or link mode for inbound VC 2, told to the peer in training. An
       engine-mode port stages contributions directly under per-context credits and discards
       anything else on VC 2. A link-mode port delivers VC 2 to ``m_axis``.
     - Top test ``red_vc2_modes``
   * - Results were multicast only when all four result queues had room, so a port without a
       peer hung every collective.
     - High
     - ``PORT_MASK`` removes unused ports from the multicast. Each result queue holds two
       results. A stalled enabled port stalls the engine without loss.
     - Top test ``red_port_mask``
   * - Results and ``s_axis`` shared one VC 2 transmit queue. Two writes could meet, a result
       could split a message, or TREADY could drop inside a promised message.
     - High
     - A separate result queue in tx_pack, arbitrated at message boundaries and charged to
       VC 2. ``s_vc_ready[2]`` counts only the ``s_axis`` queue.
     - Top test ``red_vc2_mixed``
   * - In the security build ACK/NAK reached replay only after decryption, and receive
       keystream was not generated ahead, so receive and replay latency missed 22 and 24
       cycles. The receive CRC needs three cycles.
     - High
     - Header fields go from the CRC check straight to replay and tx_pack. The budget counts
       three cycles for the receive CRC. Decryption later moved to the in-order point (last
       row), where keystream is generated ahead in release order.
     - Top test ``latency`` in the default and sec builds
   * - A null flit carried tx_pack's next sequence while the previous data flit was still in
       the security unit, so the receiver NAKed it after every idle gap.
     - Medium
     - A null flit carries one past the last data flit that replay itself has sent.
     - Top test ``idle_gaps`` (NAK and replay counters stay zero)
   * - After a reset of one tile the survivor kept partial messages and stale credits, which
       could overflow a buffer, starve a VC or merge an old head with a new message.
     - High
     - A re-initialization keeps whole messages, drops a partial tail, sets the freed counters
       to the real free space and restarts transmit on a message boundary.
     - Top tests ``reset_core_mid_traffic``, ``reset_credit_hold_a``, ``reset_credit_hold_b``
   * - After a reset of one tile the survivor kept its keys and restarted sequences at 0, so
       IVs were reused.
     - High
     - A re-initialization invalidates every key slot of the port in both directions. Data
       waits for new keys.
     - Top test ``sec_reset_rekey`` (sec build)
   * - Receive buffers of 1,024 granules did not cover the credit loop plus one replay hole,
       giving about 60% goodput at a flit error rate of 1e-2.
     - High
     - 2,048 granules per VC per port and 13-bit credit limits, enough for a channel delay of
       40 cycles each way.
     - Top test ``goodput``
   * - The receiver NAKed only the first nine sequences of a wide gap, so go-back-N never
       started and the other holes waited for the timer one after another.
     - High
     - A NAK frontier NAKs every hole once, one per header. NAKed flits stay queued until the
       ACK passes them, so a ninth outstanding NAK starts go-back-N.
     - Top tests ``burst12`` and ``burst40``
   * - Staging RAMs were fully used at the target rate and ports with opposite flit phases
       could block issue for good.
     - High
     - Two one-port banks per port split by slot parity, with a one-contribution write buffer.
     - Top test ``red_throughput``
   * - The plan promised 117 message bytes per cycle, but descriptors and the tag take part of
       the payload.
     - Medium
     - Messages move at 112 bytes per cycle, or 104 with security, and throughput checks use
       these figures.
     - Interface specification, section Message rates
   * - One flipped bit in a training word could set the fresh-init flag and re-initialize
       only one end of a link, which then never recovered. A flipped mode bit could disable
       VC 2 credit gating.
     - High
     - Training words carry a CRC, their fields count only after several identical good words
       on every lane, and both ends confirm a re-initialization in TS2 before either discards
       state.
     - Unit test ``phy_adapt`` (corrupted training words), top test ``retrain_noisy``
   * - One accelerator that stops taking results stalls the engine and with it every
       collective on the tile.
     - Medium
     - The interface now requires an accelerator to accept VC 2 results without waiting on
       its own contributions and to discard results of contexts in which it has no rank. A
       port without a peer is masked.
     - Top test ``red_port_mask`` (stall and resume without loss)
   * - A core reset in mid-message let the crossbar's held beats form a message without a
       start, and an unfinished ``m_axis`` message could be joined to the next one.
     - High
     - TUSER carries a start bit in both directions. After reset the tile drops ``s_axis``
       beats until a start, and a start on ``m_axis`` tells the crossbar to drop any
       unfinished message.
     - Top test ``reset_core_mid_message``
   * - Protocol model: a timer expiry in the slot that selects the flit at the ACK point for its
       last allowed replay re-armed it, so it was replayed a fourth time instead of starting
       go-back-N.
     - Medium
     - Resending the flit at the ACK point restarts the timer, and an expiry in that slot is
       dropped.
     - Unit test ``protocol`` (timer expiry at the last replay)
   * - Protocol model: the NAK frontier NAKed a flit that arrived in the same slot, which cost
       a replay and one of its three allowed replays.
     - Medium
     - A flit classified in the slot counts as held when the frontier examines it.
     - Unit test ``protocol`` (frontier meets an arriving flit)
   * - Found in simulation after the review: the two ends of a link re-initialize some cycles
       apart. An end started a flit in its own re-initialization cycle with a header built from
       the old link (ACK point and credit limit), and a peer that had already re-initialized
       took it. After a core reset the peer's transmit credit read up to 4,037 granules
       against a buffer of 2,048.
     - High
     - No flit starts in the re-initialization cycle, so every header an end takes after its
       own re-initialization was formed after the peer's. The credit rule across a
       re-initialization is given in the interface specification, section Credits.
     - Top tests ``reset_credit_hold_a``, ``reset_credit_hold_b``, ``retrain_credit_hold``,
       unit test ``protocol`` (re-initializations at different times), proof ``tx_credit``
   * - Found in simulation after the review: the receiver decrypted each flit on arrival and
       generated keystream ahead only for ``top`` and the oldest hole. A replay of any other
       hole waited for its keystream in a 16-entry queue that drained only in flit slots
       without a good data flit, so the queue overflowed under replays at full rate.
     - High
     - The reorder buffer keeps ciphertext. GHASH runs on arrival beside the CRC check and its
       result is folded into the tag slot. Decryption and the tag check sit at the in-order
       output of lmg_rx_order, where keystream is generated in release order, and ``release``
       moves past a flit only after its tag passes.
     - Top tests ``replay_random``, ``burst12``, ``burst40``, ``retrain_credit_hold``,
       ``sec_key_rotation`` and ``sec_tag_attack`` in the sec build, unit tests ``sec`` and
       ``rx_order``, proof ``rx_reorder``
