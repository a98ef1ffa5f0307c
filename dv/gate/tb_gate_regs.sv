// Gate-level test of the tile register block

`timescale 1ns / 1ps

module tb_gate_regs;

  localparam string TestName = "tb_gate_regs";

  // Widths and fields of the port structs, low bit first
  localparam int NumPorts = 4;
  localparam int CtrlWidth = 113;
  localparam int ReplayLimitLsb = 69;
  localparam int ReplayPeriodLsb = 77;
  localparam int RetrainBit = 109;
  localparam int StatusWidth = 43;
  localparam int EventWidth = 20;
  localparam int ReqWidth = 52;
  localparam int ReqValidBit = 51;
  localparam int ReqAddrLsb = 36;
  localparam int RspWidth = 34;

  // Register map of the C header
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegBuild = 16'h0004;
  localparam logic [15:0] RegScratch = 16'h000C;
  localparam logic [15:0] PortBase = 16'h1000;
  localparam logic [15:0] PortStride = 16'h0400;
  localparam logic [15:0] PortCtrl = 16'h000;
  localparam logic [15:0] PortReplay = 16'h008;
  localparam logic [15:0] PortHeartbeat = 16'h00C;
  localparam logic [15:0] PortIrqEnable = 16'h034;
  localparam logic [15:0] PortCounterBase = 16'h040;
  localparam logic [15:0] RedBase = 16'h4000;
  localparam logic [15:0] SecBase = 16'h8000;
  localparam logic [31:0] IdValue = 32'h4C4D_474C;
  localparam int FlitSentEvent = 18;

  // Test settings
  localparam int ResetCycles = 4;
  localparam int TimeoutCycles = 50;
  localparam int RedDelay = 3;
  localparam logic [31:0] RedData = 32'h1234_5678;

  logic                            clk;
  logic                            rst_n;
  logic                            core_req;
  logic                            core_write;
  logic [15:0]                     core_addr;
  logic [31:0]                     core_wdata;
  logic [3:0]                      core_strb;
  logic                            core_done;
  logic                            core_error;
  logic [31:0]                     core_rdata;
  logic [NumPorts*CtrlWidth-1:0]   port_ctrl;
  logic [NumPorts*StatusWidth-1:0] port_status;
  logic [NumPorts*EventWidth-1:0]  port_events;
  logic [ReqWidth-1:0]             red_reg_req;
  logic [RspWidth-1:0]             red_reg_rsp = '0;
  logic                            red_irq;
  logic [NumPorts*ReqWidth-1:0]    sec_reg_req;
  logic [NumPorts*RspWidth-1:0]    sec_reg_rsp;
  logic [NumPorts-1:0]             sec_irq;
  logic                            irq;

  lmg_regs dut (
      .clk(clk),
      .rst_n(rst_n),
      .core_req(core_req),
      .core_write(core_write),
      .core_addr(core_addr),
      .core_wdata(core_wdata),
      .core_strb(core_strb),
      .core_done(core_done),
      .core_error(core_error),
      .core_rdata(core_rdata),
      .port_ctrl(port_ctrl),
      .port_status(port_status),
      .port_events(port_events),
      .red_reg_req(red_reg_req),
      .red_reg_rsp(red_reg_rsp),
      .red_irq(red_irq),
      .sec_reg_req(sec_reg_req),
      .sec_reg_rsp(sec_reg_rsp),
      .sec_irq(sec_irq),
      .irq(irq)
  );

  `include "gate_known.svh"

  // Valid bits of the unit windows
  logic [NumPorts-1:0] sec_valid;
  for (genvar p = 0; p < NumPorts; p++) begin : g_sec_valid
    assign sec_valid[p] = sec_reg_req[p*ReqWidth+ReqValidBit];
  end

  // Check the control outputs every cycle from the first reset edge on, and count pulses
  logic checking = 1'b0;
  integer red_requests = 0;
  integer sec_requests = 0;
  integer retrain_pulses = 0;
  integer irq_cycles = 0;

  always @(negedge clk) begin
    if (checking) begin
      check_known(0, "core_done", $isunknown(core_done), cycle);
      check_known(1, "core_error", $isunknown(core_error), cycle);
      check_known(2, "core_rdata", $isunknown(core_rdata), cycle);
      check_known(3, "port_ctrl", $isunknown(port_ctrl), cycle);
      check_known(4, "red_reg_req.valid", $isunknown(red_reg_req[ReqValidBit]), cycle);
      check_known(5, "sec_reg_req.valid", $isunknown(sec_valid), cycle);
      check_known(6, "irq", $isunknown(irq), cycle);
      if (rst_n) begin
        if (red_reg_req[ReqValidBit] === 1'b1) red_requests = red_requests + 1;
        if (sec_valid !== '0) sec_requests = sec_requests + 1;
        if (port_ctrl[3*CtrlWidth+RetrainBit] === 1'b1) retrain_pulses = retrain_pulses + 1;
        if (irq === 1'b1) irq_cycles = irq_cycles + 1;
      end
    end
  end

  // Answer a request of the reduction window a few cycles later
  always @(posedge clk) begin
    if (rst_n && red_reg_req[ReqValidBit] === 1'b1) begin
      if (red_reg_req[ReqAddrLsb+:14] !== 14'h0010)
        fail($sformatf("reduction window address %h", red_reg_req[ReqAddrLsb+:14]));
      repeat (RedDelay) @(posedge clk);
      #1 red_reg_rsp = {1'b1, 1'b0, RedData};
      @(posedge clk);
      #1 red_reg_rsp = '0;
    end
  end

  // One access, with the result of the reply
  logic [31:0] read_data;
  logic        read_error;

  task automatic access(input logic write, input logic [15:0] address, input logic [31:0] data,
                        input logic [3:0] strobe);
    integer waited;
    #1 core_req = 1'b1;
    core_write = write;
    core_addr = address;
    core_wdata = data;
    core_strb = strobe;
    @(posedge clk);
    #1 core_req = 1'b0;
    waited = 0;
    while (core_done !== 1'b1 && waited < TimeoutCycles) begin
      @(posedge clk);
      #1 waited = waited + 1;
    end
    if (core_done !== 1'b1) fail($sformatf("no reply to the access of %h", address));
    read_data = core_rdata;
    read_error = core_error;
    @(posedge clk);
  endtask

  // Read one register and compare it
  task automatic expect_read(input logic [15:0] address, input logic [31:0] expected,
                             input logic error);
    access(1'b0, address, '0, 4'h0);
    if (read_error !== error) fail($sformatf("read of %h error %b", address, read_error));
    if (!error && read_data !== expected)
      fail($sformatf("read of %h gave %h, expected %h", address, read_data, expected));
    $display("%s: read %h: %h, error %b", TestName, address, read_data, read_error);
  endtask

  initial begin
    // Reset from an unknown state
    core_req = 1'b0;
    core_write = 1'b0;
    core_addr = '0;
    core_wdata = '0;
    core_strb = '0;
    port_status = '0;
    port_events = '0;
    red_irq = 1'b0;
    sec_reg_rsp = '0;
    sec_irq = '0;
    rst_n = 1'b0;
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("%s: reset released at cycle %0d", TestName, cycle);
    repeat (2) @(posedge clk);

    // Read the identity, the build and a reset value
    expect_read(RegId, IdValue, 1'b0);
    expect_read(RegBuild, 32'h1, 1'b0);
    expect_read(PortBase + PortStride + PortHeartbeat, 32'd4096, 1'b0);

    // Write the scratch register, then one byte of it
    access(1'b1, RegScratch, 32'hA5A5_1234, 4'hF);
    access(1'b1, RegScratch, 32'hFFFF_FFFF, 4'h4);
    expect_read(RegScratch, 32'hA5FF_1234, 1'b0);

    // Set the replay period and limit of port 2 and see them at the port
    access(1'b1, PortBase + 2 * PortStride + PortReplay, 32'h0005_012C, 4'hF);
    if (port_ctrl[2*CtrlWidth+ReplayPeriodLsb+:16] !== 16'd300 ||
        port_ctrl[2*CtrlWidth+ReplayLimitLsb+:8] !== 8'd5)
      fail("replay control of port 2 not at its port");
    expect_read(PortBase + 2 * PortStride + PortReplay, 32'h0005_012C, 1'b0);

    // Request a retrain of port 3, which keeps it enabled
    access(1'b1, PortBase + 3 * PortStride + PortCtrl, 32'h9, 4'h1);

    // Count three sent flits of port 0 and raise its interrupt
    access(1'b1, PortBase + PortIrqEnable, 32'h1 << FlitSentEvent, 4'hF);
    repeat (3) begin
      #1 port_events[FlitSentEvent] = 1'b1;
      @(posedge clk);
      #1 port_events[FlitSentEvent] = 1'b0;
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    expect_read(PortBase + PortCounterBase + 4 * FlitSentEvent, 32'd3, 1'b0);
    if (irq !== 1'b1) fail("no interrupt for the enabled event");

    // Reach the reduction window, and the security window that the default build lacks
    expect_read(RedBase + 16'h0010, RedData, 1'b0);
    expect_read(SecBase, '0, 1'b1);
    expect_read(16'h0FF0, '0, 1'b1);
    repeat (4) @(posedge clk);

    // Check that every case arose
    $display("%s: %0d reduction requests, %0d security requests, %0d retrain pulses, %0d interrupt cycles",
             TestName, red_requests, sec_requests, retrain_pulses, irq_cycles);
    if (red_requests != 1 || sec_requests != 0 || retrain_pulses != 1 || irq_cycles == 0)
      fail("expected 1 reduction request, no security request, 1 retrain pulse and an interrupt");
    finish_test();
  end

endmodule
