// Gate-level test of one reduction lane

`timescale 1ns / 1ps

module tb_gate_red_lane;

  localparam string TestName = "tb_gate_red_lane";
  localparam int Depth = 5;
  localparam int NumBeats = 64;
  localparam int InjectBeat = 40;

  // Formats and operations
  localparam logic [1:0] FmtFp32 = 2'd0;
  localparam logic [1:0] FmtInt32 = 2'd2;
  localparam logic [1:0] OpSum = 2'd0;

  // Exact FP32 sums 1 + 1 = 2, 1 + 0.5 = 1.5 and 1 + 2 = 3, the first in the low word
  localparam logic [95:0] Fp32A = {32'h3F80_0000, 32'h3F80_0000, 32'h3F80_0000};
  localparam logic [95:0] Fp32B = {32'h4000_0000, 32'h3F00_0000, 32'h3F80_0000};
  localparam logic [95:0] Fp32Sum = {32'h4040_0000, 32'h3FC0_0000, 32'h4000_0000};

  logic        clk;
  logic [ 1:0] fmt;
  logic [ 1:0] op;
  logic [31:0] a;
  logic [31:0] b;
  logic        inject_word;
  logic [ 1:0] inject_half;
  logic [31:0] fp32_result;
  logic [31:0] word_result;
  logic [31:0] bf16_result;
  logic        fp32_check;
  logic        fp32_round;
  logic        word_check;
  logic [ 1:0] bf16_check;
  logic [ 1:0] bf16_round;

  lmg_red_lane dut (
      .clk(clk),
      .fmt(fmt),
      .op(op),
      .a(a),
      .b(b),
      .inject_word(inject_word),
      .inject_half(inject_half),
      .fp32_result(fp32_result),
      .word_result(word_result),
      .bf16_result(bf16_result),
      .fp32_check(fp32_check),
      .fp32_round(fp32_round),
      .word_check(word_check),
      .bf16_check(bf16_check),
      .bf16_round(bf16_round)
  );

  `include "gate_known.svh"

  // Inputs of each beat, by the cycle that samples them
  logic [31:0] beat_a[NumBeats];
  logic [31:0] beat_b[NumBeats];
  logic [ 1:0] beat_fmt[NumBeats];
  integer checked = 0;
  integer injected = 0;
  integer beat;
  integer index;

  // The lane has no reset, so every output must be known once the first known beat has
  // passed all stages. Results are compared for the beat sampled Depth edges earlier.
  always @(negedge clk) begin
    if (cycle >= Depth && cycle < NumBeats + Depth) begin
      beat = cycle - Depth;
      check_known(0, "fp32_check", $isunknown(fp32_check), cycle);
      check_known(1, "fp32_round", $isunknown(fp32_round), cycle);
      check_known(2, "word_check", $isunknown(word_check), cycle);
      check_known(3, "bf16_check", $isunknown(bf16_check), cycle);
      check_known(4, "bf16_round", $isunknown(bf16_round), cycle);
      check_known(5, "word_result", $isunknown(word_result), cycle);
      check_known(6, "fp32_result", $isunknown(fp32_result), cycle);
      check_known(7, "bf16_result", $isunknown(bf16_result), cycle);
      if (beat == InjectBeat) begin
        if (word_check === 1'b1 && fp32_check === 1'b1) injected = injected + 1;
        else fail("injected residue error not flagged");
      end else if (word_check !== 1'b0 || fp32_check !== 1'b0 || bf16_check !== 2'b00) begin
        fail($sformatf("beat %0d flagged a residue error", beat));
      end
      if (beat_fmt[beat] == FmtInt32 && beat != InjectBeat &&
          word_result !== beat_a[beat] + beat_b[beat])
        fail($sformatf("beat %0d sum %h, expected %h", beat, word_result,
                       beat_a[beat] + beat_b[beat]));
      if (beat_fmt[beat] == FmtFp32 && fp32_result !== Fp32Sum[32*(beat%3)+:32])
        fail($sformatf("beat %0d FP32 sum %h, expected %h", beat, fp32_result,
                       Fp32Sum[32*(beat%3)+:32]));
      checked = checked + 1;
    end
  end

  initial begin
    // Integer sums of random words, with every fourth beat an FP32 sum
    for (index = 0; index < NumBeats; index = index + 1) begin
      beat_fmt[index] = index % 4 == 0 ? FmtFp32 : FmtInt32;
      beat_a[index] = index % 4 == 0 ? Fp32A[32*(index%3)+:32] : $urandom;
      beat_b[index] = index % 4 == 0 ? Fp32B[32*(index%3)+:32] : $urandom;
    end

    // Drive one beat a cycle from the start, with every register at X
    op = OpSum;
    inject_half = 2'b00;
    for (index = 0; index < NumBeats; index = index + 1) begin
      fmt = beat_fmt[index];
      a = beat_a[index];
      b = beat_b[index];
      inject_word = index == InjectBeat;
      @(posedge clk);
      #1;
    end

    // Let the last beats leave the pipeline
    inject_word = 1'b0;
    repeat (Depth) begin
      @(posedge clk);
      #1;
    end

    // Check that every beat was compared and the injected error arose
    if (injected != 1) fail("injected residue error not seen");
    if (checked != NumBeats) fail($sformatf("%0d of %0d beats compared", checked, NumBeats));
    $display("%s: %0d beats checked", TestName, checked);
    finish_test();
  end

endmodule
