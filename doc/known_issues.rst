Known issues
============

Each line is a test that fails, a target that is missed or a feature that is not built yet,
with its reason. Tests listed in ``dv/known_failing.txt`` run in ``make test`` and are reported
there without failing the run.

Missed targets and failing tests
--------------------------------

* In the security build ``make test`` measures goodput over 5,000-cycle windows to save time,
  which checks function but not the figure. At 20,000-cycle windows goodput at 1e-2 is 96.7% of error-free on mixed VCs and
  99.1% on one VC (``make top-run-goodput TOP_CFG=sec TOP_ARGS_sec_goodput=+window=20000``,
  seed 1), which meets the target. Before the in-order stage presented held flits back to back
  from a store of keystreams, the same run gave 93.2% and 98.8%. The reorder RAM then held
  ``top - release`` at 165.8 flits on average and the sender was window-full for 1,031 cycles,
  against 45.5 flits and 183 cycles now. In the link and default builds goodput at 1e-2 is
  96.8% on mixed VCs and 99.2% on one VC (``make top-run-goodput CFG=link`` and
  ``CFG=default``, seed 1). Error-free goodput is 7.00 granules per cycle on one VC and 6.58
  on mixed VCs in the default build, and 6.50 and 6.40 in the security build. The test prints
  where the cycles of each window go.
* In the link and security builds ``make test`` runs ``gbn_1e3`` over 20,000 flits, which
  checks function but not the figure. In the security build that run sent 20,197 flits, of
  which the channel destroyed 20, and started no go-back-N pass. Over 200,000 flits (``make
  top-run-gbn_1e3 TOP_CFG=sec TOP_ARGS_sec_gbn_1e3=+flits=200000 TOP_TIMEOUT=7200``, seed 1)
  the security build sent 200,232 flits with 181 destroyed and 180 replays, and started no
  go-back-N pass, which meets the target. That run took 21 minutes. The default build runs the
  full length in ``make test`` (200,524 flits, 181 destroyed, no go-back-N pass).
* ``lmg_red_stage`` misses setup at the slow corner by 19.9 ps after synthesis (TNS -73.6 ps,
  ``make synth-lmg_red_stage``), on paths from the input ``tag_in`` through its fan-out to the
  32 lanes into the first stage of the integer lane. That is the figure of the second attempt,
  in which the lane forms the high half of its sum for both carries. The first measured
  -103.4 ps. In the tile that input comes from a register and carries no input delay.
* ``make pnr`` fails. Of its 25 units, 13 have a passing layout on their current RTL and
  settings (see the synthesis document, section Layout results), and the others missed or have
  not been laid out on the current port clock reference.

  * ``lmg_phy_adapt`` misses hold at BC by 55.4 ps (TNS -78,558.6 ps) after routing, in a
    layout of commit ``4bef01e`` that met setup at both corners, hold at WC (38.5 ps), routed
    every net and left no DRC violation. Hold was met at both corners after clock tree synthesis
    and after global routing in a later run with placement parasitics, so the miss comes with
    the routed parasitics. Its cause has not been found. That run was ended by signal 9 in
    detailed routing at 24.3 GB, so the unit cannot be routed on this machine while anything else
    runs. The hold repair is sized by WC, where its clock reaches the input-fed lane registers
    146 ps later than at BC while the port reference is the BC value (see the synthesis document,
    section Constraints).
  * The port clock references of ``lmg_replay``, the ``lmg_fec`` encoder and decoder, the
    ``lmg_crc`` checker, ``lmg_rx_unpack`` and ``lmg_red_out`` were measured again and are about
    0.3 to 0.6 times the values that their earlier layouts used. Of those units the ``lmg_crc``
    checker and ``lmg_red_out`` have been laid out on their new values, and both pass. The earlier attempts of
    ``lmg_replay`` (18.9 GB) and the ``lmg_fec`` decoder (15.1 GB) were stopped in detailed
    routing for memory.
  * The new parts of ``lmg_tx_pack``, ``lmg_rx_order``, ``lmg_red_ctx`` and ``lmg_sec`` in
    ``PNR_UNITS`` other than ``lmg_tx_credit``, ``lmg_tx_result``, ``lmg_red_ctx_checksum``, ``lmg_red_regs`` at 16
    contexts, ``lmg_sec_regs`` and
    ``lmg_sec_aes_round`` have their port reference measured and floorplan settings chosen, but
    no layout. The settings of the dies and hold buffer limits of ``lmg_tx_arbiter``,
    ``lmg_rx_deliver``, ``lmg_rx_reorder`` and ``lmg_red_stage_ram`` have not been tried.

  ``syn/hold_buffers.tcl`` stays, because ``lmg_red_out`` reached the stock limit of 20 % of
  its instances in hold repair.

