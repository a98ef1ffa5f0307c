// Gate-level test of the reduction context unit at 16 contexts

`timescale 1ns / 1ps

module tb_gate_red_ctx_small;

  localparam string TestName = "tb_gate_red_ctx_small";

  // Widths and fields of the port structs, low bit first
  localparam int NumPorts = 4;
  localparam int NumContexts = 16;
  localparam int SlotsPerHalf = 7;
  localparam int GranuleBits = 128;
  localparam int GranuleWidth = GranuleBits + 5;
  localparam int BlockBits = 1024;
  localparam int BlockWords = 32;
  localparam int ChunkBits = 16;
  localparam int ReqWidth = 52;
  localparam int RspWidth = 34;
  localparam int TagBits = 64;
  localparam int AluReqWidth = 1 + TagBits + NumPorts * BlockBits;
  localparam int TagLsb = NumPorts * BlockBits;
  localparam int InjectWidth = 9;

  // Register map of the C header, offsets in the reduction block
  localparam logic [13:0] RedCtrl = 14'h000;
  localparam logic [13:0] RedDiscards = 14'h010;
  localparam logic [13:0] CtxBase = 14'h2000;
  localparam logic [13:0] CtxStride = 14'h0020;
  localparam logic [13:0] CtxSlots = 14'h0004;
  localparam int FmtInt32 = 2;
  localparam int OpSum = 0;

  // Test settings
  localparam int ResetCycles = 4;
  localparam int TimeoutCycles = 200;
  localparam int Context = 5;
  localparam int OutOfRange = 20;
  localparam int Rank0Port = 0;
  localparam int Rank1Port = 2;
  localparam int SlotCount = 4;

  logic                                         clk;
  logic                                         rst_n;
  logic [NumPorts*SlotsPerHalf*GranuleWidth-1:0] granules;
  logic [NumPorts-1:0]                          engine_mode;
  logic [ReqWidth-1:0]                          reg_req;
  logic [RspWidth-1:0]                          reg_rsp;
  logic                                         irq;
  logic [NumPorts-1:0]                          discard;
  logic [AluReqWidth-1:0]                       alu_req;
  logic [InjectWidth-1:0]                       alu_inject;
  logic                                         rewind;
  logic                                         stall;
  logic                                         free_valid;
  logic [7:0]                                   free_context;
  logic                                         residue_event;
  logic                                         poisoned_event;
  logic                                         result_event;
  logic [NumPorts-1:0]                          port_mask;
  logic [NumContexts-1:0]                       ctx_enable;
  logic [NumContexts*ChunkBits-1:0]             free_chunk;

  // The netlist carries the configuration already
`ifdef VERILATOR
  lmg_red_ctx #(
      .Cfg(lmg_pkg::LmgCfgSmall)
  ) dut (
`else
  lmg_red_ctx dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .granules(granules),
      .engine_mode(engine_mode),
      .reg_req(reg_req),
      .reg_rsp(reg_rsp),
      .irq(irq),
      .discard(discard),
      .alu_req(alu_req),
      .alu_inject(alu_inject),
      .rewind(rewind),
      .stall(stall),
      .free_valid(free_valid),
      .free_context(free_context),
      .residue_event(residue_event),
      .poisoned_event(poisoned_event),
      .result_event(result_event),
      .port_mask(port_mask),
      .ctx_enable(ctx_enable),
      .free_chunk(free_chunk)
  );

  `include "gate_known.svh"

  // Check the control outputs every cycle from the first reset edge on, and count events
  logic checking = 1'b0;
  integer discards[NumPorts];
  integer issues = 0;
  logic [TagBits-1:0] issue_tag;
  logic [NumPorts*BlockBits-1:0] issue_operand;

  initial for (int p = 0; p < NumPorts; p++) discards[p] = 0;

  always @(negedge clk) begin
    if (checking) begin
      check_known(0, "reg_rsp.valid", $isunknown(reg_rsp[RspWidth-1]), cycle);
      check_known(1, "reg_rsp.error", $isunknown(reg_rsp[RspWidth-2]), cycle);
      check_known(2, "irq", $isunknown(irq), cycle);
      check_known(3, "discard", $isunknown(discard), cycle);
      check_known(4, "alu_req.valid", $isunknown(alu_req[AluReqWidth-1]), cycle);
      check_known(5, "alu_inject.valid", $isunknown(alu_inject[InjectWidth-1]), cycle);
      check_known(6, "port_mask", $isunknown(port_mask), cycle);
      check_known(7, "ctx_enable", $isunknown(ctx_enable), cycle);
      check_known(8, "free_chunk", $isunknown(free_chunk), cycle);
      if (rst_n) begin
        for (int p = 0; p < NumPorts; p++) if (discard[p] === 1'b1) discards[p] = discards[p] + 1;
        if (alu_req[AluReqWidth-1] === 1'b1) begin
          issues = issues + 1;
          issue_tag = alu_req[TagLsb+:TagBits];
          issue_operand = alu_req[TagLsb-1:0];
        end
      end
    end
  end

  // One register access on the core-side bus, answered in the next cycle
  logic [31:0] read_data;
  logic        read_error;

  task automatic access(input logic write, input logic [13:0] address, input logic [31:0] data);
    #1 reg_req = {1'b1, write, address, data, 4'hF};
    @(posedge clk);
    #1 reg_req = '0;
    @(negedge clk);
    if (reg_rsp[RspWidth-1] !== 1'b1) fail($sformatf("no answer to the access of %h", address));
    read_error = reg_rsp[RspWidth-2];
    read_data = reg_rsp[31:0];
    @(posedge clk);
  endtask

  // Contribution of one port: header granule and eight block granules, seven a cycle
  task automatic contribute(input int port, input int context_id, input int rank,
                            input logic [BlockBits-1:0] block);
    logic [9*GranuleBits-1:0] message;
    logic [31:0] checksum;

    #1 checksum = '0;
    for (int w = 0; w < BlockWords; w++) checksum = checksum + block[32*w+:32];
    message = '0;
    message[31:0] = checksum;
    message[39:32] = 8'(context_id);
    message[57:56] = 2'(rank);
    message[59:58] = 2'(FmtInt32);
    message[61:60] = 2'(OpSum);
    message[9*GranuleBits-1:GranuleBits] = block;
    for (int g = 0; g < 9; g++) begin
      int slot;
      slot = g % SlotsPerHalf;
      if (g == SlotsPerHalf) begin
        @(posedge clk);
        #1 granules = '0;
      end
      granules[(port*SlotsPerHalf+slot)*GranuleWidth+:GranuleWidth] =
          {1'b1, g == 0, g == 8, 2'd2, message[g*GranuleBits+:GranuleBits]};
    end
    @(posedge clk);
    #1 granules = '0;
  endtask

  // Random block
  function automatic logic [BlockBits-1:0] random_block();
    for (int w = 0; w < BlockWords; w++) random_block[32*w+:32] = $urandom;
  endfunction

  logic [2*BlockBits-1:0]    blocks;
  logic [31:0]              checksum_sum;
  integer                   waited;

  initial begin
    // Reset from an unknown state
    granules = '0;
    engine_mode = '1;
    reg_req = '0;
    rewind = 1'b0;
    stall = 1'b0;
    free_valid = 1'b0;
    free_context = '0;
    residue_event = 1'b0;
    poisoned_event = 1'b0;
    result_event = 1'b0;
    rst_n = 1'b0;
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("%s: reset released at cycle %0d", TestName, cycle);
    repeat (2) @(posedge clk);

    // Enable the engine and set up one INT32 sum over ports 0 and 2
    access(1'b1, RedCtrl, 32'h1);
    access(1'b1, CtxBase + 14'(Context) * CtxStride + CtxSlots + 14'(4 * Rank0Port),
           32'(SlotCount) << 16);
    access(1'b1, CtxBase + 14'(Context) * CtxStride + CtxSlots + 14'(4 * Rank1Port),
           32'(SlotCount) << 16 | 32'(SlotCount));
    access(1'b1, CtxBase + 14'(Context) * CtxStride,
           32'h1 | (32'(FmtInt32) << 1) | (32'(OpSum) << 3) | (32'd2 << 5) |
           (32'(Rank0Port) << 8) | (32'(Rank1Port) << 10));
    access(1'b0, CtxBase + 14'(Context) * CtxStride, '0);
    if (read_error !== 1'b0 || read_data !== 32'h0845) fail($sformatf("context %0d reads %h", Context, read_data));
    if (ctx_enable !== 16'(1 << Context)) fail($sformatf("context enables %b", ctx_enable));

    // Check that context 16 is past the end of the table
    access(1'b0, CtxBase + 14'(NumContexts) * CtxStride, '0);
    if (read_error !== 1'b1) fail("context 16 read without an error");
    $display("%s: context %0d set up, context %0d refused", TestName, Context, NumContexts);

    // Send both ranks of chunk 0, rank 1 first
    blocks = {random_block(), random_block()};
    checksum_sum = '0;
    for (int r = 0; r < 2; r++)
      for (int w = 0; w < BlockWords; w++)
        checksum_sum = checksum_sum + blocks[r*BlockBits+32*w+:32];
    contribute(Rank1Port, Context, 1, blocks[BlockBits+:BlockBits]);
    contribute(Rank0Port, Context, 0, blocks[0+:BlockBits]);

    // Wait for the chunk to issue, then compare its tag and operands
    waited = 0;
    while (issues == 0 && waited < TimeoutCycles) begin
      @(posedge clk);
      waited = waited + 1;
    end
    repeat (4) @(posedge clk);
    if (issues != 1) fail($sformatf("%0d issues, expected 1", issues));
    $display("%s: chunk issued %0d cycles after the last contribution", TestName, waited);
    if (issue_tag[63:56] !== 8'(Context) || issue_tag[55:40] !== 16'd0 ||
        issue_tag[39:38] !== 2'(FmtInt32) || issue_tag[37:36] !== 2'(OpSum) ||
        issue_tag[35:33] !== 3'd2 || issue_tag[32] !== 1'b0 || issue_tag[31:0] !== checksum_sum)
      fail($sformatf("issue tag %h", issue_tag));
    if (issue_operand[2*BlockBits-1:0] !== blocks || issue_operand[4*BlockBits-1:2*BlockBits] !== '0)
      fail("operands differ or are out of rank order");

    // Discard a contribution past the last context and one from a port without a rank
    contribute(1, OutOfRange, 0, random_block());
    contribute(3, Context, 0, random_block());
    repeat (8) @(posedge clk);
    access(1'b0, RedDiscards, '0);
    $display("%s: discards %0d %0d %0d %0d, counter %0d", TestName, discards[0], discards[1],
             discards[2], discards[3], read_data);
    if (discards[0] != 0 || discards[1] != 1 || discards[2] != 0 || discards[3] != 1 ||
        read_data !== 32'd2)
      fail("expected one discard on ports 1 and 3 and a count of 2");
    if (issues != 1) fail("a discarded contribution was issued");

    finish_test();
  end

endmodule
