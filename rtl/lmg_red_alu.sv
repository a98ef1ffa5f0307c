// Reduction ALU

module lmg_red_alu
  import lmg_pkg::*;
(
    input  logic            clk,
    // Assertions sample rst_n synchronously in disable iff, the flops use it asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  lmg_alu_req_t    alu_req,
    input  lmg_alu_inject_t alu_inject,
    output lmg_alu_rsp_t    alu_rsp
);

  localparam int unsigned NumStages = MaxRanks - 1;
  localparam int unsigned StageDepth = 5;
  localparam int unsigned Latency = NumStages * StageDepth + 1;

  // Delay later ranks to meet their stage
  logic [  StageDepth-1:0][BlockBits-1:0] rank2_pipe;
  logic [2*StageDepth-1:0][BlockBits-1:0] rank3_pipe;

  always_ff @(posedge clk) begin
    rank2_pipe <= {rank2_pipe[StageDepth-2:0], alu_req.operand[2]};
    rank3_pipe <= {rank3_pipe[2*StageDepth-2:0], alu_req.operand[3]};
  end

  // Stage chain
  logic            [  NumStages:0]                valid;
  lmg_red_tag_t    [  NumStages:0]                tag;
  lmg_alu_inject_t [  NumStages:0]                inject;
  logic            [  NumStages:0]                error;
  logic            [  NumStages:0][BlockBits-1:0] accum;
  logic            [NumStages-1:0][BlockBits-1:0] operand;

  assign valid[0] = alu_req.valid;
  assign tag[0] = alu_req.tag;
  assign inject[0] = alu_inject;
  assign error[0] = 1'b0;
  assign accum[0] = alu_req.operand[0];
  assign operand[0] = alu_req.operand[1];
  assign operand[1] = rank2_pipe[StageDepth-1];
  assign operand[2] = rank3_pipe[2*StageDepth-1];

  for (genvar s = 0; s < NumStages; s++) begin : g_stage
    lmg_red_stage #(
        .Index(s),
        .Depth(StageDepth)
    ) u_stage (
        .clk       (clk),
        .rst_n     (rst_n),
        .valid_in  (valid[s]),
        .tag_in    (tag[s]),
        .inject_in (inject[s]),
        .error_in  (error[s]),
        .accum_in  (accum[s]),
        .operand_in(operand[s]),
        .valid_out (valid[s+1]),
        .tag_out   (tag[s+1]),
        .inject_out(inject[s+1]),
        .error_out (error[s+1]),
        .result_out(accum[s+1])
    );
  end

  // Output register
  logic                         valid_q;
  logic                         error_q;
  lmg_red_tag_t                 tag_q;
  logic         [BlockBits-1:0] result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      valid_q <= valid[NumStages];
      error_q <= valid[NumStages] && error[NumStages];
    end
  end

  always_ff @(posedge clk) begin
    tag_q    <= tag[NumStages];
    result_q <= accum[NumStages];
  end

  assign alu_rsp.valid = valid_q;
  assign alu_rsp.tag = tag_q;
  assign alu_rsp.check_error = error_q;
  assign alu_rsp.result = result_q;

  // The last stage forwards its inject field to nobody
  logic unused_inject;
  assign unused_inject = ^inject[NumStages];

`ifndef SYNTHESIS
  // Fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) alu_req.valid |-> ##Latency alu_rsp.valid)
  else $error("beat missing at the ALU output");

  assert property (@(posedge clk) disable iff (!rst_n) !alu_req.valid |-> ##Latency !alu_rsp.valid)
  else $error("ALU output without a beat");

  assert property (@(posedge clk) disable iff (!rst_n) alu_rsp.check_error |-> alu_rsp.valid)
  else $error("check error outside a beat");
`endif

endmodule