Features not built yet
----------------------

* Before its boundary paths were registered, the tile missed setup at WC after synthesis by
  400.4 ps (TNS -2,499.0 ps, ``make synth``, timed with leaf models). The worst path ran from a
  context clear of the register block
  through ``lmg_red_ctx`` into its discard counter, and ``lmg_red_ctx_table``, ``lmg_tx_pack``
  and ``lmg_rx_order`` also missed by 73.3, 41.3 and 33.7 ps on boundary paths. These paths have
  been changed since, at their cause: the context write of ``lmg_red_regs`` and its clear now
  come from registers, ``lmg_red_ctx`` drives its event counts from registers and moves a ring
  tail from its stage registers, ``lmg_red_out`` registers its events, the transmit gearbox
  loads only an empty flit register so that ``flit_ready`` reaches only its valid flag, and
  the unpacker of ``lmg_rx_order`` takes the reorder output inside the unit outside the
  security build. After these changes the second pass of ``make synth`` meets setup at WC by
  65.3 ps (TNS 0, hold +48.6 ps) and at BC by 719.9 ps, on a path from ``ctx_ranks`` of
  ``lmg_red_regs`` into ``written_valid`` of ``lmg_red_ctx_table``. The security build's
  tile has not been synthesized. The one-run synthesis (``make synth-lmg_tile``) was stopped in technology mapping
  at 9.3 GB after 49 minutes. Of the units,
  ``lmg_tx_pack``, the ``lmg_fec`` decoder, the ``lmg_crc`` checker, ``lmg_phy_adapt`` and
  ``lmg_red_out`` meet setup at both corners after synthesis (``make synth-UNIT``), and so do
  the parts ``lmg_red_lane``, ``lmg_sec_aes_pipe`` and ``lmg_sec_ghash``. ``lmg_replay``,
  with the replay timer gate, meets setup at WC by 319.9 ps flat (``make synth-lmg_replay``),
  97.2 ps with the NAK queue kept as a module (``make synth-lmg_replay SYNTH_HIERARCHICAL=1
  FLOW_VARIANT=hier``) and 63.1 ps bottom-up (``make synth-bottom-up-lmg_replay``), after its
  RAM read and its queue operation select were restructured. The margin of the hierarchical
  and bottom-up runs is small, on a path from ``rx_ctl`` through the NAK queue search to
  ``entry_q``. ``lmg_red_alu`` run bottom-up (``make synth-bottom-up-lmg_red_alu``) misses
  by 94.4 ps on a path from the input ``alu_req``, which drives 129 pins without a buffer
  because synthesis leaves fan-out repair to placement. That run predates the carry select of
  the integer lane.
  ``lmg_rx_order`` run alone meets setup at WC by 56.0 ps (TNS 0, ``make
  synth-lmg_rx_order``), on a path from the input ``rx_flit`` into the NAK frontier of the
  reorder unit. Its in-order check is now the parameter ``Sec``, so the unpacker input select
  is elaborated and the path from ``check_enable`` that missed by 120.0 ps is gone. The run
  elaborates ``Sec`` at 0. With ``Sec`` set, as in the security build, the unit run alone
  misses setup at WC by 49.0 ps (TNS -77.0 ps, ``make synth-lmg_rx_order FLOW_VARIANT=sec
  VERILOG_TOP_PARAMS="Sec 1"``) on a path from the input ``plain_body``, which carries the
  30 % input delay, into ``out_done`` of the unpacker. In the tile ``plain_body`` comes from a
  register of ``lmg_sec_rx``. The path has not been changed. ``lmg_tx_pack`` run alone
  meets setup at WC by 102.2 ps (``make synth-lmg_tx_pack``), on a path from ``ack_point``
  into the credit check.
  ``lmg_red_ctx`` did not finish synthesis (the second run, with the ABC area script, was
  stopped after 44 minutes in ABC mapping), and the timing of ``lmg_red_gate`` run alone did
  not finish, so their timing is not known.
