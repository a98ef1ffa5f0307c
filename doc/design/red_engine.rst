Reduction engine
================

The reduction engine (``lmg_red_engine``) takes reduction contributions from the four ports,
stages them per context, issues every chunk to the ALU once all of its ranks are present, checks
the result and multicasts it to the result queues of the ports. It joins three units:
``lmg_red_ctx`` (assembly, context table, staging RAM, rank gate and the register window),
``lmg_red_alu`` (described in its own design note) and ``lmg_red_out`` (verification,
re-execution and multicast).

Ports
-----

================ ====== ============================ ==============================================
Port             Dir    Type                         Use
================ ====== ============================ ==============================================
``clk``          in     ``logic``                    Core clock
``rst_n``        in     ``logic``                    Asynchronous reset, active low
``granules``     in     ``lmg_granule_t [4][7]``     Engine-mode VC 2 granules of each port, in order
``engine_mode``  in     ``logic [4]``                Port is in engine mode for inbound VC 2
``result_valid`` out    ``logic [4]``                Push one result into the queue of that port
``result``       out    ``lmg_red_msg_t``            Result message, shared by every port
``result_ready`` in     ``logic [4]``                Queue of that port has room for one result
``reg_req``      in     ``lmg_reg_req_t``            Reduction register window
``reg_rsp``      out    ``lmg_reg_rsp_t``            Answer, one cycle after the request
``irq``          out    ``logic``                    OR of the enabled interrupt status bits
``discard``      out    ``logic [4]``                Pulse per VC 2 message discarded at that port
================ ====== ============================ ==============================================

The parameter ``Cfg`` (``lmg_cfg_t``) sets the number of contexts (``NumContexts``, a power of
two up to 256) and the staging slots per port (``StagingSlots``, a power of two up to 256).

Arrival
-------

Each port has its own assembler (``lmg_red_ctx_assemble``). It places up to seven granules per
cycle by their position in the message and hands on a message of exactly nine granules whose
header has the result bit clear and valid format and operation codes. A message of another
length, a result, a reserved code, or a fragment without its start is discarded. A start that
arrives inside an open message discards the open one. At most one well-formed contribution
completes per cycle and port, because nine granules never fit in one cycle.

In the next cycle the contribution is checked against its context. It is staged only if every
check below passes, otherwise it is discarded.

* ``RED_CTRL.enable`` is set, and the context exists and is enabled with a rank count of 2 to 4.
* The rank is below the rank count, and the port of that rank is the arriving port.
* Format and operation equal those of the context.
* The ring of the context on this port has a free slot.
* The chunk is the next one expected on this port, which is the oldest unreleased chunk of the
  context plus the chunks already staged on the port.

The block checksum is summed as a carry-save pair in the same cycle and completed one cycle
later. A bad checksum does not discard the contribution. It is staged with a poison bit, so the
chunk completes, the result goes out poisoned and the contributors get their credits back. It
is counted in ``CHECKSUMS``.

Discards are reported on ``discard[p]`` one pulse per cycle. A short burst of discards is spread
over the following cycles, and ``DISCARDS`` counts every one of them one cycle after it happens.

Staging RAM
-----------

Each port has two one-port banks (``lmg_red_stage_ram``), even and odd slots, each of
``StagingSlots / 2`` rows of 1,057 bits (block, contributor checksum and poison bit). A staged
contribution is written directly when its bank is free, otherwise it waits in a write buffer
of one contribution. The buffer is always written before a newer contribution, so slots of one
context are written in order. An issue read may take the bank of the buffered write only while
no new contribution is waiting, so a write is never lost and the granule input never stalls.

The staging RAM reports its buffered write to the arrival checks straight from its flops, even
in the cycle in which a clear of that context cancels it. This is safe because a contribution to
a context that is being cleared is discarded anyway, and it keeps the clear decode off the path
into the checks.

A slot counts as staged only once it is written to the RAM. The ring pointers of every context
and port (tail, issue and release offsets, wrapping at the slot count) and the number of staged
slots are kept in ``lmg_red_ctx_table``. Slot addresses are the base plus the offset.

