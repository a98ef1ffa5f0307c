// Rank gate and chunk issue

module lmg_red_gate
  import lmg_pkg::*;
#(
  parameter lmg_cfg_t Cfg = LmgCfgDefault,
  localparam int unsigned NumCtx = Cfg.NumContexts,
  localparam int unsigned SlotBits = 8,
  localparam int unsigned RowBits = BlockBits + 33
) (
  input  logic                                            clk,
  input  logic                                            rst_n,

  // Context state
  input  logic [NumCtx-1:0]                               ready,
  input  lmg_fmt_e [NumCtx-1:0]                           ctx_fmt,
  input  lmg_op_e [NumCtx-1:0]                            ctx_op,
  input  logic [NumCtx-1:0][2:0]                          ctx_ranks,
  input  logic [NumCtx-1:0][MaxRanks-1:0][RankBits-1:0]   ctx_port,
  input  logic [NumCtx-1:0][NumPorts-1:0][SlotBits-1:0]   slot_base,
  input  logic [NumCtx-1:0][NumPorts-1:0][SlotBits-1:0]   issue_offset,
  input  logic [NumCtx-1:0][ChunkBits-1:0]                issue_chunk,

  // Flow control
  input  logic                                            stall,
  input  logic                                            rewind,
  output logic                                            commit_valid,
  output logic [ContextBits-1:0]                          commit_context,

  // Staging RAM reads
  input  logic [NumPorts-1:0][1:0]                        bank_busy,
  output logic [NumPorts-1:0]                             rd_valid,
  output logic [NumPorts-1:0][SlotBits-1:0]               rd_slot,
  input  logic [NumPorts-1:0][RowBits-1:0]                rd_row,

  // Error injection
  input  logic                                            inject_armed,
  input  logic [1:0]                                      inject_stage,
  input  logic [5:0]                                      inject_lane,
  output logic                                            inject_taken,

  // ALU
  output lmg_alu_req_t                                    alu_req,
  output lmg_alu_inject_t                                 alu_inject
);

  localparam int unsigned CtxIdxBits = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned GroupSize = (NumCtx >= 16) ? 16 : NumCtx;
  localparam int unsigned NumGroups = NumCtx / GroupSize;
  localparam int unsigned MemberBits = (GroupSize > 1) ? $clog2(GroupSize) : 1;
  localparam int unsigned GroupBits = (NumGroups > 1) ? $clog2(NumGroups) : 1;

  typedef logic [CtxIdxBits-1:0] ctx_idx_t;

  // Round-robin pick of the first request at or after the pointer, size a power of two
  function automatic logic [4:0] rr_pick(input logic [15:0] request, input logic [3:0] pointer,
                                         input logic [3:0] mask);
    logic       found;
    logic [3:0] index;
    logic [3:0] candidate;
    found = 1'b0;
    index = '0;
    for (int k = 0; k < 16; k++) begin
      candidate = (pointer + 4'(k)) & mask;
      if (!found && (4'(k) <= mask) && request[candidate]) begin
        found = 1'b1;
        index = candidate;
      end
    end
    return {found, index};
  endfunction

  // First level, one pick per group of 16
  logic [NumGroups-1:0]                 group_valid_q;
  logic [NumGroups-1:0][MemberBits-1:0] group_member_q;
  logic [NumGroups-1:0][MemberBits-1:0] group_pointer_q;
  logic [NumGroups-1:0]                 group_taken;

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    logic [4:0] pick;

    assign pick = rr_pick(16'(ready[g*GroupSize+:GroupSize]), 4'(group_pointer_q[g]), 4'(GroupSize - 1));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_valid_q[g]   <= 1'b0;
        group_member_q[g]  <= '0;
        group_pointer_q[g] <= '0;
      end else if (!group_valid_q[g] || group_taken[g]) begin
        group_valid_q[g] <= pick[4];
        if (pick[4]) begin
          group_member_q[g]  <= MemberBits'(pick[3:0]);
          group_pointer_q[g] <= MemberBits'(pick[3:0] + 1'b1);
        end
      end
    end
  end

  // Second level, one pick over the groups
  logic                  pick_valid_q;
  ctx_idx_t              pick_context_q;
  logic [GroupBits-1:0]  pick_pointer_q;
  logic [4:0]            group_pick;
  logic                  pick_load;
  logic                  pick_done;

  assign group_pick = rr_pick(16'(group_valid_q), 4'(pick_pointer_q), 4'(NumGroups - 1));
  assign pick_load  = !pick_valid_q || pick_done;

  always_comb begin
    group_taken = '0;
    if (pick_load && group_pick[4]) begin
      group_taken[group_pick[GroupBits-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q   <= 1'b0;
      pick_context_q <= '0;
      pick_pointer_q <= '0;
    end else if (pick_load) begin
      pick_valid_q <= group_pick[4];
      if (group_pick[4]) begin
        pick_context_q <= CtxIdxBits'({group_pick[GroupBits-1:0],
                                       group_member_q[group_pick[GroupBits-1:0]]});
        pick_pointer_q <= GroupBits'(group_pick[3:0] + 1'b1);
      end
    end
  end

  // Commit the pick once its ranks are staged and their banks are free
  logic                              pick_ready;
  logic [NumPorts-1:0]               pick_member;
  logic [NumPorts-1:0][SlotBits-1:0] pick_slot;
  logic                              banks_free;
  logic                              commit;

  always_comb begin
    pick_member = '0;
    pick_slot   = '0;
    banks_free  = 1'b1;
    for (int r = 0; r < MaxRanks; r++) begin
      if (3'(r) < ctx_ranks[pick_context_q]) begin
        pick_member[ctx_port[pick_context_q][r]] = 1'b1;
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      pick_slot[p] = slot_base[pick_context_q][p] + issue_offset[pick_context_q][p];
      if (pick_member[p] && bank_busy[p][pick_slot[p][0]]) begin
        banks_free = 1'b0;
      end
    end
  end

  assign pick_ready = ready[pick_context_q];
  assign commit = pick_valid_q && pick_ready && banks_free && !stall && !rewind;
  assign pick_done = commit || (pick_valid_q && !pick_ready);

  assign commit_valid   = commit;
  assign commit_context = ContextBits'(pick_context_q);

  assign rd_valid = commit ? pick_member : '0;
  assign rd_slot  = pick_slot;

  // Operands arrive one cycle after the read
  logic                                  read_valid_q;
  lmg_red_tag_t                          read_tag_q;
  logic [MaxRanks-1:0][RankBits-1:0]     read_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= commit;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      read_tag_q.context_id   <= ContextBits'(pick_context_q);
      read_tag_q.chunk        <= issue_chunk[pick_context_q];
      read_tag_q.fmt          <= ctx_fmt[pick_context_q];
      read_tag_q.op           <= ctx_op[pick_context_q];
      read_tag_q.ranks        <= ctx_ranks[pick_context_q];
      read_tag_q.poison       <= 1'b0;
      read_tag_q.checksum_sum <= '0;
      read_port_q             <= ctx_port[pick_context_q];
    end
  end

  // Gather operands by rank
  logic [MaxRanks-1:0][BlockBits-1:0] operand;
  logic [MaxRanks-1:0][31:0]          checksum;
  logic                               poison;
  logic [31:0]                        checksum_sum;
  logic                               issue;

  always_comb begin
    poison = 1'b0;
    for (int r = 0; r < MaxRanks; r++) begin
      operand[r]  = '0;
      checksum[r] = '0;
      if (3'(r) < read_tag_q.ranks) begin
        operand[r]  = rd_row[read_port_q[r]][BlockBits-1:0];
        checksum[r] = rd_row[read_port_q[r]][BlockBits+:32];
        poison      = poison | rd_row[read_port_q[r]][RowBits-1];
      end
    end
    checksum_sum = checksum[0] + checksum[1] + checksum[2] + checksum[3];
  end

  // A rewind drops the chunk being read, it is issued again later
  assign issue = read_valid_q && !rewind;
  assign inject_taken = issue && inject_armed;

  logic                               issue_q;
  logic                               inject_q;
  lmg_red_tag_t                       issue_tag_q;
  logic [MaxRanks-1:0][BlockBits-1:0] issue_operand_q;
  logic [1:0]                         issue_stage_q;
  logic [5:0]                         issue_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q  <= 1'b0;
      inject_q <= 1'b0;
    end else begin
      issue_q  <= issue;
      inject_q <= issue && inject_armed;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      issue_tag_q              <= read_tag_q;
      issue_tag_q.poison       <= poison;
      issue_tag_q.checksum_sum <= checksum_sum;
      issue_operand_q          <= operand;
      issue_stage_q            <= inject_stage;
      issue_lane_q             <= inject_lane;
    end
  end

  assign alu_req.valid    = issue_q;
  assign alu_req.tag      = issue_tag_q;
  assign alu_req.operand  = issue_operand_q;
  assign alu_inject.valid = inject_q;
  assign alu_inject.stage = issue_stage_q;
  assign alu_inject.lane  = issue_lane_q;

`ifndef SYNTHESIS
  // Issue only ready contexts
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> ready[pick_context_q])
  else $error("lmg_red_gate: issue of a context that is not ready");

  // Never issue into a stalled or rewinding engine
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !stall && !rewind)
  else $error("lmg_red_gate: issue during a stall");

  // Every issued chunk reads every rank
  assert property (@(posedge clk) disable iff (!rst_n)
    commit |-> $countones(pick_member) == int'(ctx_ranks[pick_context_q]))
  else $error("lmg_red_gate: rank ports of context %0d are not distinct", pick_context_q);

  // Every rank port is read at its next slot from a free bank
  for (genvar r = 0; r < MaxRanks; r++) begin : g_check_rank
    a_read_every_rank :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit && (3'(r) < ctx_ranks[pick_context_q]) |-> rd_valid[ctx_port[pick_context_q][r]])
    else $error("lmg_red_gate: rank %0d of context %0d not read", r, pick_context_q);
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_check_port
    a_read_next_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid[p] |-> commit && !bank_busy[p][rd_slot[p][0]] &&
      (rd_slot[p] == slot_base[pick_context_q][p] + issue_offset[pick_context_q][p]))
    else $error("lmg_red_gate: port %0d read at the wrong slot or a busy bank", p);
  end

  // Operands of each commit, in rank order, two cycles later
  logic                               check_read_q;
  logic                               check_issue_q;
  logic [MaxRanks-1:0][RankBits-1:0]  check_port_q;
  logic [2:0]                         check_ranks_q;
  logic [ContextBits-1:0]             check_read_context_q;
  logic [ContextBits-1:0]             check_issue_context_q;
  logic [MaxRanks-1:0][BlockBits-1:0] check_operand_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_read_q  <= 1'b0;
      check_issue_q <= 1'b0;
    end else begin
      check_read_q  <= commit;
      check_issue_q <= check_read_q && !rewind;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      check_port_q         <= ctx_port[pick_context_q];
      check_ranks_q        <= ctx_ranks[pick_context_q];
      check_read_context_q <= ContextBits'(pick_context_q);
    end
    if (check_read_q) begin
      for (int r = 0; r < MaxRanks; r++) begin
        check_operand_q[r] <= (3'(r) < check_ranks_q) ? rd_row[check_port_q[r]][BlockBits-1:0] : '0;
      end
      check_issue_context_q <= check_read_context_q;
    end
  end

  a_issue_follows_commit :
  assert property (@(posedge clk) disable iff (!rst_n) alu_req.valid == check_issue_q)
  else $error("lmg_red_gate: ALU request without a commit two cycles before");

  a_operands_in_rank_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_req.valid |-> (alu_req.operand == check_operand_q) &&
    (alu_req.tag.context_id == check_issue_context_q))
  else $error("lmg_red_gate: operands of context %0d out of rank order", alu_req.tag.context_id);
`endif

endmodule