* ``lmg_sec`` has been timed only bottom-up with leaf models (``make synth-models-lmg_sec``),
  where it meets setup at WC by 307.5 ps (TNS 0) and at BC by 583.3 ps, on the RTL of commit
  ``03deab3``. The worst path runs from the input ``stage_valid`` through the slot select of
  the stream store to the output ``stage_ready``, so in the tile its margin depends on the
  reorder unit on both sides. Synthesis builds the buffer trees of the pipeline enables
  without placement, so the margin after layout is not known. Before the key stream
  registered its lane assignment, the unit missed at WC by 247.7 ps on paths from
  ``stage_valid`` and ``link`` into the receive pipelines. The flat run of the unit (``make
  synth-lmg_sec``) has still not finished, and the flat join (``make
  synth-bottom-up-lmg_sec``) has not been run.
* ``make pnr`` does not cover every unit. ``lmg_tx_ingress`` (173,899 cells after synthesis),
  ``lmg_tx_gearbox`` (84,224 cells), ``lmg_rx_buffer`` (208,247 cells and 18 macros, 204,426
  cells at 256 granules), ``lmg_red_gate`` (47,380 cells at 16 contexts) and the logic of the large units outside their
  laid-out parts are not laid out (see the synthesis document, section Layout results), because
  the flow needs more memory than this machine has for designs of that size. ``lmg_tx_queue``
  cannot be synthesized alone with the type of its entries, because the front end does not pass
  a type parameter from the command line. ``lmg_red_ctx`` is laid out in parts at 16 contexts
  only, and ``lmg_red_alu`` only as one lane.
* ``lmg_tx_gearbox`` synthesized alone misses setup at WC by 14.9 ps on the path from the input
  ``ack_point`` to the output ``absorb``, which carries both port delays. In the tile that path
  runs from the replay unit into the arbiter.
* No top-level test has run on a synthesized netlist. Gate-level simulation (``make
  gatesim``) runs a unit testbench on the netlist of every unit of ``GATESIM_UNITS`` instead. The
  tile's netlist will hold at least 5.3 million cells, and at the rate measured on
  ``lmg_crc`` Icarus would need about 60 GB to compile one tile and 23 GB to run it, while
  the top-level test runs two. ``make synth`` leaves the tile as the glue and the leaf netlists and does not join them.
  ``make gatesim-top`` runs ``smoke`` and ``burst12`` with the netlists
  of seven small units in port 0 of tile A (see the synthesis document, section Gate-level
  simulation), and both pass. No other top-level test has run with netlists, and the other
  units have not been simulated at gate level. Its build peaked at 10.7 GB, so it needs at
  least 12 GB free.
* Verilator 5.052 mis-simulates the flip-flop models of the platform with asynchronous set
  and reset (``DFFASRHQNx1``), which take the new value of the flip-flop before them on the
  same clock edge. ``make gatesim-top`` therefore expands the cells from their Liberty
  functions with Yosys and does not run the cell models themselves. ``make gatesim`` runs the
  cell models in Icarus and is not affected.