The table moves a tail one cycle after the accept, from the stage registers of the port, so the
arrival checks end in flops of ``lmg_red_ctx`` and never reach the table's inputs. When the
next contribution of the same context arrives on the port in the cycle right after, the slot is
taken one step past the tail that the table still holds.

Rank gate and issue
-------------------

A context is ready when every port of its ranks holds more staged chunks than the context has
in flight. The gate (``lmg_red_gate``) picks among the ready bits in two registered levels,
round-robin within 16 groups of 16 contexts and round-robin over the groups. The second level
holds its pick until it is issued, rechecks that the context is still ready, and issues it when
the engine is not stalled and no rank port has its bank busy. The issue reads rank ``r`` from
the port of rank ``r``. The operands, the tag (context, chunk, format, operation, rank count,
OR of the poison bits, and the contributor checksums summed modulo 2^32) and the injection
request reach the ALU two cycles after the issue. The gate can issue one chunk per cycle.

An armed ``INJECT`` register is attached to the next beat that reaches the ALU and then clears.

Verification and results
------------------------

``lmg_red_out`` forms the result checksum in two cycles. A beat fails when the ALU flags a
check error or, for INT32 sum, when the result checksum differs from the contributor
checksum sum. The outcome of each beat is decided in one cycle.

============================================== =============================================
Beat                                           Action
============================================== =============================================
Issued before the last rewind, or its context  Dropped
is disabled
First failure of the chunk                     Rewind, the chunk is executed again
Result register still full                     Rewind, nothing counted
Passes, or fails for the second time           Slots released, result registered, poison set
                                               on a second failure or a poisoned operand
============================================== =============================================

A rewind drops every beat in flight and sets the issue pointers of every context back to its
oldest unreleased chunk, so chunk order is kept per context. A small queue of one bit per beat
marks each beat in the ALU with the rewind epoch in which it was issued.

``RESIDUES`` counts every beat that fails, whatever the action above, so a stale beat and a
beat of a disabled context are counted too. The check error and the result checksum are both
formed before the epoch compare, so counting every beat adds no logic to the verdict path.

Every event for the counters of the register window (discards, checksum errors, residue errors,
poisoned results and results) leaves its unit from a flop, so each counter and its interrupt
status bit see the event one cycle after it happens. This keeps the verdict and arrival logic
off the paths into the register block.

The result register pushes its message to every port in ``PORT_MASK`` in one cycle, once all of
them have room. While it waits the gate issues nothing, and beats that arrive meanwhile are
executed again later. The header carries the context, chunk, format and operation, rank 0,
result 1, the poison bit and the checksum of the result block.

Latency
-------

================================================== ===========
Path                                               Cycles
================================================== ===========
Last granule of a contribution to its slot written 2 (3 when buffered)
Slot written to issue, ready context               3
Issue to ``alu_req``                                2
``alu_req`` to ``alu_rsp`` (ALU)                   16
``alu_rsp`` to ``result_valid``, no backpressure   3
Failed beat at the ALU output to its new issue     4
================================================== ===========

From the last granule of the last contribution of a chunk to its result that is 26 cycles
when nothing waits. These figures follow from the pipeline registers and were not measured
separately.

Registers
---------

The register window is described in the interface specification (section Reduction block).
``RED_CTRL.enable`` resets to 0, and while it is 0 every contribution is discarded and nothing
is issued. A write to ``CTX_CFG`` that disables a context, or enables a disabled one, clears its
chunk counters and ring pointers in the same cycle and cancels its writes still waiting for the
staging RAM. Results of a context that is disabled while chunks are in flight are dropped, so
you should disable a context only after its last result. Software must keep the slot ranges of
the contexts on one port apart and inside the staging RAM.

Verification
------------

The unit testbench (``dv/unit/red_engine``) configures contexts over the register window and
drives contributions as granule streams on the four ports. Its reference model computes every
result in rank order with C ``float`` through DPI (FP32 sums, and BF16 sums rounded from
``float`` to nearest even), IEEE 754-2019 minimum and maximum, INT32 wrap and signed compares,
and the canonical NaN. It checks every result bit, the result checksum, the multicast to the
ports of ``PORT_MASK``, chunk order per context, discards per port and the counters.

