// Gate-level test of the CRC generator

`timescale 1ns / 1ps

module tb_gate_crc;

  localparam string TestName = "tb_gate_crc";
  localparam int HalfBits = 1024;
  localparam int HalfWidth = HalfBits + 2;
  localparam int FlitWidth = 2 * HalfBits + 2;
  localparam int CtlWidth = 49;
  localparam int NumFlits = 16;
  localparam int NumHalves = 2 * NumFlits;
  localparam int Latency = 2;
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

  logic [HalfBits-1:0] input_halves[NumHalves];
  logic [HalfBits-1:0] expected_halves[NumHalves];

  integer sent;
  integer received;
  integer sent_cycle[NumHalves];
  integer byte_index;
  string vectors;
  string input_file;
  string expected_file;

  lmg_crc dut (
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
  logic checking;

  always @(negedge clk) begin
    if (checking) begin
      check_known(0, "out_half.valid", $isunknown(out_half[HalfWidth-1]), cycle);
      check_known(1, "out_half.second", $isunknown(out_half[HalfWidth-2]), cycle);
      check_known(2, "out_flit.valid", $isunknown(out_flit[FlitWidth-1]), cycle);
      check_known(3, "out_flit.good", $isunknown(out_flit[FlitWidth-2]), cycle);
      check_known(4, "out_ctl.valid", $isunknown(out_ctl[CtlWidth-1]), cycle);
      check_known(5, "crc_error", $isunknown(crc_error), cycle);
      if (out_flit[FlitWidth-1] === 1'b1 || out_ctl[CtlWidth-1] === 1'b1 || crc_error === 1'b1)
        fail("checker output active in the generator");
    end
  end

  // Compare every half out with the expected half, in order and at the stated latency. A half
  // sampled by the edge that makes cycle n is due at edge n + Latency, so it is seen here, half
  // a cycle earlier, with cycle at n + Latency - 1.
  always @(negedge clk) begin
    if (checking && rst_n && out_half[HalfWidth-1] === 1'b1) begin
      if (received >= sent) begin
        fail("half out with no half in");
      end else begin
        if (cycle + 1 - sent_cycle[received] != Latency)
          fail($sformatf("half %0d out after %0d cycles, expected %0d", received,
                         cycle + 1 - sent_cycle[received], Latency));
        if (out_half[HalfWidth-2] !== received[0])
          fail($sformatf("half %0d second flag %b", received, out_half[HalfWidth-2]));
        if (out_half[HalfBits-1:0] !== expected_halves[received]) begin
          for (byte_index = 0; byte_index < HalfBits / 8; byte_index = byte_index + 1)
            if (out_half[byte_index*8+:8] !== expected_halves[received][byte_index*8+:8]) break;
          fail($sformatf("half %0d differs from byte %0d of the flit, %h, expected %h", received,
                         128 * received[0] + byte_index, out_half[byte_index*8+:8],
                         expected_halves[received][byte_index*8+:8]));
        end
      end
      received = received + 1;
      if (received % 8 == 0) $display("tb_gate_crc: %0d of %0d halves checked", received, NumHalves);
    end
  end

  // Stop at the cycle limit
  always @(posedge clk) begin
    if (cycle > TimeoutCycles) begin
      $display("tb_gate_crc: ERROR time-out after %0d cycles, %0d of %0d halves out", cycle,
               received, NumHalves);
      $display("FAIL tb_gate_crc");
      $finish;
    end
  end

  integer index;
  integer gap;

  initial begin
    sent = 0;
    received = 0;
    checking = 1'b0;

    // Read the vectors
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("tb_gate_crc: ERROR +vectors= is required");
      $display("FAIL tb_gate_crc");
      $finish;
    end
    input_file = {vectors, "/crc_input.hex"};
    expected_file = {vectors, "/crc_expected.hex"};
    for (index = 0; index < NumHalves; index = index + 1) begin
      input_halves[index] = 'x;
      expected_halves[index] = 'x;
    end
    $readmemh(input_file, input_halves);
    $readmemh(expected_file, expected_halves);
    for (index = 0; index < NumHalves; index = index + 1) begin
      if (^input_halves[index] === 1'bx || ^expected_halves[index] === 1'bx) begin
        $display("tb_gate_crc: ERROR vector %0d missing from %s or %s", index, input_file,
                 expected_file);
        $display("FAIL tb_gate_crc");
        $finish;
      end
    end
    $display("tb_gate_crc: read %0d halves from %s", NumHalves, input_file);

    // Reset from an unknown state, with every register at X
    in_half = '0;
    in_bad  = 1'b0;
    rst_n = 1'b0;
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("tb_gate_crc: reset released at cycle %0d", cycle);
    repeat (4) @(posedge clk);
    if (unknown_total != 0) $display("tb_gate_crc: ERROR control outputs unknown around reset");
    else $display("tb_gate_crc: control outputs known through reset");

    // Send the flits back to back within a flit, with 0 to 2 idle cycles between flits
    for (index = 0; index < NumFlits; index = index + 1) begin
      for (gap = 0; gap < index % 3; gap = gap + 1) begin
        #1 in_half = '0;
        @(posedge clk);
      end
      #1 in_half = {1'b1, 1'b0, input_halves[2*index]};
      sent_cycle[sent] = cycle + 1;
      sent = sent + 1;
      @(posedge clk);
      #1 in_half = {1'b1, 1'b1, input_halves[2*index+1]};
      sent_cycle[sent] = cycle + 1;
      sent = sent + 1;
      @(posedge clk);
    end
    #1 in_half = '0;
    $display("tb_gate_crc: %0d flits sent", NumFlits);

    // Wait for the last half
    while (received < NumHalves) @(posedge clk);
    repeat (4) @(posedge clk);

    // Check that every flit came out
    if (received != NumHalves) fail($sformatf("%0d halves out, expected %0d", received, NumHalves));
    $display("%s: %0d flits checked against CRC-64/XZ", TestName, NumFlits);
    finish_test();
  end

endmodule