* In ``make gatesim-top`` the replay probes of port 0 of tile A read zero, because a netlist
  keeps no internal names, so ``lsm_resync_timeout``, ``corner_gbn_queue_full`` and
  ``corner_nak_third_replay`` cannot run in that build.

Weaknesses found by reasoning or probes
---------------------------------------

* A core reset or an APB reset that asserts inside the setup window of a ``pclk`` edge of the
  bridge is sampled differently by different flops. Under an APB reset two flops of the core
  reset domain can go metastable. The send decision (``send_now``) samples the APB state at the
  edge after the one that takes a transfer. Nothing reads it before the next edge, at which the
  request level, the owed answer and the clear of the sampled setup phase all take it, so it has
  one ``pclk`` period to resolve, as in a synchronizer. If it has not resolved by then, its
  readers can disagree. With the request but no owed answer, a held access ends with PSLVERR
  although the core executes it. With an owed answer but no request, a held access waits with
  PREADY low until the master gives it up. With the request while the setup phase is still
  marked, a held access is sent twice. The flag of an answer owed at PREADY (``answered``)
  samples the PREADY flop at the edge that ends the transfer, and either of its outcomes is
  allowed (the answer is taken, or it waits until a held access takes it or a new setup phase
  gives it up). No failure rate has been worked out for either flop. Simulation cannot show metastable sampling, and the reset sweeps of ``unit_regs``
  place every reset between clock edges, so they check each whole outcome but not a sampling
  inside a setup window.
* The outcomes of a core reset for a waiting APB transfer hold from the time the reset reaches
  the bridge. The constraints do not time ``rst_n`` (see the synthesis document, section
  Constraints), so the delay of the reset tree in the tile is not bounded. A core reset that
  asserts at the tile's input just before the edge at which a transfer receives PREADY but
  reaches the bridge after it ends that transfer with the answer the core gave, which the reset
  then undoes.
* The interface specification does not say whether ``POISONED`` counts a result multicast to
  several ports once or once per port. The tile counts it once per chunk, as ``RESULTS``.
* ``lmg_red_out`` counts the residue error and the result checksum mismatch of every issued
  beat, also one that a rewind has made stale. Its figures after synthesis and layout were
  measured before these changes, and ``make gatesim-lmg_red_out`` passes with the checksum
  change (commit ``220c49a``), but its testbench sends FP32 beats only and does not exercise the
  checksum count.

* Training words carry a four-bit restart count and its acknowledge, and ``lmg_lsm`` spaces
  restarts by 32 cycles. The layouts of ``lmg_lsm`` and ``lmg_phy_adapt`` were made before
  this change (the lane lock keeps about 400 more flops of training word history). The tile
  figure of ``make synth`` and the gate-level runs include it.
* The restart count covers a channel delay of up to 200 cycles each way only while the peer
  confirms training words as they arrive. If the peer's receive lanes damage training words for
  longer than that margin (about 250 cycles on the longest channels of ``make
  phy-restart-sweep``) while it keeps sending TS2, its acknowledge can stay old long enough for
  the count to come round. A nonzero training time-out limits how long that can last. No test
  covers it, and channel delays above 100 cycles have not been simulated.
* In every cut at 32 granules that ``axis_tlast32`` produces, the cut mark travels in the flit
  of the 32nd granule, so the placement of the mark in the following flit is not exercised for
  this kind of cut. The random regression draws no message over 40 granules, so no test of
  ``make test`` sends a start beat among the dropped beats of an over-long message. A probe test
  outside the suite did, on every VC at two seeds, and saw ``overlength`` count once and the
  next message delivered whole. The specification does not say whether a dropped beat with a
  partial TKEEP counts in ``tkeep_error``, and the random regression does not read that counter.