One directed case flips a bit of a staged INT32 operand in the staging RAM, as a soft error
would. Rank 0 of chunks 0 and 1 then arrives back to back with ``INJECT`` armed, so chunk 1
issues behind chunk 0, whose residue error rewinds it. The testbench checks the issue order
(0, 1, 0, 1, 1) and that the verdict saw one stale beat with a checksum mismatch. Its model
sums the reference result of every issued INT32 beat and compares it with the contributor
checksums, and ``RESIDUES`` must grow by the injected error plus the three beats of chunk 1
that fail this check. Chunk 1 comes back poisoned.

The last part of the test drives one BF16 contribution per flit on each of the four ports over
16 contexts of four ranks, with no backpressure and one injected residue error in the window.
It measured 0.500 chunks per cycle over 4,000 cycles, with no contribution held back for lack
of credit (target 0.5).

Build and run it as follows::

   verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique \
     --x-assign unique -f dv/unit/red_engine/files.f --top-module tb_red_engine \
     -Mdir build/unit_red_engine
   build/unit_red_engine/Vtb_red_engine +verilator+rand+reset+2 +verilator+seed+1

Storage kept in flops
---------------------

The context configuration in ``lmg_red_regs`` holds 84 bits for each of the 256 contexts, or
21,504 flops. Each context has the 16 bits of ``CTX_CFG`` and, for each port, the 8-bit slot base
and the 9-bit slot count of ``CTX_SLOTS``. The configuration stays in flops, because most of it
is read for every context in every cycle.

================================ ============ ========================================= ===============
Field                            Bits/context Read by                                   Contexts/cycle
================================ ============ ========================================= ===============
Enable, rank count, rank ports   12           ``lmg_red_ctx_table`` (ready and members  256
                                              of every context), arrival checks, gate
Slot counts                      36           ``lmg_red_ctx_table`` (ring wrap of every 256 on a rewind
                                              context on a rewind), arrival checks
Format, operation                4            Arrival checks of the four ports, gate    up to 5
Slot bases                       32           Staging address of each arrival, gate     up to 5
================================ ============ ========================================= ===============

Only the format, the operation and the slot bases (9,216 bits) are read by index. To move them
behind ``lmg_ram_1p`` you would need five reads per cycle, so five copies written together, and
one more cycle in the arrival check, because the context of a contribution is known only when
its last granule arrives. That cycle moves the discard decision and the staging write, and the
context clear would then have to meet each contribution one stage later. The saving is not worth
that change.

A context write is held for one cycle in ``lmg_red_regs`` before it reaches the table. The
context clear and the new configuration come from that held write and take effect at the same
clock edge, so no contribution is checked against a new configuration before its context is
cleared. The register answer still comes one cycle after the request, and the held write is
applied before the bridge can present its next request, which an assertion checks. With the
held write, ``clear_valid`` and ``clear_context`` leave ``lmg_red_regs`` straight from flops, and
the unit alone meets setup at WC by 751.4 ps after synthesis (``make synth-lmg_red_regs``).

Other flop arrays of more than 4,096 bits that are read one entry at a time are listed below.
The ring pointers and counts of ``lmg_red_ctx_table`` (8,192 to 9,216 bits each) and the AES
round keys of ``lmg_sec_keys`` (7,680 bits per port) are not in the list, because they are read
for many entries in one cycle.

==================== ======================= ================ ==========================================
Module               Array                   Bits             Reason it stays in flops
==================== ======================= ================ ==========================================
``lmg_tx_queue``     ``entries_q``           8 x 1,033 per VC The head is read in the cycle after its
                                             and port         push, and a push and a pop can fall in
                                                              one cycle. A RAM read would add a cycle
                                                              to the 14-cycle transmit latency.
``lmg_deskew``       ``buffer_data``         4 x 8 x 256 per  Every lane writes one entry and reads
                                             port             another at its own skew tap in every
                                                              cycle, which a one-port RAM cannot do.
==================== ======================= ================ ==========================================
