Mutant testing
==============

Mutant testing checks that the unit tests catch real faults. A mutant is a deliberate test bug:
one line of RTL changed by one fault operator. Every mutant is planted in a copy of ``rtl/`` and
``dv/`` under ``build/mutants/<row>/`` and never in the product, and the product has no switch
that turns a mutant on. The mutants live in one table, ``dv/mutants/mutants.tsv``, with the old
text, the new text and the unit test that must catch each one.

Running the mutants
-------------------

Run every row with ``make mutants``, which calls ``dv/mutants/run.sh``. Give row IDs to run only
those rows (``dv/mutants/run.sh M004 M017``). The script first brings each unit test up to date
with make, which builds the same binary and vectors as ``make test`` (in CI they are already
built, so this costs nothing), and runs it. A unit's rows run only when that test passes, so a
unit joins the mutant run in the landing where its own test first passes. Each mutant then gets
its own copy, the one-line change is applied by exact text match, and the unit test is built
with the same Verilator options as ``make test`` and run with the same seed, random initial
state and vectors. The rows of the units whose test takes longest to build are started first.

================ ==============================================================================
Result           Meaning
================ ==============================================================================
killed           The test failed by ``$fatal``, an assertion, a mismatch or its cycle watchdog
survived         The test printed ``PASS tb_<unit>``
equivalent       It survived, and ``dv/mutants/equiv.sh`` proved it equivalent with eqy again
waived           It survived, and its row carries a written waiver (at most two rows)
no-build         The copy did not build. This is not a kill, and the row must leave the table
line-gone        The old text is no longer in the file. The row may leave the table
timeout          The build or the run passed its wall-clock limit. This is not a kill
not-run          The unit test fails on the unmutated copy, so the unit's rows wait
================ ==============================================================================

The script ends with the line ``N killed, N survived, N no-build`` and exits non-zero when a
survivor is neither proved equivalent nor waived, when more than two rows are waived, or when a
row times out, does not build, ends without a verdict or has lost its line. ``JOBS`` sets the
number of mutants run in parallel (default 4). ``BUILD_TIMEOUT`` and ``RUN_TIMEOUT`` set the
wall-clock limits in seconds (default 3600 and 300). Logs are kept in each row's folder.

Drawing the lines
-----------------

``dv/mutants/draw.py`` draws the lines. ``dv/mutants/units.txt`` lists the RTL files of each
unit. A candidate line holds logic (an assignment, a condition or a case item). Comments,
declarations, instance port lists, blank lines, ``ifndef SYNTHESIS`` blocks with their
assertions, constant tie-offs and reset branches (``if (!rst_n)`` and ``if (!presetn)``) are
skipped, so the draw falls on functional logic rather than on reset values.

A line is control when it is a condition (``if``, ``else if``, a case selector or a case item),
when the signal it assigns is one bit wide, of an enum type (an FSM state) or has a control word
in its name (valid, ready, enable, pointer, count, credit, grant, state and the rest of the list
in the script), or when it continues such a statement. Every other line is datapath (data, CRC,
GF and arithmetic).

The draw shares its rows among the units by their number of candidate lines, with at least two
per unit, and makes half of them control lines. The lines of each unit and class are shuffled
by ``shuf`` with a fixed random source expanded from ``dv/mutants/seed.txt`` and the draw label,
so a draw is repeatable. The fault of each line is picked the same way from the operators that
apply to it. The operators are, in this fixed order:

================== =============================================================================
Operator           Change
================== =============================================================================
invert_condition   ``if (c)`` becomes ``if (!(c))``
swap_eq            ``==`` and ``!=`` swapped
swap_relational    ``<`` and ``<=`` swapped, or ``>`` and ``>=``
and_or             ``&&`` and ``||`` swapped
drop_term          One term of an XOR or OR removed
const_off_by_one   ``1'b0`` and ``1'b1`` swapped, ``'0`` and ``'1`` swapped, or a number plus one
swap_index_bit     Constant bit index ``[k]`` becomes ``[k^1]``
stuck_at_zero      An enable, valid or similar signal assigned ``1'b0``
swap_ternary       The two arms of ``c ? a : b`` swapped
plus_minus         ``+`` and ``-`` swapped
drop_not           One ``!`` or ``~`` removed
swap_operands      The operands of ``-`` or a relational operator swapped
================== =============================================================================

The table is committed before any of its rows is run, and draws only add rows. A row is never
edited except for its waiver column, and it leaves the table only when it does not build or its
line is gone. When the units still being written have their own tests, add them to
``units.txt`` and append a new draw that covers only them. The second draw was made this way:

.. code-block:: sh

   dv/mutants/draw.py list red_engine regs
   dv/mutants/draw.py draw d2 12 red_engine regs

