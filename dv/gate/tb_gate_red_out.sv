// Gate-level test of the reduction result stage

`timescale 1ns / 1ps

module tb_gate_red_out;

  localparam string TestName = "tb_gate_red_out";

  // Widths and fields of the port structs, low bit first
  localparam int NumPorts = 4;
  localparam int NumContexts = 256;
  localparam int ChunkBits = 16;
  localparam int ContextBits = 8;
  localparam int BlockBits = 1024;
  localparam int TagBits = 64;
  localparam int AluRspWidth = 1 + TagBits + 1 + BlockBits;
  localparam int CheckErrorBit = BlockBits;
  localparam int TagLsb = BlockBits + 1;
  localparam int FmtLsb = TagLsb + 38;
  localparam int ContextLsb = TagLsb + 56;
  localparam int ResultWidth = BlockBits + 128;

  // Test settings
  localparam logic [NumPorts-1:0] PortMask = 4'b0101;
  localparam int ResetCycles = 4;
  localparam int AluCycles = 3;
  localparam int SettleCycles = 8;

  logic                                   clk;
  logic                                   rst_n;
  logic [AluRspWidth-1:0]                 alu_rsp;
  logic [NumPorts-1:0]                    result_valid;
  logic [ResultWidth-1:0]                 result;
  logic [NumPorts-1:0]                    result_ready;
  logic                                   issue_valid;
  logic [NumPorts-1:0]                    port_mask;
  logic [NumContexts-1:0]                 ctx_enable;
  logic [NumContexts-1:0][ChunkBits-1:0]  free_chunk;
  logic                                   free_valid;
  logic [ContextBits-1:0]                 free_context;
  logic                                   rewind;
  logic                                   stall;
  logic                                   residue_event;
  logic                                   poisoned_event;
  logic                                   result_event;

  lmg_red_out dut (
      .clk(clk),
      .rst_n(rst_n),
      .alu_rsp(alu_rsp),
      .result_valid(result_valid),
      .result(result),
      .result_ready(result_ready),
      .issue_valid(issue_valid),
      .port_mask(port_mask),
      .ctx_enable(ctx_enable),
      .free_chunk(free_chunk),
      .free_valid(free_valid),
      .free_context(free_context),
      .rewind(rewind),
      .stall(stall),
      .residue_event(residue_event),
      .poisoned_event(poisoned_event),
      .result_event(result_event)
  );

  `include "gate_known.svh"

  // Check the control outputs every cycle from the first reset edge on, and count events
  logic checking = 1'b0;
  integer results = 0;
  integer frees = 0;
  integer rewinds = 0;
  integer residues = 0;
  integer poisoned = 0;
  integer stalls = 0;
  logic [NumPorts-1:0] result_valid_q = '0;

  always @(negedge clk) begin
    if (checking) begin
      check_known(0, "result_valid", $isunknown(result_valid), cycle);
      check_known(1, "free_valid", $isunknown(free_valid), cycle);
      check_known(2, "free_context", $isunknown(free_context), cycle);
      check_known(3, "rewind", $isunknown(rewind), cycle);
      check_known(4, "stall", $isunknown(stall), cycle);
      check_known(5, "residue_event", $isunknown(residue_event), cycle);
      check_known(6, "poisoned_event", $isunknown(poisoned_event), cycle);
      check_known(7, "result_event", $isunknown(result_event), cycle);
      if (rst_n) begin
        // The result event is counted one cycle after the push
        if (result_event === 1'b1) begin
          results = results + 1;
          if (result_valid_q !== PortMask) fail($sformatf("result to ports %b", result_valid_q));
        end
        if (free_valid === 1'b1) frees = frees + 1;
        if (rewind === 1'b1) rewinds = rewinds + 1;
        if (residue_event === 1'b1) residues = residues + 1;
        if (poisoned_event === 1'b1) poisoned = poisoned + 1;
        if (stall === 1'b1) stalls = stalls + 1;
      end
      result_valid_q = result_valid;
    end
  end

  // Issue one FP32 beat of a context and return its ALU result a few cycles later
  task automatic beat(input logic [ContextBits-1:0] context_id, input logic check_error);
    #1 issue_valid = 1'b1;
    @(posedge clk);
    #1 issue_valid = 1'b0;
    repeat (AluCycles) @(posedge clk);
    #1 alu_rsp = '0;
    alu_rsp[AluRspWidth-1] = 1'b1;
    alu_rsp[FmtLsb+:2] = 2'd0;
    alu_rsp[ContextLsb+:ContextBits] = context_id;
    alu_rsp[CheckErrorBit] = check_error;
    alu_rsp[BlockBits-1:0] = {BlockBits / 32{$urandom}};
    @(posedge clk);
    #1 alu_rsp = '0;
    repeat (SettleCycles) @(posedge clk);
  endtask

  initial begin
    // Reset from an unknown state, with every register at X
    alu_rsp = '0;
    result_ready = '1;
    issue_valid = 1'b0;
    port_mask = PortMask;
    ctx_enable = '0;
    ctx_enable[3] = 1'b1;
    ctx_enable[5] = 1'b1;
    ctx_enable[7] = 1'b1;
    free_chunk = '0;
    rst_n = 1'b0;
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("%s: reset released at cycle %0d", TestName, cycle);
    repeat (4) @(posedge clk);

    // Accept a clean beat, retry one with a residue error, then send it poisoned
    beat(8'd3, 1'b0);
    beat(8'd5, 1'b1);
    beat(8'd5, 1'b1);

    // Hold the result while a port is not ready
    #1 result_ready = 4'b1011;
    beat(8'd7, 1'b0);
    #1 result_ready = '1;
    repeat (SettleCycles) @(posedge clk);

    // Check that every case arose
    $display("%s: %0d results, %0d frees, %0d rewinds, %0d residue errors, %0d poisoned, %0d stall cycles",
             TestName, results, frees, rewinds, residues, poisoned, stalls);
    if (results != 3 || frees != 3 || rewinds != 1 || residues != 2 || poisoned != 1 ||
        stalls == 0)
      fail("expected 3 results, 3 frees, 1 rewind, 2 residue errors, 1 poisoned and a stall");
    finish_test();
  end

endmodule