* ``red_residue`` logs the same arms at seeds 2 to 4 (two of six arms issue), does not report
  which ALU stage was armed and does not check that a re-execution or a poisoned chunk arose. No
  top-level test shows an INT32 result checksum mismatch without an armed residue error, so the
  count of such a mismatch in a stale beat is shown by the reduction engine unit test only.
* In ``make phy-restart-sweep`` the points with three restarts within a round trip never
  produced stale TS2 that a one-bit parity would have accepted, so they check the spacing and
  the final flags only. The points with two restarts do produce such words.

* The stream register of ``lmg_sec_rx``, which keeps the last word read from its stream banks,
  adds 1,792 flops per port, and the security build has not been synthesized or timed with it.
* The simulation models of the RAM wrapper now drive X after every clock edge that is not a
  read. ``make gatesim-UNIT`` passes with them on commit ``220c49a`` for every unit of
  ``GATESIM_UNITS`` except ``lmg_lsm``, ``lmg_phy_adapt`` and ``lmg_red_ctx`` at 16 contexts,
  and on commit ``04393f4`` for ``lmg_lsm`` and ``lmg_phy_adapt``. ``lmg_red_ctx`` at 16
  contexts and ``make gatesim-top`` have not been run with them. The RAM stand-ins of the replay and receive ordering proofs still hold their read data
  between reads, so those proofs assume more of the RAM than the wrapper guarantees.
* Paths between the leaves of the reduction engine that are still long after synthesis, by
  reading of the RTL, and have not been cut: the gate drives ``commit_valid``, ``rd_valid``
  and ``rd_slot`` from 256-to-1 reads and an add into the table's issue pointers and the
  staging RAM's write schedule, which drives ``written_valid`` back into the table; a context
  clear reaches ``written_valid`` through the staging RAM; the staging RAM read feeds the
  gate's rank gather and checksum add; and the table's ``ready`` is combinational from the
  configuration. None of them has a figure, because the whole tile has not been timed since.
* A register copy of ``tag_in`` per lane group in ``lmg_red_stage`` does not survive
  synthesis, because Yosys merges identical flops even with a keep attribute, so the fan-out
  of that input is left to placement.

* Timing with leaf models (``make synth-models-DESIGN`` and ``make synth``) takes the setup
  and hold margins of a leaf with slow inputs at the worst input slew over its instances, so
  the other instances are timed pessimistically. A leaf without slow inputs keeps margins that
  count its input driver a second time (about 6 ps). On ``lmg_replay`` and ``lmg_red_alu``
  the worst setup slack at WC equals that of the flat join, and at BC it is within 1.5 ps.

* The rank gate is proved at 1 and 32 contexts. At the shipped 256 contexts the proof did not
  finish in 5 minutes, so that size is checked only by the SVA in simulation.
* The receive ordering proof shows order, no gap, no repeat, release only on a passing
  verdict (the verdict is a free input) and a three-cycle drain bound at ``read`` while the
  in-order stage is ready. That every flit in the window is delivered in the end also depends
  on the peer's replay and on the in-order stage becoming ready, and is not proved. The RAM
  macro path (``LMG_ASAP7_MACROS``) is not in the proof. The in-order stage of the security
  unit (keystream order, tag check) is checked by its assertions and the unit test only.
* The NAK queue proof (``nak_queue``) takes the rules of its caller as assumptions: an insert
  only with room, never as a duplicate and never in the cycle of a trim, an insert or a trim only
  inside the 256-flit window from the ACK point, and an ACK point that moves only to the trim
  point or on a clear. In ``lmg_replay`` these rules follow from the operation decode and from at
  most 256 outstanding flits. ``replay_keep`` proves the room and duplicate rules and the bound of
  256, but not the other three. They are checked by the queue's own SVA in simulation
  (``a_insert_in_window``, ``a_trim_in_window``, ``a_ack_moves_on_trim``).
