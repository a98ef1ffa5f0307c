// Formal harness of the rank gate

module lmg_formal_red_gate
  import lmg_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic first_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assume property (@(posedge clk) !first_q || !rst_n);

  // Smallest context count and the smallest with two groups, every other input left open and so free
  lmg_formal_red_gate_check #(
    .NumContexts(1)
  ) u_smallest (
    .clk  (clk),
    .rst_n(rst_n)
  );

  lmg_formal_red_gate_check #(
    .NumContexts(32)
  ) u_two_groups (
    .clk  (clk),
    .rst_n(rst_n)
  );

endmodule

module lmg_formal_red_gate_check
  import lmg_pkg::*;
#(
  parameter int unsigned NumContexts = 1,
  localparam int unsigned SlotBits = 8,
  localparam int unsigned RowBits = BlockBits + 33
) (
  input  logic                                               clk,
  input  logic                                               rst_n,
  input  logic [NumContexts-1:0]                             ready,
  input  lmg_fmt_e [NumContexts-1:0]                         ctx_fmt,
  input  lmg_op_e [NumContexts-1:0]                          ctx_op,
  input  logic [NumContexts-1:0][2:0]                        ctx_ranks,
  input  logic [NumContexts-1:0][MaxRanks-1:0][RankBits-1:0] ctx_port,
  input  logic [NumContexts-1:0][NumPorts-1:0][SlotBits-1:0] slot_base,
  input  logic [NumContexts-1:0][NumPorts-1:0][SlotBits-1:0] issue_offset,
  input  logic [NumContexts-1:0][ChunkBits-1:0]              issue_chunk,
  input  logic                                               stall,
  input  logic                                               rewind,
  input  logic [NumPorts-1:0][1:0]                           bank_busy,
  input  logic [NumPorts-1:0][RowBits-1:0]                   rd_row,
  input  logic                                               inject_armed,
  input  logic [1:0]                                         inject_stage,
  input  logic [5:0]                                         inject_lane
);

  localparam lmg_cfg_t Cfg = '{
    EnableReduction: 1'b1,
    EnableSec: 1'b0,
    NumContexts: NumContexts,
    StagingSlots: LmgCfgDefault.StagingSlots,
    RxBufferGranules: LmgCfgDefault.RxBufferGranules
  };
  localparam int unsigned CtxIdxBits = (NumContexts > 1) ? $clog2(NumContexts) : 1;
  localparam int unsigned GroupSize = (NumContexts >= 16) ? 16 : NumContexts;
  localparam int unsigned NumGroups = NumContexts / GroupSize;

  logic                              commit_valid;
  logic [ContextBits-1:0]            commit_context;
  logic [NumPorts-1:0]               rd_valid;
  logic [NumPorts-1:0][SlotBits-1:0] rd_slot;
  logic                              inject_taken;
  lmg_alu_req_t                      alu_req;
  lmg_alu_inject_t                   alu_inject;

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

  // Ports of the ranks of the committed context
  logic [CtxIdxBits-1:0] context_index;
  logic [NumPorts-1:0]   rank_ports;

  assign context_index = CtxIdxBits'(commit_context);

  always_comb begin
    rank_ports = '0;
    for (int r = 0; r < MaxRanks; r++) begin
      if (3'(r) < ctx_ranks[context_index]) begin
        rank_ports[ctx_port[context_index][r]] = 1'b1;
      end
    end
  end

  // Issue only a context whose ranks are all staged, into a free engine
  assert property (@(posedge clk)
    !rst_n || !commit_valid ||
    ((32'(commit_context) < NumContexts) && ready[context_index] && !stall && !rewind));

  // Read the port of every rank and no other, at its next slot, from a free bank
  assert property (@(posedge clk) !rst_n || (rd_valid == (commit_valid ? rank_ports : '0)));

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assert property (@(posedge clk)
      !rst_n || !rd_valid[p] ||
      ((rd_slot[p] == slot_base[context_index][p] + issue_offset[context_index][p]) &&
       !bank_busy[p][rd_slot[p][0]]));
  end

  // Reference of the ALU request, the row of rank r as operand r
  logic                               read_q;
  logic                               issue_q;
  logic [MaxRanks-1:0][RankBits-1:0]  read_port_q;
  lmg_red_tag_t                       read_tag_q;
  lmg_red_tag_t                       issue_tag_q;
  logic [MaxRanks-1:0]                issue_bit_q;
  lmg_red_tag_t                       row_tag;
  logic [MaxRanks-1:0]                row_bit;
  logic [MaxRanks-1:0][31:0]          row_checksum;
  logic [$clog2(BlockBits)-1:0]       check_bit_q;

  // Check one free bit of every operand, held from its initial value
  always_ff @(posedge clk) begin
    check_bit_q <= check_bit_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= 1'b0;
      issue_q <= 1'b0;
    end else begin
      read_q  <= commit_valid;
      issue_q <= read_q && !rewind;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_valid) begin
      read_port_q             <= ctx_port[context_index];
      read_tag_q.context_id   <= commit_context;
      read_tag_q.chunk        <= issue_chunk[context_index];
      read_tag_q.fmt          <= ctx_fmt[context_index];
      read_tag_q.op           <= ctx_op[context_index];
      read_tag_q.ranks        <= ctx_ranks[context_index];
      read_tag_q.poison       <= 1'b0;
      read_tag_q.checksum_sum <= '0;
    end
  end

  always_comb begin
    row_tag      = read_tag_q;
    row_bit      = '0;
    row_checksum = '0;
    for (int r = 0; r < MaxRanks; r++) begin
      if (3'(r) < read_tag_q.ranks) begin
        row_bit[r]      = rd_row[read_port_q[r]][check_bit_q];
        row_checksum[r] = rd_row[u_gate.read_port_q[r]][BlockBits+:32];
        row_tag.poison  = row_tag.poison | rd_row[read_port_q[r]][RowBits-1];
      end
    end
    row_tag.checksum_sum = row_checksum[0] + row_checksum[1] + row_checksum[2] + row_checksum[3];
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      issue_tag_q     <= row_tag;
      issue_bit_q     <= row_bit;
    end
  end

  // The checksums are summed from the rows of the ports captured at the commit. Checking that
  // capture on its own keeps the sum a structural match, which the solver needs.
  assert property (@(posedge clk) !rst_n || !read_q || (u_gate.read_port_q == read_port_q));

  // Strengthen the induction with the range of the held picks
  assert property (@(posedge clk) !rst_n || (32'(u_gate.pick_context_q) < NumContexts));

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    assert property (@(posedge clk) !rst_n || (32'(u_gate.group_member_q[g]) < GroupSize));
  end

  // Exactly the chunks read and not rewound reach the ALU, with their operands in rank order
  assert property (@(posedge clk) !rst_n || (alu_req.valid == issue_q));

  assert property (@(posedge clk) !rst_n || !alu_req.valid || (alu_req.tag == issue_tag_q));

  for (genvar r = 0; r < MaxRanks; r++) begin : g_rank
    assert property (@(posedge clk)
      !rst_n || !alu_req.valid || (alu_req.operand[r][check_bit_q] == issue_bit_q[r]));
  end

endmodule
