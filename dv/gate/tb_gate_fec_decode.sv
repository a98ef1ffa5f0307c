// Gate-level test of the FEC decoder

`timescale 1ns / 1ps

module tb_gate_fec_decode;

  localparam string TestName = "tb_gate_fec_decode";
  localparam int HalfBits = 1024;
  localparam int HalfWidth = HalfBits + 2;
  localparam int NumFlits = 12;
  localparam int ErrorByte = 10;
  localparam int ResetCycles = 4;
  localparam int TimeoutCycles = 2000;

  // Kinds of test flit
  localparam int ZeroFlit = 0;
  localparam int ByteError = 1;
  localparam int RandomFlit = 2;

  logic                 clk;
  logic                 rst_n;
  logic                 flag_only;
  logic [HalfWidth-1:0] in_half;
  logic [HalfWidth-1:0] out_half;
  logic                 out_uncorrectable;
  logic                 out_corrected;

  // The netlist carries the parameter already
`ifdef VERILATOR
  lmg_fec #(
      .Decode(1'b1)
  ) dut (
`else
  lmg_fec dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .flag_only(flag_only),
      .in_half(in_half),
      .out_half(out_half),
      .out_uncorrectable(out_uncorrectable),
      .out_corrected(out_corrected)
  );

  `include "gate_known.svh"

  // Check the control outputs every cycle from the first reset edge on
  logic checking = 1'b0;
  integer received = 0;
  integer corrected = 0;
  integer uncorrectable = 0;
  integer kind[NumFlits];

  always @(negedge clk) begin
    if (checking) begin
      check_known(0, "out_half.valid", $isunknown(out_half[HalfWidth-1]), cycle);
      check_known(1, "out_half.second", $isunknown(out_half[HalfWidth-2]), cycle);
      check_known(2, "out_uncorrectable", $isunknown(out_uncorrectable), cycle);
      check_known(3, "out_corrected", $isunknown(out_corrected), cycle);
    end
  end

  // Check each half out. The all-zero flit is a codeword, so a zero flit must pass clean and
  // a zero flit with one wrong byte must come out corrected to zero.
  always @(negedge clk) begin
    if (checking && rst_n && out_half[HalfWidth-1] === 1'b1) begin
      if (received >= 2 * NumFlits) begin
        fail("half out with no half in");
      end else begin
        if (out_half[HalfWidth-2] !== received[0])
          fail($sformatf("half %0d second flag %b", received, out_half[HalfWidth-2]));
        if (kind[received/2] != RandomFlit && out_half[HalfBits-1:0] !== '0)
          fail($sformatf("half %0d of a zero flit is not zero", received));
        if (received[0] && kind[received/2] == ZeroFlit &&
            (out_corrected !== 1'b0 || out_uncorrectable !== 1'b0))
          fail($sformatf("flit %0d clean but flagged", received / 2));
        if (received[0] && kind[received/2] == ByteError &&
            (out_corrected !== 1'b1 || out_uncorrectable !== 1'b0))
          fail($sformatf("flit %0d with one wrong byte not flagged corrected", received / 2));
        if (out_corrected === 1'b1) corrected = corrected + 1;
        if (out_uncorrectable === 1'b1) uncorrectable = uncorrectable + 1;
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
  integer gap;
  logic [HalfBits-1:0] halves[2];

  initial begin
    for (index = 0; index < NumFlits; index = index + 1) kind[index] = index % 3;

    // Reset from an unknown state, with every register at X
    flag_only = 1'b0;
    in_half = '0;
    rst_n = 1'b0;
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("%s: reset released at cycle %0d", TestName, cycle);

    // Send zero flits, zero flits with one wrong byte and random flits
    for (index = 0; index < NumFlits; index = index + 1) begin
      halves[0] = '0;
      halves[1] = '0;
      if (kind[index] == ByteError) halves[index%2][ErrorByte*8+:8] = 8'h5A;
      if (kind[index] == RandomFlit) begin
        for (gap = 0; gap < HalfBits / 32; gap = gap + 1) begin
          halves[0][gap*32+:32] = $urandom;
          halves[1][gap*32+:32] = $urandom;
        end
      end
      for (gap = 0; gap < index % 3; gap = gap + 1) begin
        #1 in_half = '0;
        @(posedge clk);
      end
      #1 in_half = {1'b1, 1'b0, halves[0]};
      @(posedge clk);
      #1 in_half = {1'b1, 1'b1, halves[1]};
      @(posedge clk);
    end
    #1 in_half = '0;

    // Wait for the last half
    while (received < 2 * NumFlits) @(posedge clk);
    repeat (4) @(posedge clk);

    // Check that corrected and uncorrectable flits both arose
    if (corrected == 0 || uncorrectable == 0) fail("no corrected or no uncorrectable flit");
    $display("%s: %0d halves out, %0d flits corrected, %0d uncorrectable", TestName, received,
             corrected, uncorrectable);
    finish_test();
  end

endmodule