Survivors
---------

A survivor gets a new test case that kills it, or is shown equivalent. ``dv/mutants/equiv.sh
<row>`` plants the row in a copy and proves the mutated module equivalent to the product with
eqy, as described below. A row whose waiver column starts with ``eqy`` is proved again on every
run and counts as equivalent only when the proof passes. At most two rows may carry a written
waiver instead, and only where no test can observe the fault.

======= ==========================================================================================
Row     Outcome
======= ==========================================================================================
M010    The default ``link = '0`` is overwritten field by field right after, so ``'1`` is never
        seen. eqy proved the mutated ``lmg_lsm`` equivalent.
M011    Waived. The latest lane is taken from the previous word's index. This differs only in
        the cycle after a lane bubble or at the first training word. The wrong target is then
        not found in the later lanes' histories, so the candidate is illegal and only restarts
        the eight-word confirmation run. Lock comes a few cycles later and is never confirmed
        with a wrong skew. eqy shows that only ``order_target`` differs.
M023    The default ``body = '0`` is overwritten field by field right after. eqy proved the
        mutated ``lmg_rx_reorder`` equivalent.
M025    Killed by a new check in ``tb_rx_order``: unused granules of a delivered beat must be
        zero, as the receive ordering design states.
M029    Killed by a new case in ``tb_tx_pack``: VC 0 with weight 2 is refilled under a slow link
        while VC 1 waits, and VC 0 must never send more than two messages in a row ahead of a
        waiting VC 1 message.
M041    The strobe of each byte is copied nine times into an eight-bit slice, and the extra copy
        is cut off. eqy proved the mutated ``lmg_regs`` equivalent. The row has left the
        table, because its line is gone: the strobe expansion is now ``strobe_mask`` in
        ``lmg_pkg``.
M048    Killed by a new bound in ``tb_sec``: a flit that the transmit path does not take within
        2,000 cycles ends the test. Before it, the stalled transmit path left the test waiting
        for the 200,000-cycle watchdog, and the run passed the 300-second wall-clock limit.
M049    Killed by a check added to ``tb_sec`` after the first run: slot 13 of every
        delivered plaintext must be zero. The interface specification gives that rule in its
        receive order of checks, so that neither the tag nor the hash state reaches the
        unpacker. Before the rule was written, no port could see the fault.
M052    Killed by a new check in ``tb_sec``: slot 13 of each data flit to the reorder unit must
        hold E(K, J0) from the cryptography package, and a flit from before the sequence wrap is
        sent again once the release point has passed the wrap. The fault places that flit in
        the next wrap instead of the previous one.
M053    Waived. After a re-initialization ``since_q`` of each transmit slot starts at all ones
        instead of zero. It is read only while ``used_q`` of the slot is set, and the write that
        sets ``used_q`` also clears ``since_q``, so no port ever shows the difference. eqy cannot
        prove it, because the register itself differs and eqy compares registers by name. A run
        of ``equiv.sh`` was also stopped during partitioning after about four minutes, because
        the flattened ``lmg_sec_tx`` holds the eight AES pipelines of its keystream generator.
M054    Killed by a new check in ``tb_sec``: the staged salts must read back as loaded before a
        re-initialization and as zero after it, as the interface specification states.
======= ==========================================================================================

Equivalence proofs
------------------

The proof covers the module of the mutated file (``lmg_lsm`` for M010). Both sides are read
with the RTL files of the unit's test, with the RAM wrapper left as a black box, and pass
through ``prep``, ``memory_map`` and ``opt_dff -keepdc``. eqy matches the nets of the two sides
by name, cuts the module into partitions at the matched nets and proves each partition with its
inputs assumed equal. The module is equivalent only when every partition is proved.

The script runs eqy twice. The first run joins the bits of each net into one partition and
only reads the result. In the second run, each net whose partition holds no flip-flop is joined
again and proved with abc pdr. Register nets keep eqy's own bit slices and are proved by
k-induction with yices at depth 1 (the optional second argument of ``equiv.sh`` sets a larger
depth). A slice that k-induction does not prove goes on to abc pdr.

A pass from either engine is an unbounded proof, which holds for every cycle and not only up to
a depth. pdr either finds an inductive invariant that holds in every reachable state or returns
a counterexample, and on a partition without flip-flops it is a complete SAT check of the
miter. k-induction passes only when no counterexample exists up to its depth and the property
is inductive at that depth, which covers every later cycle. A counterexample, a partition that
neither engine proves, an eqy error or a run past ``EQUIV_TIMEOUT`` (default 1,800 seconds)
leaves the row a survivor.

The choices below matter for speed or for soundness:

- eqy's ``sat`` strategy is never used. In this eqy and Yosys it passes, unchecked, every
  partition whose gold side holds a flip-flop with no initial value, because its
  ``-set-init-undef`` and ``-set-def-formal`` constraints leave the solver no model at all. It
  proved a register output tied to zero equivalent to the register.
- abc merges the logic that both sides share by structural hashing, so a joined net built from
  many multiplexers is proved in one step. ``held_rotated`` in ``lmg_rx_reorder`` (256 reads of
  a 256-bit map) takes about 30 seconds this way, against 256 partitions of about one second
  each when it is left in slices.
- A wide register proved whole is slow. ``straight_body_q`` (1,863 bits) took yices over a
  minute and pdr did not finish it in two minutes, while its slices take about a second each.
- The nets to join are listed one by one, because ``nojoin`` has no effect in this eqy.
- eqy's ``insbuf`` option stays on. With it off, an output bit tied to a constant on one side
  was not compared.

Results
-------

Every row of the first draw (``d1``, 30 rows, 15 control and 15 datapath) is listed below with
the result of the last run. The old and new texts are the deliberate test bugs, each planted in
its own copy only.

.. list-table::
   :header-rows: 1
   :widths: 6 10 16 8 12 48

   * - Row
     - Unit (test)
     - Line
     - Class
     - Operator
     - Planted fault and result
   * - M001
     - crc (``tb_crc``)
     - ``lmg_crc.sv:141``
     - control
     - drop_not
     - Old: ``have_first <= !s1_second;``

       New: ``have_first <= s1_second;``

       Result: **killed** (tb_crc: checker latency 22, expected 3)
   * - M002
     - crc (``tb_crc``)
     - ``lmg_crc.sv:104``
     - datapath
     - drop_term
     - Old: ``assign next_state = (s1_second ? carry_term : seed_term) ^ block_term;``

       New: ``assign next_state = (s1_second ? carry_term : seed_term);``

       Result: **killed** (tb_crc: generator flit 1 half 1 mismatch, CRC 7dc0e20695435839 expected 494d996f6d39dcc1)
   * - M003
     - crc (``tb_crc``)
     - ``lmg_crc.sv:64``
     - datapath
     - const_off_by_one
     - Old: ``assign aligned = in_half.second ? {in_half.data[TailBits-1:0], {LeadBits{1'b0}}} : in_half.data;``

       New: ``assign aligned = in_half.second ? {in_half.data[TailBits-1:0], {LeadBits{1'b1}}} : in_half.data;``

       Result: **killed** (tb_crc: generator flit 0 half 1 mismatch, CRC 70972504c7ba9452 expected 7dc0e20695435838)
   * - M004
     - fec (``tb_fec``)
     - ``lmg_fec.sv:354``
     - control
     - stuck_at_zero
     - Old: ``s2_valid <= s1_valid;``

       New: ``s2_valid <= 1'b0;``

       Result: **killed** (tb_fec: watchdog expired at cycle 100001)
   * - M005
     - fec (``tb_fec``)
     - ``lmg_fec.sv:329``
     - datapath
     - drop_term
     - Old: ``s1_syndrome <= local_syndrome ^ hold_syndrome;``

       New: ``s1_syndrome <= local_syndrome;``

       Result: **killed** (tb_fec: decoder flit 0 (kind 3) uncorrectable 1 corrected 0, expected flags 02)
   * - M006
     - fec (``tb_fec``)
     - ``lmg_fec.sv:58``
     - datapath
     - const_off_by_one
     - Old: ``product = '0;``

       New: ``product = '1;``

       Result: **killed** (tb_fec: decoder flit 0 (kind 3) uncorrectable 1 corrected 0, expected flags 02)
   * - M007
     - phy_adapt (``tb_phy_adapt``)
     - ``lmg_phy_lock.sv:121``
     - control
     - drop_not
     - Old: ``order_idle     = !(|decode_valid);``

       New: ``order_idle     = (|decode_valid);``

       Result: **killed** (tb_phy_adapt: cycle 2005: zero skew: link not active after 2000 cycles (states 1 1))
   * - M008
     - phy_adapt (``tb_phy_adapt``)
     - ``lmg_phy_lock.sv:138``
     - control
     - stuck_at_zero
     - Old: ``sort_ok       <= order_ok;``

       New: ``sort_ok       <= 1'b0;``

       Result: **killed** (tb_phy_adapt: cycle 2005: zero skew: link not active after 2000 cycles (states 1 1))
   * - M009
     - phy_adapt (``tb_phy_adapt``)
     - ``lmg_lsm.sv:148``
     - control
     - and_or
     - Old: ``end else if ((state == LinkResync) && rx_ctl.valid) begin``

       New: ``end else if ((state == LinkResync) || rx_ctl.valid) begin``

       Result: **killed** (rewind outside the resync exit)
   * - M010
     - phy_adapt (``tb_phy_adapt``)
     - ``lmg_lsm.sv:260``
     - datapath
     - const_off_by_one
     - Old: ``link                  = '0;``

       New: ``link                  = '1;``

       Result: **equivalent** (eqy)
   * - M011
     - phy_adapt (``tb_phy_adapt``)
     - ``lmg_phy_lock.sv:113``
     - datapath
     - swap_index_bit
     - Old: ``diff = history_index[lane][0] - history_index[0][0];``

       New: ``diff = history_index[lane][1] - history_index[0][0];``

       Result: **waived** (see Survivors)
   * - M012
     - red_alu (``tb_red_alu``)
     - ``lmg_red_stage.sv:35``
     - control
     - and_or
     - Old: ``assign inject_hit = inject_in.valid && (inject_in.stage == StageCode);``

       New: ``assign inject_hit = inject_in.valid || (inject_in.stage == StageCode);``

       Result: **killed** (tb_red_alu: too many mismatches)
   * - M013
     - red_alu (``tb_red_alu``)
     - ``lmg_red_alu_word.sv:191``
     - control
     - invert_condition
     - Old: ``if (bf16_nan(a_q1[14:0]) || bf16_nan(b_q1[14:0])) begin``

       New: ``if (!(bf16_nan(a_q1[14:0]) || bf16_nan(b_q1[14:0]))) begin``

       Result: **killed** (tb_red_alu: too many mismatches)
   * - M014
     - red_alu (``tb_red_alu``)
     - ``lmg_red_fpadd.sv:232``
     - datapath
     - plus_minus
     - Old: ``lead = shift_t'(AlignBits - 1 - i);``

       New: ``lead = shift_t'(AlignBits + 1 - i);``

       Result: **killed** (tb_red_alu: too many mismatches)
   * - M015
     - red_alu (``tb_red_alu``)
     - ``lmg_red_fpadd.sv:75``
     - datapath
     - swap_ternary
     - Old: ``assign diff = a_larger ? diff_ab : diff_ba;``

       New: ``assign diff = a_larger ? diff_ba : diff_ab;``

       Result: **killed** (tb_red_alu: too many mismatches)
   * - M016
     - replay (``tb_replay``)
     - ``lmg_replay_nak_queue.sv:90``
     - control
     - swap_eq
     - Old: ``if (rearm && entry_q[i].seq == op_seq) begin``

       New: ``if (rearm && entry_q[i].seq != op_seq) begin``

       Result: **killed** (tb_replay: third replay lost, timer: not drained after 6000 cycles (sent 1159 of 1159, pee)
   * - M017
     - replay (``tb_replay``)
     - ``lmg_replay.sv:153``
     - control
     - and_or
     - Old: ``assign resend_at_ack = replay_go && (replay_seq_q == ack_point_q);``

       New: ``assign resend_at_ack = replay_go || (replay_seq_q == ack_point_q);``

       Result: **killed** (tb_replay: third replay lost, timer: not drained after 6000 cycles (sent 1159 of 1159, pee)
   * - M018
     - replay (``tb_replay``)
     - ``lmg_replay_nak_queue.sv:101``
     - datapath
     - const_off_by_one
     - Old: ``entry_d[i] = '0;``

       New: ``entry_d[i] = '1;``

       Result: **killed** (lmg_replay_nak_queue: entry 1 out of order)
   * - M019
     - replay (``tb_replay``)
     - ``lmg_replay.sv:246``
     - datapath
     - and_or
     - Old: ``send_header.data         = replay_go || new_go;``

       New: ``send_header.data         = replay_go && new_go;``

       Result: **killed** (tb_replay: null flit carries descriptors or slots)
   * - M020
     - rx_order (``tb_rx_order``)
     - ``lmg_rx_unpack.sv:164``
     - control
     - const_off_by_one
     - Old: ``out_count      <= '0;``

       New: ``out_count      <= '1;``

       Result: **killed** (lmg_rx_unpack: more granules placed than slots). The row has left the
       table because its line is gone: the unpacker now forms ``out_count`` from the registered
       framing in a combinational assignment.
   * - M021
     - rx_order (``tb_rx_order``)
     - ``lmg_rx_deliver.sv:59``
     - control
     - drop_not
     - Old: ``assign load   = (!out_valid_q || m_axis_rsp.tready) && (busy_q ? beat_valid[vc_q] : pick_valid);``

       New: ``assign load   = (out_valid_q || m_axis_rsp.tready) && (busy_q ? beat_valid[vc_q] : pick_valid);``

       Result: **killed** (lmg_rx_deliver: m_axis beat changed before TREADY)
   * - M022
     - rx_order (``tb_rx_order``)
     - ``lmg_rx_buffer.sv:291``
     - control
     - drop_not
     - Old: ``(!spans_row1 || avail[!rp_row[0]] || last_found);``

       New: ``(spans_row1 || avail[!rp_row[0]] || last_found);``

       Result: **killed** ([7992] message 1677 granule 4 data mismatch)
   * - M023
     - rx_order (``tb_rx_order``)
     - ``lmg_rx_reorder.sv:120``
     - datapath
     - const_off_by_one
     - Old: ``body          = '0;``

       New: ``body          = '1;``

       Result: **equivalent** (eqy)
   * - M024
     - rx_order (``tb_rx_order``)
     - ``lmg_rx_deliver.sv:52``
     - datapath
     - plus_minus
     - Old: ``pick       = VcBits'(32'(next_q) + n);``

       New: ``pick       = VcBits'(32'(next_q) - n);``

       Result: **killed** (lmg_rx_buffer: beat taken while not valid)
   * - M025
     - rx_order (``tb_rx_order``)
     - ``lmg_rx_deliver.sv:70``
     - datapath
     - const_off_by_one
     - Old: ``masked_data[k]  = granule_keep[k] ? beat_data[select][k] : '0;``

       New: ``masked_data[k]  = granule_keep[k] ? beat_data[select][k] : '1;``

       Result: **killed** (new test case; [34] message 0 unused granule 3 not zero)
   * - M026
     - tx_pack (``tb_tx_pack``)
     - ``lmg_tx_arbiter.sv:163``
     - control
     - invert_condition
     - Old: ``end else if (absorb) begin``

       New: ``end else if (!(absorb)) begin``

       Result: **killed** (tb_tx_pack failed: VC 0 message of 1 granules matches no expected message)
   * - M027
     - tx_pack (``tb_tx_pack``)
     - ``lmg_tx_ingress.sv:154``
     - control
     - swap_ternary
     - Old: ``stream_d   = s_axis_req.tlast ? StreamIdle : StreamExcess;``

       New: ``stream_d   = s_axis_req.tlast ? StreamExcess : StreamIdle;``

       Result: **killed** (tb_tx_pack failed: events keep 0 over 0 framing 1, expected 0 0 0)
   * - M028
     - tx_pack (``tb_tx_pack``)
     - ``lmg_tx_gearbox.sv:138``
     - control
     - const_off_by_one
     - Old: ``next_seq_q   <= '0;``

       New: ``next_seq_q   <= '1;``

       Result: **killed** ('assert' failed)
   * - M029
     - tx_pack (``tb_tx_pack``)
     - ``lmg_tx_arbiter.sv:88``
     - datapath
     - const_off_by_one
     - Old: ``left_d  = left_q - 1'b1;``

       New: ``left_d  = left_q - 1'b0;``

       Result: **killed** (new test case; tb_tx_pack failed: VC 0 kept the turn for 8 messages against a weight of 2)
   * - M030
     - tx_pack (``tb_tx_pack``)
     - ``lmg_tx_ingress.sv:85``
     - datapath
     - swap_operands
     - Old: ``aligned[g*GranuleBytes+:GranuleBytes] = (g < int'(beat_count)) ? '1 : '0;``

       New: ``aligned[g*GranuleBytes+:GranuleBytes] = (int'(beat_count) < g) ? '1 : '0;``

       Result: **killed** (tb_tx_pack failed: events keep 1 over 0 framing 0, expected 0 0 0)

Summary of the last run of all 30 rows, before M020 left the table: 27 killed, 2 proved equivalent by eqy (M010, M023),
1 waived (M011), 0 survived, 0 no-build, 0 timed out. M025 and M029 survived the first run and
are killed by the test cases added for them. The ``tx_pack`` rows were run again after the
transmit VC queues grew by one beat, with the same results.

The last run of all 30 rows, in ``make ci`` with ``JOBS=4`` beside the unit, link and default
tests on an 8-core machine, took 254 seconds, with most unit test objects already in ccache.
The M010 and M023 proofs took 14 and 76 seconds there with eqy's default of one job per core.
On one core they take about 40 seconds and 130 to 230 seconds, depending on the load (38 and
127 partitions). Before the proofs were split as described above, the M023 proof took 36
minutes on eight jobs over 4,374 partitions. In the first run, under much heavier load, six
builds passed the old limit of 1,200 seconds and were run again, which is why
``BUILD_TIMEOUT`` now defaults to one hour.

Second draw
~~~~~~~~~~~

The second draw (``d2``, 12 rows, 6 control and 6 datapath) covers the reduction context,
gate, output and register units, whose test is ``tb_red_engine``, and the tile register block
with its APB bridge, whose test is ``tb_regs``. ``tb_regs`` drives the bridge and ``lmg_regs``
over APB, with the APB clock at a different period from the core clock, first with models of the reduction and security
windows and then with their register files, and checks the register map, reset values, the byte strobes of every
writable register, control outputs, event
counters, interrupts, unit windows, unmapped addresses and both resets against the interface
specification. As above, every fault below is a deliberate test bug, planted only in its own
copy.

.. list-table::
   :header-rows: 1
   :widths: 6 10 16 8 12 48

   * - Row
     - Unit (test)
     - Line
     - Class
     - Operator
     - Planted fault and result
   * - M031
     - red_engine (``tb_red_engine``)
     - ``lmg_red_out.sv:164``
     - control
     - drop_not
     - Old: ``if (!ctx_enable[c]) begin``

       New: ``if (ctx_enable[c]) begin``

       Result: **killed** (tb_red_engine: context 4 chunk 1 poison 0, expected 1)
   * - M032
     - red_engine (``tb_red_engine``)
     - ``lmg_red_out.sv:149``
     - control
     - swap_eq
     - Old: ``!check_tag_q.poison && (check_sum_q != check_tag_q.checksum_sum);``

       New: ``!check_tag_q.poison && (check_sum_q == check_tag_q.checksum_sum);``

       Result: **killed** (tb_red_engine: context 3 chunk 1 poison 1, expected 0)
   * - M033
     - red_engine (``tb_red_engine``)
     - ``lmg_red_out.sv:148``
     - control
     - and_or
     - Old: ``assign checksum_error = (check_tag_q.fmt == FmtInt32) && (check_tag_q.op == OpSum) &&``

       New: ``assign checksum_error = (check_tag_q.fmt == FmtInt32) || (check_tag_q.op == OpSum) &&``

       Result: **killed** (tb_red_engine: context 0 chunk 0 poison 1, expected 0)
   * - M034
     - red_engine (``tb_red_engine``)
     - ``lmg_red_gate.sv:215``
     - control
     - and_or
     - Old: ``assign inject_taken = issue && inject_armed;``

       New: ``assign inject_taken = issue || inject_armed;``

       Result: **killed** (tb_red_engine: RESIDUES counter 0, expected 1)
   * - M035
     - red_engine (``tb_red_engine``)
     - ``lmg_red_ctx_table.sv:97``
     - datapath
     - plus_minus
     - Old: ``inflight[c] <= inflight[c] + CountBits'(committed) - CountBits'(freed);``

       New: ``inflight[c] <= inflight[c] - CountBits'(committed) - CountBits'(freed);``

       Result: **killed** (lmg_red_ctx_table: context 0 port 0 in flight past staged)
   * - M036
     - red_engine (``tb_red_engine``)
     - ``lmg_red_ctx_checksum.sv:48``
     - datapath
     - swap_index_bit
     - Old: ``carry_q <= level4[1];``

       New: ``carry_q <= level4[0];``

       Result: **killed** (tb_red_engine: context 0 chunk 0 poison 1, expected 0)
   * - M037
     - red_engine (``tb_red_engine``)
     - ``lmg_red_ctx_checksum.sv:16``
     - datapath
     - drop_term
     - Old: ``pair[0] = a ^ b ^ c;``

       New: ``pair[0] = a ^ c;``

       Result: **killed** (tb_red_engine: context 0 chunk 0 poison 1, expected 0)
   * - M038
     - red_engine (``tb_red_engine``)
     - ``lmg_red_ctx_table.sv:112``
     - datapath
     - and_or
     - Old: ``assign written[0] = written_valid[p][0] &&``

       New: ``assign written[0] = written_valid[p][0] ||``

       Result: **killed** (lmg_red_ctx_table: context 64 port 3 ring overfull)
   * - M039
     - regs (``tb_regs``)
     - ``lmg_regs.sv:268``
     - control
     - invert_condition
     - Old: ``if (core_strb[0]) begin``

       New: ``if (!(core_strb[0])) begin``

       Result: **killed** (tb_regs: port 0 retrain pulsed 0 times for a write of a83de00 to offset 000)
   * - M040
     - regs (``tb_regs``)
     - ``lmg_regs.sv:231``
     - control
     - stuck_at_zero
     - Old: ``sec_reg_req[p].addr  = {2'b00, core_addr[11:0]};``

       New: ``sec_reg_req[p].addr  = 1'b0;``

       Result: **killed** (tb_regs: access 0 to ba1c arrived as write 1 offset 0000)
   * - M041
     - regs (``tb_regs``)
     - ``lmg_regs.sv:112``
     - datapath
     - const_off_by_one
     - Old: ``write_mask[8*b+:8] = {8{core_strb[b]}};``

       New: ``write_mask[8*b+:8] = {9{core_strb[b]}};``

       Result: **equivalent** (eqy)
   * - M042
     - regs (``tb_regs``)
     - ``lmg_regs.sv:270``
     - datapath
     - swap_index_bit
     - Old: ``ctrl_q[port_index].fec_flag_only <= core_wdata[1];``

       New: ``ctrl_q[port_index].fec_flag_only <= core_wdata[0];``

       Result: **killed** (tb_regs: port 0 control outputs differ from the written registers)

Summary of the run of the 12 rows of ``d2``: 11 killed, 1 proved equivalent by eqy (M041), 0
survived, 0 waived, 0 no-build, 0 timed out. M035 and M038 are caught by the concurrent
assertions of ``lmg_red_ctx_table`` inside ``tb_red_engine``. ``tb_regs`` was written after
the rows were committed and before any of them was run, and no row needed a further test case.

The rows were run with ``dv/mutants/run.sh M031 ... M042`` and the variables of ``make
mutants``, with ``JOBS=4``, on an eight-core machine shared with other builds at a load
average of about 20, and with a compiler cache that already held the objects of the unmutated
unit tests. The eight ``tb_red_engine`` rows took 1,333 seconds and 1,588 seconds of processor
time, about 200 seconds per row, nearly all of it the C++ compile of the mutated testbench.
The four ``tb_regs`` rows took 248 seconds and 367 seconds of processor time, including the
unit test build and the M041 proof (115 seconds with eqy's default of one job per core). The
second draw therefore adds about 1,950 seconds of processor time to ``make mutants``, four
times what the 30 rows of the first draw took in the last CI run. A quieter machine should
take less, which has not been measured.

Third draw
~~~~~~~~~~

The third draw (``d3``, 12 rows, 6 control and 6 datapath) covers the security unit: its top
level, transmit and receive paths, receive hash, key engine, keystream generator, register
window, GHASH, AES and S-box files, listed as unit ``sec`` in ``units.txt``. The draw fell on
the key engine, the in-order stage, the receive hash, the keystream generator, the transmit
path and the register window. Its test is ``tb_sec``, which checks ciphertexts, tags, E(K, J0)
and plaintexts against the AESGCM class of the Python ``cryptography`` package (see the
security unit design). No other unit test holds the security RTL, and the top-level testbench
of the security build was not run for these rows. The rows were drawn and committed before
any of them was run:

.. code-block:: sh

   dv/mutants/draw.py list sec
   dv/mutants/draw.py draw d3 12 sec

As above, every fault below is a deliberate test bug, planted only in its own copy.

.. list-table::
   :header-rows: 1
   :widths: 6 10 16 8 12 48

   * - Row
     - Unit (test)
     - Line
     - Class
     - Operator
     - Planted fault and result
   * - M043
     - sec (``tb_sec``)
     - ``lmg_sec_keys.sv:174``
     - control
     - drop_not
     - Old: ``multiply_q <= !multiply_q;``

       New: ``multiply_q <= multiply_q;``

       Result: **killed** (tb_sec: key slot 0 never became valid)
   * - M044
     - sec (``tb_sec``)
     - ``lmg_sec_rx.sv:148``
     - control
     - invert_condition
     - Old: ``end else if (reinit) begin``

       New: ``end else if (!(reinit)) begin``

       Result: **killed** (tb_sec: record 1020 (extended sequence 1020) is not behind release 0 across the wrap)
   * - M045
     - sec (``tb_sec``)
     - ``lmg_sec_rx.sv:114``
     - control
     - stuck_at_zero
     - Old: ``in_ready[k] = avail_valid && avail_slot == 1'(k) && !reinit && !key_change;``

       New: ``in_ready[k] = 1'b0;``

       Result: **killed** (tb_sec: record 1020 (extended sequence 1020) is not behind release 0 across the wrap)
   * - M046
     - sec (``tb_sec``)
     - ``lmg_sec_rx.sv:122``
     - control
     - and_or
     - Old: ``assign flush     = reinit || key_change || mismatch;``

       New: ``assign flush     = reinit && key_change || mismatch;``

       Result: **killed** (lmg_sec_rx: head stream is not for the release point)
   * - M047
     - sec (``tb_sec``)
     - ``lmg_sec_rx.sv:229``
     - control
     - plus_minus
     - Old: ``if (issue_valid && issue_ready) gen_ext_q <= gen_ext_q + 1'b1;``

       New: ``if (issue_valid && issue_ready) gen_ext_q <= gen_ext_q - 1'b1;``

       Result: **killed** (tb_sec: record 1020 (extended sequence 1020) is not behind release 1 across the wrap)
   * - M048
     - sec (``tb_sec``)
     - ``lmg_sec_keystream.sv:170``
     - control
     - stuck_at_zero
     - Old: ``assign out_valid  = out_valid_q;``

       New: ``assign out_valid  = 1'b0;``

       Result: **killed** (new test case; tb_sec: record 0 not taken for 2000 cycles)
   * - M049
     - sec (``tb_sec``)
     - ``lmg_sec_rx.sv:137``
     - datapath
     - const_off_by_one
     - Old: ``plain.slots[TagSlot] = '0;``

       New: ``plain.slots[TagSlot] = '1;``

       Result: **killed** (tb_sec: delivered with tag slot)
   * - M050
     - sec (``tb_sec``)
     - ``lmg_sec_rx.sv:224``
     - datapath
     - const_off_by_one
     - Old: ``epoch_q      <= epoch_q + 1'b1;``

       New: ``epoch_q      <= epoch_q + 1'b0;``

       Result: **killed** (lmg_sec_rx: stream stored out of order)
   * - M051
     - sec (``tb_sec``)
     - ``lmg_sec_keys.sv:170``
     - datapath
     - const_off_by_one
     - Old: ``round_q <= round_q + 1'b1;``

       New: ``round_q <= round_q + 1'b0;``

       Result: **killed** (tb_sec: key slot 0 never became valid)
   * - M052
     - sec (``tb_sec``)
     - ``lmg_sec_rx_hash.sv:62``
     - datapath
     - plus_minus
     - Old: ``? {release_ext[ExtSeqBits-1:SeqBits] - WrapBits'(in_header.seq``

       New: ``? {release_ext[ExtSeqBits-1:SeqBits] + WrapBits'(in_header.seq``

       Result: **killed** (new test case; tb_sec: record 1020 tag slot to the reorder unit)
   * - M053
     - sec (``tb_sec``)
     - ``lmg_sec_tx.sv:262``
     - datapath
     - const_off_by_one
     - Old: ``since_q <= '0;``

       New: ``since_q <= '1;``

       Result: **waived** (see Survivors)
   * - M054
     - sec (``tb_sec``)
     - ``lmg_sec_regs.sv:136``
     - datapath
     - const_off_by_one
     - Old: ``salt_q   <= '0;``

       New: ``salt_q   <= '1;``

       Result: **killed** (new test case; tb_sec: SALT of slot index 0 reads 0xffffffff after re-initialization)

Summary of the last runs of the 12 rows of ``d3``: 11 killed, 1 waived (M053), 0 survived,
0 proved equivalent, 0 no-build, 0 timed out. M049 was run alone (``dv/mutants/run.sh M049``)
after the tag-slot check was added, the others together before it. Against the ``tb_sec`` of
the draw commit, run from a checkout of that commit, M049, M052, M053 and M054 survived and
M048 passed the 300-second run limit, which is not a kill. The checks added to ``tb_sec`` for
them (see Survivors) kill M048, M049, M052 and M054. M044, M045 and M047 stop the receive release point, and
the test now fails when the flit resent from before the wrap finds the release point still at 0
or 1. Against the testbench of the draw commit they were killed by the drain watchdog. M046 and
M050 are caught by assertions of ``lmg_sec_rx``, M046 at the re-initialization of the third
phase. ``tb_sec`` also gained a fourth phase, which re-initializes the port while both
look-ahead queues hold streams under slot 0 and then uses slot 0 again under a new key. It was
added because in the third phase the key slot changes across the re-initialization, and a
change of slot flushes stale streams by itself.

The rows of ``lmg_rx_reorder``, ``lmg_sec_rx`` and ``lmg_sec_keystream`` (M023 and M044 to
M050) were run again after those units moved to back-to-back presentation, a 32-entry stream
store and continuous keystream issue, with their lines renumbered to where the same text now
stands (``dv/mutants/run.sh M023 M044 M045 M046 M047 M048 M049 M050``, ``JOBS=2``): 7 killed
and M023 proved equivalent by eqy. M044, M045 and M047 are still killed by the resend from
before the wrap, M046 by the head-stream assertion, M048 by the transmit bound, M049 by the
tag-slot check and M050 by the assertion on the order of stored streams.

The last run used ``dv/mutants/run.sh M043 ... M054`` with the variables of ``make mutants``,
``JOBS=3``, on an eight-core machine that ran a CI build and its tests at the same time (load
average 20 to 26), with a compiler cache that already held the objects of the unmutated unit
tests. The 12 rows took 632 seconds and 1,004 seconds of processor time, which includes
bringing the ``tb_sec`` baseline up to date after the testbench change (34 seconds). That is
about 80 seconds of processor time per row, most of it the C++ compile of the mutated
testbench, so the third draw adds about 1,000 seconds to ``make mutants``. ``make ci`` has not
been run with these rows.
