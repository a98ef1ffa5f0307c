// Gate-level test of the CRC checker

`timescale 1ns / 1ps

module tb_gate_crc_check;

  localparam string TestName = "tb_gate_crc_check";
  localparam int HalfBits = 1024;
  localparam int HalfWidth = HalfBits + 2;
  localparam int FlitBits = 2 * HalfBits;
  localparam int FlitWidth = FlitBits + 2;
  localparam int CtlWidth = 49;
  localparam int NumFlits = 16;
  localparam int NumHalves = 2 * NumFlits;
  localparam int FlippedBit = 100;
  localparam int BadFlit = 5;
  localparam int ResetCycles = 4;
  localparam int TimeoutCycles = 2000;

  logic                 clk;
  logic                 rst_n;
  logic [HalfWidth-1:0] in_half;
  logic                 in_bad;
  logic [HalfWidth-1:0] out_half;
  logic [FlitWidth-1:0] out_flit;
  logic [ CtlWidth-1:0] out_ctl;
  logic                 crc_error;

  logic [HalfBits-1:0] flit_halves[NumHalves];
  logic [FlitBits-1:0] sent_flits[NumFlits];
  logic                sent_good[NumFlits];
  logic                sent_error[NumFlits];

  // The netlist carries the parameter already
`ifdef VERILATOR
  lmg_crc #(
      .Check(1'b1)
  ) dut (
`else
  lmg_crc dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .in_half(in_half),
      .in_bad(in_bad),
      .out_half(out_half),
      .out_flit(out_flit),
      .out_ctl(out_ctl),
      .crc_error(crc_error)
  );

  `include "gate_known.svh"

  // Check the control outputs every cycle from the first reset edge on
  logic checking = 1'b0;
  integer received = 0;
  integer good_flits = 0;
  integer crc_errors = 0;

  always @(negedge clk) begin
    if (checking) begin
      check_known(0, "out_flit.valid", $isunknown(out_flit[FlitWidth-1]), cycle);
      check_known(1, "out_flit.good", $isunknown(out_flit[FlitWidth-2]), cycle);
      check_known(2, "out_ctl.valid", $isunknown(out_ctl[CtlWidth-1]), cycle);
      check_known(3, "crc_error", $isunknown(crc_error), cycle);
      check_known(4, "out_half.valid", $isunknown(out_half[HalfWidth-1]), cycle);
      if (out_half[HalfWidth-1] === 1'b1) fail("generator output active in the checker");
    end
  end

  // Compare every flit out with the flit sent, in order, with its verdict
  always @(negedge clk) begin
    if (checking && rst_n && out_flit[FlitWidth-1] === 1'b1) begin
      if (received >= NumFlits) begin
        fail("flit out with no flit in");
      end else begin
        if (out_flit[FlitBits-1:0] !== sent_flits[received])
          fail($sformatf("flit %0d data differs", received));
        if (out_flit[FlitWidth-2] !== sent_good[received])
          fail($sformatf("flit %0d good %b, expected %b", received, out_flit[FlitWidth-2],
                         sent_good[received]));
        if (out_ctl[CtlWidth-1] !== sent_good[received])
          fail($sformatf("flit %0d header valid %b, expected %b", received,
                         out_ctl[CtlWidth-1], sent_good[received]));
        if (crc_error !== sent_error[received])
          fail($sformatf("flit %0d CRC error %b, expected %b", received, crc_error,
                         sent_error[received]));
        if (out_flit[FlitWidth-2] === 1'b1) good_flits = good_flits + 1;
        if (crc_error === 1'b1) crc_errors = crc_errors + 1;
      end
      received = received + 1;
    end else if (checking && rst_n && (crc_error === 1'b1 || out_ctl[CtlWidth-1] === 1'b1)) begin
      fail("CRC error or header without a flit");
    end
  end

  // Stop at the cycle limit
  always @(posedge clk) begin
    if (cycle > TimeoutCycles) begin
      $display("%s: ERROR time-out after %0d cycles, %0d of %0d flits out", TestName, cycle,
               received, NumFlits);
      $display("FAIL %s", TestName);
      $finish;
    end
  end

  string vectors;
  integer index;
  integer gap;

  initial begin
    // Read the flits with their CRC from the vectors of the generator test
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("%s: ERROR +vectors= is required", TestName);
      $display("FAIL %s", TestName);
      $finish;
    end
    for (index = 0; index < NumHalves; index = index + 1) flit_halves[index] = 'x;
    $readmemh({vectors, "/crc_expected.hex"}, flit_halves);
    for (index = 0; index < NumHalves; index = index + 1) begin
      if (^flit_halves[index] === 1'bx) begin
        $display("%s: ERROR vector %0d missing", TestName, index);
        $display("FAIL %s", TestName);
        $finish;
      end
    end

    // Corrupt every fourth flit and flag one flit as uncorrectable
    for (index = 0; index < NumFlits; index = index + 1) begin
      sent_flits[index] = {flit_halves[2*index+1], flit_halves[2*index]};
      if (index % 4 == 3) sent_flits[index][FlippedBit] = ~sent_flits[index][FlippedBit];
      sent_good[index]  = index % 4 != 3 && index != BadFlit;
      sent_error[index] = index % 4 == 3 && index != BadFlit;
    end

    // Reset from an unknown state, with every register at X
    in_half = '0;
    in_bad  = 1'b0;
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
      #1 in_half = {1'b1, 1'b0, sent_flits[index][HalfBits-1:0]};
      in_bad = 1'b0;
      @(posedge clk);
      #1 in_half = {1'b1, 1'b1, sent_flits[index][FlitBits-1:HalfBits]};
      in_bad = index == BadFlit;
      @(posedge clk);
    end
    #1 in_half = '0;
    in_bad = 1'b0;

    // Wait for the last flit
    while (received < NumFlits) @(posedge clk);
    repeat (4) @(posedge clk);

    // Check that good, corrupted and flagged flits all arose
    if (good_flits == 0 || crc_errors == 0) fail("no good flit or no CRC error seen");
    $display("%s: %0d flits out, %0d good, %0d CRC errors", TestName, received, good_flits,
             crc_errors);
    finish_test();
  end

endmodule
