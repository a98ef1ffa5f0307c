// Gate-level test of the lane adapter

`timescale 1ns / 1ps

module tb_gate_phy_adapt;

  localparam string TestName = "tb_gate_phy_adapt";

  // Widths and fields of the port structs, low bit first
  localparam int NumLanes = 4;
  localparam int LaneBits = 256;
  localparam int HalfWidth = 1026;
  localparam int PhyCtlWidth = 17;
  localparam int TxEnableBit = 16;
  localparam int PhyStatusWidth = 32;
  localparam int LockedBit = 31;

  // Test settings
  localparam int ResetCycles = 4;
  localparam int RunCycles = 400;

  logic                               clk;
  logic                               rst_n;
  logic [NumLanes-1:0][LaneBits-1:0] rx_lane_data;
  logic [NumLanes-1:0]               rx_lane_valid;
  logic [NumLanes-1:0][LaneBits-1:0] tx_lane_data;
  logic [NumLanes-1:0]               tx_lane_valid;
  logic [HalfWidth-1:0]              tx_half;
  logic [HalfWidth-1:0]              rx_half;
  logic [PhyCtlWidth-1:0]            phy_ctl;
  logic [PhyStatusWidth-1:0]         phy_status;

  lmg_phy_adapt dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_lane_data(rx_lane_data),
      .rx_lane_valid(rx_lane_valid),
      .tx_lane_data(tx_lane_data),
      .tx_lane_valid(tx_lane_valid),
      .tx_half(tx_half),
      .rx_half(rx_half),
      .phy_ctl(phy_ctl),
      .phy_status(phy_status)
  );

  // Loop the lanes back, so that the adapter trains against itself
  assign rx_lane_data  = tx_lane_data;
  assign rx_lane_valid = tx_lane_valid;

  `include "gate_known.svh"

  // Check the control outputs from the first reset edge on
  logic checking = 1'b0;
  integer sent_words = 0;
  integer locked_cycles = 0;

  always @(negedge clk) begin
    if (checking) begin
      check_known(0, "tx_lane_valid", $isunknown(tx_lane_valid), cycle);
      check_known(1, "rx_half.valid", $isunknown(rx_half[HalfWidth-1]), cycle);
      check_known(2, "rx_half.second", $isunknown(rx_half[HalfWidth-2]), cycle);
      check_known(3, "phy_status", $isunknown(phy_status), cycle);
      if (tx_lane_valid[0] === 1'b1) sent_words = sent_words + 1;
      if (phy_status[LockedBit] === 1'b1) locked_cycles = locked_cycles + 1;
    end
  end

  initial begin
    // Reset from an unknown state with the transmitter enabled for training words
    tx_half = '0;
    phy_ctl = '0;
    phy_ctl[TxEnableBit] = 1'b1;
    rst_n = 1'b0;
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("%s: reset released at cycle %0d", TestName, cycle);
    repeat (RunCycles) @(posedge clk);

    // Check that training words went out and the receiver locked to them
    if (sent_words == 0) begin
      errors = errors + 1;
      $display("%s: ERROR no training word sent", TestName);
    end
    if (locked_cycles == 0) begin
      errors = errors + 1;
      $display("%s: ERROR the receiver never locked", TestName);
    end
    $display("%s: %0d words sent, locked for %0d cycles", TestName, sent_words, locked_cycles);
    finish_test();
  end

endmodule
