// Gate-level test of the APB bridge

`timescale 1ns / 1ps

module tb_gate_apb_bridge;

  localparam string TestName = "tb_gate_apb_bridge";

  // Widths and fields of the APB structs, low bit first
  localparam int ReqWidth = 58;
  localparam int RspWidth = 34;

  // Test settings
  localparam int ResetCycles = 4;
  localparam int TimeoutCycles = 40;
  localparam int CoreDelay = 2;
  localparam logic [15:0] ErrorAddress = 16'hFFFC;

  logic                clk;
  logic                pclk;
  logic                rst_n;
  logic                presetn;
  logic [ReqWidth-1:0] apb_req;
  logic [RspWidth-1:0] apb_rsp;
  logic                core_req;
  logic                core_write;
  logic [15:0]         core_addr;
  logic [31:0]         core_wdata;
  logic [3:0]          core_strb;
  logic                core_done = 1'b0;
  logic                core_error = 1'b0;
  logic [31:0]         core_rdata = '0;

  lmg_apb_bridge dut (
      .pclk(pclk),
      .presetn(presetn),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .clk(clk),
      .rst_n(rst_n),
      .core_req(core_req),
      .core_write(core_write),
      .core_addr(core_addr),
      .core_wdata(core_wdata),
      .core_strb(core_strb),
      .core_done(core_done),
      .core_error(core_error),
      .core_rdata(core_rdata)
  );

  `include "gate_known.svh"

  // APB clock, unrelated to the core clock
  initial pclk = 1'b0;
  always #12 pclk = ~pclk;

  // APB request fields
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;

  assign apb_req = {psel, penable, pwrite, paddr, pwdata, pstrb, 3'b000};

  // Check the control outputs from the first reset edge on
  logic checking = 1'b0;

  always @(negedge clk) begin
    if (checking) begin
      check_known(0, "core_req", $isunknown(core_req), cycle);
      check_known(1, "core_write", $isunknown(core_write), cycle);
      check_known(2, "core_addr", $isunknown(core_addr), cycle);
      check_known(3, "core_strb", $isunknown(core_strb), cycle);
    end
  end

  always @(negedge pclk) begin
    if (checking) begin
      check_known(4, "apb_rsp.pready", $isunknown(apb_rsp[RspWidth-1]), cycle);
      check_known(5, "apb_rsp.pslverr", $isunknown(apb_rsp[0]), cycle);
      check_known(6, "apb_rsp.prdata", $isunknown(apb_rsp[32:1]), cycle);
    end
  end

  // Answer every core request a few cycles later, and record it
  integer      core_requests = 0;
  logic        seen_write;
  logic [15:0] seen_addr;
  logic [31:0] seen_wdata;
  logic [3:0]  seen_strb;

  always @(negedge clk) begin
    if (core_req === 1'b1) begin
      core_requests = core_requests + 1;
      seen_write = core_write;
      seen_addr = core_addr;
      seen_wdata = core_wdata;
      seen_strb = core_strb;
      if (rst_n !== 1'b1) fail("core request in core reset");
      repeat (CoreDelay) @(posedge clk);
      #1 core_done = 1'b1;
      core_rdata = {~seen_addr, seen_addr};
      core_error = (seen_addr == ErrorAddress);
      @(posedge clk);
      #1 core_done = 1'b0;
      core_rdata = '0;
      core_error = 1'b0;
    end
  end

  // One APB transfer, with its response
  logic [31:0] read_data;
  logic        slave_error;

  task automatic transfer(input logic write, input logic [15:0] address, input logic [31:0] data,
                          input logic [3:0] strobe);
    integer waited;
    @(posedge pclk);
    #1 psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = strobe;
    @(posedge pclk);
    #1 penable = 1'b1;
    waited = 0;
    while (apb_rsp[RspWidth-1] !== 1'b1 && waited < TimeoutCycles) begin
      @(posedge pclk);
      #1 waited = waited + 1;
    end
    if (apb_rsp[RspWidth-1] !== 1'b1) fail($sformatf("no pready for %h", address));
    read_data = apb_rsp[32:1];
    slave_error = apb_rsp[0];

    // End the transfer at the edge that samples pready
    @(posedge pclk);
    #1 psel = 1'b0;
    penable = 1'b0;
    $display("%s: %s %h: data %h, pslverr %b, %0d wait states", TestName,
             write ? "write" : "read", address, write ? data : read_data, slave_error, waited);
  endtask

  integer requests_before;

  initial begin
    // Reset both sides from an unknown state
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    rst_n = 1'b0;
    presetn = 1'b0;
    checking = 1'b1;
    repeat (ResetCycles) @(posedge pclk);
    #1 presetn = 1'b1;
    rst_n = 1'b1;
    $display("%s: reset released at cycle %0d", TestName, cycle);
    repeat (4) @(posedge pclk);

    // Write one register and check the request at the core
    transfer(1'b1, 16'h1234, 32'hCAFE_F00D, 4'b1011);
    if (slave_error !== 1'b0) fail("write ended with PSLVERR");
    if (seen_write !== 1'b1 || seen_addr !== 16'h1234 || seen_wdata !== 32'hCAFE_F00D ||
        seen_strb !== 4'b1011)
      fail("write reached the core with other fields");

    // Read one register, then one that the core refuses
    transfer(1'b0, 16'h1808, '0, 4'h0);
    if (slave_error !== 1'b0 || read_data !== {~16'h1808, 16'h1808})
      fail("read returned other data or PSLVERR");
    if (seen_write !== 1'b0 || seen_addr !== 16'h1808) fail("read reached the core with other fields");
    transfer(1'b0, ErrorAddress, '0, 4'h0);
    if (slave_error !== 1'b1) fail("core error not returned as PSLVERR");

    // Fail a transfer while the core is in reset, then work again after it
    requests_before = core_requests;
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (4) @(posedge pclk);
    transfer(1'b1, 16'h000C, 32'h0000_0001, 4'hF);
    if (slave_error !== 1'b1) fail("transfer in core reset without PSLVERR");
    if (core_requests != requests_before) fail("transfer in core reset reached the core");
    #1 rst_n = 1'b1;
    repeat (8) @(posedge pclk);
    transfer(1'b0, 16'h0004, '0, 4'h0);
    if (slave_error !== 1'b0 || read_data !== {~16'h0004, 16'h0004})
      fail("read after the core reset failed");
    repeat (4) @(posedge pclk);

    // Check that every case arose
    $display("%s: %0d core requests", TestName, core_requests);
    if (core_requests != 4) fail("expected 4 core requests");
    finish_test();
  end

endmodule