* The NAK queue proof is split into tasks. Its entry task assumes the order invariants that the
  order tasks prove, so a fault that breaks the order (a duplicate insert, for example) fails an
  order task and not the entry task. The order tasks that take a trim allow no insert or clear,
  so their base cases start from an empty queue, and a trim fault that breaks the order shows up
  there only as a failed induction step, with no trace from reset.
* The credit proof takes the arbiter's rules as assumptions (a message starts only on
  ``start_ok``, stays on one VC and holds at most 32 granules). ``lmg_tx_arbiter`` itself is not
  in the proof.
* The credit proof models the receiver of one VC in the abstract (granules held, freed and
  kept at its re-initialization, headers through a two-entry queue that may lose any header).
  It takes that receiver's rules as assumptions, among them that no header is formed in the
  receiver's re-initialization cycle. Neither ``lmg_rx_buffer`` nor ``lmg_replay``, which build
  those rules, is in the proof. The unit test ``protocol`` and the top credit tests check them
  in simulation.
* The credit proof has no reset input. It covers a core reset as the re-initialization that
  follows it, which relies on the link state machine taking no flit between the two. That
  property is not proved.
* The credit proof needs its invariants proved in 11 ordered steps. With ``depth 1`` its base
  case reaches no re-initialization, so a fault there shows as a failed induction (an
  undecided proof, which fails the stage) and not as a counterexample trace.
* ``a_drain_bound`` uses ``[* 2]``. Verilator accepts it without a warning, and no failing run
  has shown that Verilator checks it.
* Coverage counts a point as hit when any instance hit it, so a miss in one port or one tile
  does not show. A test that stops on an error writes no coverage data, so the known failing
  tests add nothing to the figures. Expression coverage (``--coverage-expr``) is not collected.
* Verilator 5.052 frees a covergroup whose handle is never read and then writes its bins with
  stale values, which would count as hits. ``lmg_tb_cover`` reads every handle in a ``final``
  block, and every new covergroup needs the same.
* Verilator 5.052 writes the makefile of a hierarchical build with rules that name two targets
  for one Verilator run, so a parallel ``--build`` runs the same block's Verilator twice at once
  into one folder. The security unit testbench twice failed to link against an AES pipeline
  library archived without all of its objects, which fits two runs writing one folder.
  ``dv/verilate.sh`` verilates first, which Verilator does one block at a time, and only then
  compiles in parallel.

* ``lost_message`` counts only what a re-initialization drops from the port's own state (see
  the interface specification, section Re-initialization). A message in numbered flits that
  never reached the peer, or that the peer lost in its own core reset, is counted by neither
  end, because the transmitter cannot tell it from one that was delivered.
* The top-level reference of ``lost_message`` cannot place a flit that a port took in the 16
  cycles before its re-initialization, or a flit that failed its tag check, and then fails the
  check as unpredictable. Both ends take no flit in training, so a re-initialization after a
  training never meets the first case. The receive ordering unit test covers both cases with
  its own reference.
* The interface specification does not say where the engine counts a contribution whose
  start was passed to it and whose end was dropped by a re-initialization. It is not a lost
  message, and ``red_reinit_held`` saw ``DISCARDS`` rise by one for the one such contribution,
  which the test allows. The engine then took the resent contribution in its place.
* The channel monitor opens only flits that leave the transmitter with a good CRC. A flit sent
  with a bad CRC is not framed, so a (key, IV) reuse in such a flit would not be seen by
  ``lmg_iv_tracker``, although an eavesdropper on the link would see it.
* ``sec_rx_key_refusal`` shows a receive slot under its in-order check only while later
  flits under the same slot are still held in the reorder buffer, because a drain is far
  shorter than an APB access is long. The refusal for a flit under check alone is therefore
  not told apart from the refusal for a held flit.
* The transmit path of the security unit adds two cycles, not one, because the tag must be in
  the flit when lmg_replay takes it.
* The stream banks of the receive security stage have been through synthesis only (14
  ``fakeram7_64x256`` macros in ``make synth-models-lmg_sec``). ``lmg_sec`` is too large to
  lay out here, and its netlist has not been simulated at gate level.
