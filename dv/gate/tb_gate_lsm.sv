// Gate-level test of the link state machine

`timescale 1ns / 1ps

module tb_gate_lsm;

  localparam string TestName = "tb_gate_lsm";

  // Widths and fields of the port structs, low bit first
  localparam int CtrlWidth = 113;
  localparam int TrainingTimeoutLsb = 0;
  localparam int ErrorWindowLsb = 44;
  localparam int ErrorThresholdLsb = 28;
  localparam int EnableBit = 112;
  localparam int RxCtlWidth = 49;
  localparam int LinkWidth = 10;
  localparam int LinkStateLsb = 7;
  localparam int StatusWidth = 43;
  localparam int PhyCtlWidth = 17;
  localparam int PhyStatusWidth = 32;

  // Test settings
  localparam int TrainingTimeout = 200;
  localparam int ResetCycles = 4;
  localparam int RunCycles = 600;

  logic                      clk;
  logic                      rst_n;
  logic [     CtrlWidth-1:0] ctrl;
  logic [    RxCtlWidth-1:0] rx_ctl;
  logic                      crc_error;
  logic                      fec_uncorrectable;
  logic                      replay_retrain;
  logic                      local_sec;
  logic [     LinkWidth-1:0] link;
  logic                      retrain_event;
  logic                      timeout_event;
  logic [   StatusWidth-1:0] status;
  logic [   PhyCtlWidth-1:0] phy_ctl;
  logic [PhyStatusWidth-1:0] phy_status;

  lmg_lsm dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .rx_ctl(rx_ctl),
      .crc_error(crc_error),
      .fec_uncorrectable(fec_uncorrectable),
      .replay_retrain(replay_retrain),
      .local_sec(local_sec),
      .link(link),
      .retrain_event(retrain_event),
      .timeout_event(timeout_event),
      .status(status),
      .phy_ctl(phy_ctl),
      .phy_status(phy_status)
  );

  `include "gate_known.svh"

  // Check every output from the first reset edge on
  logic checking = 1'b0;
  integer training_cycles = 0;
  integer timeouts = 0;

  always @(negedge clk) begin
    if (checking) begin
      check_known(0, "link", $isunknown(link), cycle);
      check_known(1, "retrain_event", $isunknown(retrain_event), cycle);
      check_known(2, "timeout_event", $isunknown(timeout_event), cycle);
      check_known(3, "status", $isunknown(status), cycle);
      check_known(4, "phy_ctl", $isunknown(phy_ctl), cycle);
      if (link[LinkStateLsb+:3] === 3'd1) training_cycles = training_cycles + 1;
      if (timeout_event === 1'b1) timeouts = timeouts + 1;
    end
  end

  initial begin
    // Reset from an unknown state, with the link enabled and no peer
    ctrl = '0;
    ctrl[EnableBit] = 1'b1;
    ctrl[TrainingTimeoutLsb+:20] = 20'(TrainingTimeout);
    ctrl[ErrorWindowLsb+:5] = 5'd4;
    ctrl[ErrorThresholdLsb+:16] = 16'd8;
    rx_ctl = '0;
    crc_error = 1'b0;
    fec_uncorrectable = 1'b0;
    replay_retrain = 1'b0;
    local_sec = 1'b0;
    phy_status = '0;
    rst_n = 1'b0;
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("%s: reset released at cycle %0d", TestName, cycle);

    // Let training time out with no peer, then drop the enable
    repeat (RunCycles) @(posedge clk);
    #1 ctrl[EnableBit] = 1'b0;
    repeat (8) @(posedge clk);

    // Check that training started and timed out
    if (training_cycles == 0) begin
      errors = errors + 1;
      $display("%s: ERROR the link never entered training", TestName);
    end
    if (timeouts == 0) begin
      errors = errors + 1;
      $display("%s: ERROR training never timed out", TestName);
    end
    $display("%s: %0d cycles in training, %0d time-outs", TestName, training_cycles, timeouts);
    finish_test();
  end

endmodule
