// Gate-level test of the FEC encoder

`timescale 1ns / 1ps

module tb_gate_fec;

  localparam string TestName = "tb_gate_fec";
  localparam int HalfBits = 1024;
  localparam int HalfWidth = HalfBits + 2;
  localparam int ParityLsb = 120 * 8;
  localparam int NumSets = 4;
  localparam int NumFlits = 3 * NumSets + 1;
  localparam int ResetCycles = 4;
  localparam int TimeoutCycles = 2000;

  logic                 clk;
  logic                 rst_n;
  logic                 flag_only;
  logic [HalfWidth-1:0] in_half;
  logic [HalfWidth-1:0] out_half;
  logic                 out_uncorrectable;
  logic                 out_corrected;

  lmg_fec dut (
      .clk(clk),
      .rst_n(rst_n),
      .flag_only(flag_only),
      .in_half(in_half),
      .out_half(out_half),
      .out_uncorrectable(out_uncorrectable),
      .out_corrected(out_corrected)
  );

  `include "gate_known.svh"

  logic [HalfBits-1:0] sent_halves[2*NumFlits];
  logic [HalfBits-1:0] out_halves[2*NumFlits];

  // Check the control outputs every cycle from the first reset edge on
  logic checking = 1'b0;
  integer received = 0;

  always @(negedge clk) begin
    if (checking) begin
      check_known(0, "out_half.valid", $isunknown(out_half[HalfWidth-1]), cycle);
      check_known(1, "out_half.second", $isunknown(out_half[HalfWidth-2]), cycle);
      check_known(2, "out_uncorrectable", $isunknown(out_uncorrectable), cycle);
      check_known(3, "out_corrected", $isunknown(out_corrected), cycle);
      if (out_uncorrectable === 1'b1 || out_corrected === 1'b1)
        fail("decoder flag active in the encoder");
    end
  end

  // Keep each half out and check that everything ahead of the parity passes unchanged
  always @(negedge clk) begin
    if (checking && rst_n && out_half[HalfWidth-1] === 1'b1) begin
      if (received >= 2 * NumFlits) begin
        fail("half out with no half in");
      end else begin
        out_halves[received] = out_half[HalfBits-1:0];
        if (out_half[HalfWidth-2] !== received[0])
          fail($sformatf("half %0d second flag %b", received, out_half[HalfWidth-2]));
        if (!received[0] && out_half[HalfBits-1:0] !== sent_halves[received])
          fail($sformatf("first half %0d changed", received));
        if (received[0] && out_half[ParityLsb-1:0] !== sent_halves[received][ParityLsb-1:0])
          fail($sformatf("second half %0d changed ahead of the parity", received));
      end
      received = received + 1;
    end
  end

  // Stop at the cycle limit
  always @(posedge clk) begin
    if (cycle > TimeoutCycles) begin
      $display("%s: ERROR time-out after %0d cycles, %0d of %0d halves out", TestName, cycle,
               received, 2 * NumFlits);
      $display("FAIL %s", TestName);
      $finish;
    end
  end

  integer index;
  integer word;
  integer gap;
  integer set;

  initial begin
    // Build sets of three flits A, B and A xor B, then one zero flit
    for (set = 0; set < NumSets; set = set + 1) begin
      for (index = 0; index < 4; index = index + 1) begin
        for (word = 0; word < HalfBits / 32; word = word + 1)
          sent_halves[6*set+index][word*32+:32] = $urandom;
      end
      sent_halves[6*set+4] = sent_halves[6*set] ^ sent_halves[6*set+2];
      sent_halves[6*set+5] = sent_halves[6*set+1] ^ sent_halves[6*set+3];
    end
    sent_halves[2*NumFlits-2] = '0;
    sent_halves[2*NumFlits-1] = '0;

    // Reset from an unknown state, with every register at X
    flag_only = 1'b0;
    in_half = '0;
    rst_n = 1'b0;
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("%s: reset released at cycle %0d", TestName, cycle);

    // Send the flits with 0 to 2 idle cycles between them
    for (index = 0; index < NumFlits; index = index + 1) begin
      for (gap = 0; gap < index % 3; gap = gap + 1) begin
        #1 in_half = '0;
        @(posedge clk);
      end
      #1 in_half = {1'b1, 1'b0, sent_halves[2*index]};
      @(posedge clk);
      #1 in_half = {1'b1, 1'b1, sent_halves[2*index+1]};
      @(posedge clk);
    end
    #1 in_half = '0;

    // Wait for the last half
    while (received < 2 * NumFlits) @(posedge clk);
    repeat (4) @(posedge clk);

    // Check that the parity is linear and zero for the zero flit, as for any linear code
    for (set = 0; set < NumSets; set = set + 1) begin
      if ((out_halves[6*set+1] ^ out_halves[6*set+3]) !== out_halves[6*set+5])
        fail($sformatf("parity of set %0d is not linear", set));
      if (out_halves[6*set+1][HalfBits-1:ParityLsb] === sent_halves[6*set+1][HalfBits-1:ParityLsb])
        fail($sformatf("parity of set %0d left as sent", set));
    end
    if (out_halves[2*NumFlits-1] !== '0) fail("zero flit has parity");
    $display("%s: %0d halves out, parity of %0d sets checked", TestName, received, NumSets);
    finish_test();
  end

endmodule