* The receive security stage detects a key-slot mismatch only while no flit is under check.
  A backlog that crosses a key rotation therefore stops at the first flit under the new slot
  for up to two cycles plus one AES pipeline latency, and the stream store then refills from
  empty, so the rest of that backlog drains at 8/7 of the line rate until the store has
  caught up again.
* With the in-order check, a flit that arrives at ``read`` does not go straight while a
  presentation is outstanding. The first flit to arrive right behind a drained backlog is
  therefore stored and drained, one cycle later than the straight path. The error-free path
  is not affected, because flits arrive at most every other cycle.
* Mutant M011 is waived: it only delays lane lock by a few cycles after a bubble.
* Mutant M053 is waived: after a re-initialization it starts a transmit slot's count of later
  flits at all ones, which no port shows because the count is read only after a flit under the
  slot has cleared it. eqy cannot prove it, because the register itself differs.
* ``corner_residue_last`` cannot place an APB write on one core cycle, so it looks for the
  window of its second error by arming ``INJECT`` again 0 to 42 cycles after the last operand
  leaves A, one attempt per context. At seeds 1 to 3 the sixth attempt (30 cycles) hit. If the
  engine's latency changes, the window can leave the sweep, and the test then fails on its
  precondition rather than on a design fault.
* ``corner_residue_last`` times each of its two extra contributions by the flit in which the
  message ends, found from the slot descriptors, and requires exactly two reduction messages on
  port 1 and both within 28 cycles of the first data flit of the last operand. At seeds 1 to 3
  in the default build they end 8 and 24 cycles after it. The second ends only 4 cycles inside
  the bound, so a little more transmit latency on port 1 would fail the test on its stimulus
  rather than on a design fault. Nothing makes the second contribution arrive after the first
  check of the failed beat, so a slot released at the first failure rather than after
  verification may go unnoticed.
* ``lsm_resync_timeout`` turns off loss of lock and the error window on A and raises the replay
  limits of both ends, because a link whose flits are all destroyed would retrain by those
  triggers before the training timer expires.
* ``corner_lost_ack`` raises A's ``LOCK_LOSS`` to 250 and its error threshold to 1,000. Every
  flit from an idle peer carries an ACK, so with the reset values the ACKs cannot be lost for
  longer than the replay timer (256 cycles) without 16 bad flits in a row, which retrains the
  link first.
* The reduction lane and the AES pipeline run as Verilator hierarchical blocks in every
  testbench that holds them. This cuts the build time, but the unit tests of the ALU, the
  reduction engine and the security unit run about three times slower than with the blocks
  inlined. The top-level default build runs at the same speed.
* Verilator 5.052 does not substitute a hierarchical block that has parameters (the
  testbench then inlines it silently), so only blocks without parameters can be shared.
  ``lmg_red_lane`` exists for this reason. The ports (``lmg_port``, eight instances in the
  top-level testbench) take type parameters, so they are kept out of line as one class
  (``no_inline``) instead, which compiles their C++ once.
* ``make ci`` has not been timed on two cores. The last run took 29.5 minutes and 195 minutes
  of processor time on eight cores, beside a whole-tile synthesis, so a two-core run should
  take about 97 minutes, within the 120-minute limit of CI. The mutant
  rows of the reduction engine and the security unit, which compile a testbench per row, and the
  top-level tests with coverage take most of it. The last object of the security testbench, the
  constructor code of the reduction engine (one 7.4 MB file), compiles alone for several
  minutes, and Verilator's ``--output-split-cfuncs`` has not been tried on it.
* The mutant stage takes four times the processor time it took with the first 30 rows: all 52
  rows took 727 seconds and 1,976 seconds of processor time in the last CI run, mostly in
  compiling the reduction engine's and the security unit's testbenches once per row.
* The rows of the security unit were run against its unit test only, not against the
  top-level tests of the security build.
