// Reduction contexts, staging and issue

module lmg_red_ctx
  import lmg_pkg::*;
#(
  parameter lmg_cfg_t Cfg = LmgCfgDefault,
  localparam int unsigned NumCtx = Cfg.NumContexts
) (
  input  logic                                       clk,
  input  logic                                       rst_n,
  input  lmg_granule_t [NumPorts-1:0][SlotsPerHalf-1:0] granules,
  input  logic [NumPorts-1:0]                        engine_mode,
  input  lmg_reg_req_t                               reg_req,
  output lmg_reg_rsp_t                               reg_rsp,
  output logic                                       irq,
  output logic [NumPorts-1:0]                        discard,
  output lmg_alu_req_t                               alu_req,
  output lmg_alu_inject_t                            alu_inject,

  // Result side
  input  logic                                       rewind,
  input  logic                                       stall,
  input  logic                                       free_valid,
  input  logic [ContextBits-1:0]                     free_context,
  input  logic                                       residue_event,
  input  logic                                       poisoned_event,
  input  logic                                       result_event,
  output logic [NumPorts-1:0]                        port_mask,
  output logic [NumCtx-1:0]                          ctx_enable,
  output logic [NumCtx-1:0][ChunkBits-1:0]           free_chunk
);

  localparam int unsigned CtxIdxBits = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned SlotBits = 8;
  localparam int unsigned CountBits = SlotBits + 1;
  localparam int unsigned RowBits = BlockBits + 33;
  localparam int unsigned AsmCountBits = 4;
  localparam int unsigned EventBits = 6;
  localparam int unsigned PendingBits = 8;

  // Register window and context table
  logic                                            red_enable;
  logic                                            inject_armed;
  logic [1:0]                                      inject_stage;
  logic [5:0]                                      inject_lane;
  logic                                            inject_taken;
  lmg_fmt_e [NumCtx-1:0]                           ctx_fmt;
  lmg_op_e [NumCtx-1:0]                            ctx_op;
  logic [NumCtx-1:0][2:0]                          ctx_ranks;
  logic [NumCtx-1:0][MaxRanks-1:0][RankBits-1:0]   ctx_port;
  logic [NumCtx-1:0][NumPorts-1:0][SlotBits-1:0]   slot_base;
  logic [NumCtx-1:0][NumPorts-1:0][CountBits-1:0]  slot_count;
  logic                                            clear_valid;
  logic [ContextBits-1:0]                          clear_context;
  logic [EventBits-1:0]                            discard_count;
  logic [2:0]                                      checksum_count;

  logic [NumCtx-1:0][NumPorts-1:0]                 member;
  logic [NumCtx-1:0][NumPorts-1:0][SlotBits-1:0]   tail;
  logic [NumCtx-1:0][NumPorts-1:0][SlotBits-1:0]   issue_offset;
  logic [NumCtx-1:0][NumPorts-1:0][CountBits-1:0]  occupied;
  logic [NumCtx-1:0][ChunkBits-1:0]                issue_chunk;
  logic [NumCtx-1:0]                               ready;
  logic                                            commit_valid;
  logic [ContextBits-1:0]                          commit_context;

  // Per port arrival signals
  logic [NumPorts-1:0]                             msg_valid;
  lmg_red_msg_t [NumPorts-1:0]                     msg;
  logic [NumPorts-1:0][AsmCountBits-1:0]           asm_discards;
  logic [NumPorts-1:0]                             accept;
  logic [NumPorts-1:0]                             reject;
  logic [NumPorts-1:0]                             stage_valid_q;
  logic [NumPorts-1:0][ContextBits-1:0]            stage_context_q;
  logic [NumPorts-1:0][SlotBits-1:0]               stage_slot_q;
  logic [NumPorts-1:0][31:0]                       stage_checksum_q;
  logic [NumPorts-1:0][BlockBits-1:0]              stage_block_q;
  logic [NumPorts-1:0][31:0]                       csum_sum;
  logic [NumPorts-1:0][31:0]                       csum_carry;
  logic [NumPorts-1:0]                             poison;
  logic [NumPorts-1:0]                             held_valid;
  logic [NumPorts-1:0][ContextBits-1:0]            held_context;
  logic [NumPorts-1:0][1:0]                        written_valid;
  logic [NumPorts-1:0][1:0][ContextBits-1:0]       written_context;
  logic [NumPorts-1:0][1:0]                        bank_busy;
  logic [NumPorts-1:0]                             rd_valid;
  logic [NumPorts-1:0][SlotBits-1:0]               rd_slot;
  logic [NumPorts-1:0][RowBits-1:0]                rd_row;
  logic [NumPorts-1:0][PendingBits-1:0]            pending_q;

  lmg_red_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_req       (reg_req),
    .reg_rsp       (reg_rsp),
    .irq           (irq),
    .red_enable    (red_enable),
    .port_mask     (port_mask),
    .inject_armed  (inject_armed),
    .inject_stage  (inject_stage),
    .inject_lane   (inject_lane),
    .inject_taken  (inject_taken),
    .ctx_enable    (ctx_enable),
    .ctx_fmt       (ctx_fmt),
    .ctx_op        (ctx_op),
    .ctx_ranks     (ctx_ranks),
    .ctx_port      (ctx_port),
    .slot_base     (slot_base),
    .slot_count    (slot_count),
    .clear_valid   (clear_valid),
    .clear_context (clear_context),
    .issue_chunk   (issue_chunk),
    .discard_count (discard_count),
    .checksum_count(checksum_count),
    .residue_event (residue_event),
    .poisoned_event(poisoned_event),
    .result_event  (result_event)
  );

  lmg_red_ctx_table #(
    .Cfg(Cfg)
  ) u_table (
    .clk            (clk),
    .rst_n          (rst_n),
    .red_enable     (red_enable),
    .ctx_enable     (ctx_enable),
    .ctx_ranks      (ctx_ranks),
    .ctx_port       (ctx_port),
    .slot_count     (slot_count),
    .clear_valid    (clear_valid),
    .clear_context  (clear_context),
    .accept_valid   (stage_valid_q),
    .accept_context (stage_context_q),
    .written_valid  (written_valid),
    .written_context(written_context),
    .commit_valid   (commit_valid),
    .commit_context (commit_context),
    .free_valid     (free_valid),
    .free_context   (free_context),
    .rewind         (rewind),
    .member         (member),
    .tail           (tail),
    .issue_offset   (issue_offset),
    .occupied       (occupied),
    .free_chunk     (free_chunk),
    .issue_chunk    (issue_chunk),
    .ready          (ready)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    /* verilator lint_off UNUSEDSIGNAL */  // result and reserved bits are checked on assembly
    lmg_red_header_t        header;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CtxIdxBits-1:0]  index;
    logic                   in_range;
    logic [1:0]             pending;
    logic [CountBits:0]     used;
    logic [ChunkBits-1:0]   expected;
    logic                   checks_ok;
    logic [31:0]            block_sum;
    logic                   tail_moved;
    logic [CountBits-1:0]   tail_next;
    logic [SlotBits-1:0]    slot_offset;

    lmg_red_ctx_assemble u_assemble (
      .clk          (clk),
      .rst_n        (rst_n),
      .engine_mode  (engine_mode[p]),
      .granules     (granules[p]),
      .msg_valid    (msg_valid[p]),
      .msg          (msg[p]),
      .discard_count(asm_discards[p])
    );

    // Check the contribution against its context
    assign header   = msg[p].header;
    assign index    = CtxIdxBits'(header.context_id);
    assign in_range = 32'(header.context_id) < NumCtx;
    assign pending  = 2'(stage_valid_q[p] && (stage_context_q[p] == header.context_id)) +
                      2'(held_valid[p] && (held_context[p] == header.context_id));
    assign used     = (CountBits + 1)'(occupied[index][p]) + (CountBits + 1)'(pending);
    assign expected = free_chunk[index] + ChunkBits'(used);

    assign checks_ok = red_enable && in_range && ctx_enable[index] &&
                       (ctx_ranks[index] >= 3'd2) && (ctx_ranks[index] <= 3'd4) &&
                       (3'(header.rank) < ctx_ranks[index]) &&
                       (ctx_port[index][header.rank] == RankBits'(p)) &&
                       (header.fmt == ctx_fmt[index]) && (header.op == ctx_op[index]) &&
                       (used < (CountBits + 1)'(slot_count[index][p])) &&
                       (header.chunk == expected) &&
                       !(clear_valid && (clear_context == header.context_id));

    assign accept[p] = msg_valid[p] && checks_ok;
    assign reject[p] = msg_valid[p] && !checks_ok;

    // Step past a contribution staged last cycle
    // The table moves a ring tail one cycle after the accept, from the stage registers, so
    // that no arrival check reaches its inputs. A contribution of the same context right
    // behind takes the next slot here.
    assign tail_moved  = stage_valid_q[p] && (stage_context_q[p] == header.context_id);
    assign tail_next   = CountBits'(tail[index][p]) + 1'b1;
    assign slot_offset = !tail_moved ? tail[index][p] :
                         (tail_next >= slot_count[index][p]) ? '0 : tail_next[SlotBits-1:0];

    // Sum the block while the slot is assigned
    lmg_red_ctx_checksum u_checksum (
      .clk    (clk),
      .words  (msg[p].block),
      .sum_q  (csum_sum[p]),
      .carry_q(csum_carry[p])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid_q[p] <= 1'b0;
      end else begin
        stage_valid_q[p] <= accept[p];
      end
    end

    always_ff @(posedge clk) begin
      if (accept[p]) begin
        stage_context_q[p]  <= header.context_id;
        stage_slot_q[p]     <= slot_base[index][p] + slot_offset;
        stage_checksum_q[p] <= header.checksum;
        stage_block_q[p]    <= msg[p].block;
      end
    end

    // A bad checksum still stages the block and poisons its chunk
    assign block_sum = csum_sum[p] + csum_carry[p];
    assign poison[p] = block_sum != stage_checksum_q[p];

    lmg_red_stage_ram #(
      .Cfg(Cfg)
    ) u_stage_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_valid       (stage_valid_q[p]),
      .wr_context     (stage_context_q[p]),
      .wr_slot        (stage_slot_q[p]),
      .wr_row         ({poison[p], stage_checksum_q[p], stage_block_q[p]}),
      .cancel_valid   (clear_valid),
      .cancel_context (clear_context),
      .rd_valid       (rd_valid[p]),
      .rd_slot        (rd_slot[p]),
      .rd_row         (rd_row[p]),
      .bank_busy      (bank_busy[p]),
      .held_valid     (held_valid[p]),
      .held_context   (held_context[p]),
      .written_valid  (written_valid[p]),
      .written_context(written_context[p])
    );

    // Report discards one per cycle
    logic [PendingBits:0] pending_next;

    assign pending_next = (PendingBits + 1)'(pending_q[p]) + (PendingBits + 1)'(asm_discards[p]) +
                          (PendingBits + 1)'(reject[p]) - (PendingBits + 1)'(discard[p]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[p] <= '0;
        discard[p]   <= 1'b0;
      end else begin
        pending_q[p] <= pending_next[PendingBits] ? '1 : pending_next[PendingBits-1:0];
        discard[p]   <= pending_next != '0;
      end
    end
  end

  // Event counts
  // Register both counts, so that the register block sees each event one cycle late and the
  // path from a context clear through the discard checks ends here.
  logic [EventBits-1:0] discard_next;
  logic [2:0]           checksum_next;

  always_comb begin
    discard_next  = '0;
    checksum_next = '0;
    for (int p = 0; p < NumPorts; p++) begin
      discard_next = discard_next + EventBits'(asm_discards[p]) + EventBits'(reject[p]);
      checksum_next = checksum_next +
                      3'(stage_valid_q[p] && poison[p] &&
                         !(clear_valid && (clear_context == stage_context_q[p])));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_count  <= '0;
      checksum_count <= '0;
    end else begin
      discard_count  <= discard_next;
      checksum_count <= checksum_next;
    end
  end

  lmg_red_gate #(
    .Cfg(Cfg)
  ) u_gate (
    .clk           (clk),
    .rst_n         (rst_n),
    .ready         (ready),
    .ctx_fmt       (ctx_fmt),
    .ctx_op        (ctx_op),
    .ctx_ranks     (ctx_ranks),
    .ctx_port      (ctx_port),
    .slot_base     (slot_base),
    .issue_offset  (issue_offset),
    .issue_chunk   (issue_chunk),
    .stall         (stall),
    .rewind        (rewind),
    .commit_valid  (commit_valid),
    .commit_context(commit_context),
    .bank_busy     (bank_busy),
    .rd_valid      (rd_valid),
    .rd_slot       (rd_slot),
    .rd_row        (rd_row),
    .inject_armed  (inject_armed),
    .inject_stage  (inject_stage),
    .inject_lane   (inject_lane),
    .inject_taken  (inject_taken),
    .alu_req       (alu_req),
    .alu_inject    (alu_inject)
  );

  logic unused_member;
  assign unused_member = ^member;

`ifndef SYNTHESIS
  // Every contribution is staged or discarded
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid == (accept | reject))
  else $error("lmg_red_ctx: contribution neither staged nor discarded");

  // Every staged slot lies at the ring tail that the table holds for it
  for (genvar p = 0; p < NumPorts; p++) begin : g_check_port
    assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid_q[p] |-> stage_slot_q[p] ==
        slot_base[CtxIdxBits'(stage_context_q[p])][p] + tail[CtxIdxBits'(stage_context_q[p])][p])
    else $error("lmg_red_ctx: port %0d staged off the ring tail of context %0d", p,
                stage_context_q[p]);
  end
`endif

endmodule
