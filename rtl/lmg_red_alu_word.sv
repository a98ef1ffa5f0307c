// Integer sum and min/max word lane

module lmg_red_alu_word
  import lmg_pkg::*;
#(
    parameter int unsigned Depth = 5
) (
    input  logic            clk,
    input  lmg_fmt_e        fmt,
    input  lmg_op_e         op,
    input  logic     [31:0] a,
    input  logic     [31:0] b,
    input  logic            inject,
    output logic     [31:0] result,
    output logic            check_error
);

  localparam int unsigned WordBits = 32;
  localparam int unsigned HalfWidth = 16;
  localparam logic [WordBits-1:0] Fp32Nan = 32'h7FC0_0000;
  localparam logic [HalfWidth-1:0] Bf16Nan = 16'h7FC0;

  // Map each format to an unsigned order key, so one subtract compares every format
  function automatic logic [WordBits-1:0] order_key(input logic [WordBits-1:0] value,
                                                    input lmg_fmt_e format);
    logic [WordBits-1:0] key;
    case (format)
      FmtFp32: key = value[31] ? ~value : {1'b1, value[30:0]};
      FmtBf16: begin
        key[31:16] = value[31] ? ~value[31:16] : {1'b1, value[30:16]};
        key[15:0]  = value[15] ? ~value[15:0] : {1'b1, value[14:0]};
      end
      default: key = {~value[31], value[30:0]};
    endcase
    return key;
  endfunction

  function automatic logic fp32_nan(input logic [WordBits-2:0] magnitude);
    return (magnitude[30:23] == '1) && (magnitude[22:0] != '0);
  endfunction

  function automatic logic bf16_nan(input logic [HalfWidth-2:0] magnitude);
    return (magnitude[14:7] == '1) && (magnitude[6:0] != '0);
  endfunction

  // Stage 1: shared add or compare
  logic                compare;
  logic                split;
  logic [WordBits-1:0] operand_a;
  logic [WordBits-1:0] operand_b;
  logic [ HalfWidth:0] low;
  logic                carry_mid;
  logic [ HalfWidth:0] high;
  logic [ HalfWidth:0] high_carry_clear;
  logic [ HalfWidth:0] high_carry_set;
  logic [HalfWidth+1:0] high_carry_sum;

  assign compare = op != OpSum;
  assign split = compare && (fmt == FmtBf16);
  assign operand_a = compare ? order_key(a, fmt) : a;
  assign operand_b = compare ? ~order_key(b, fmt) : b;
  assign low = {1'b0, operand_a[15:0]} + {1'b0, operand_b[15:0]} + (HalfWidth + 1)'(compare);
  assign carry_mid = split ? 1'b1 : low[HalfWidth];

  // Form the high half for both carries and select late, because a carry rippled from the
  // low adder missed the clock in a 32-lane stage. The set carry enters as a low bit of one
  // adder, so that synthesis does not chain an incrementer behind the clear sum.
  assign high_carry_clear = {1'b0, operand_a[31:16]} + {1'b0, operand_b[31:16]};
  assign high_carry_sum = {1'b0, operand_a[31:16], 1'b1} + {1'b0, operand_b[31:16], 1'b1};
  assign high_carry_set = high_carry_sum[HalfWidth+1:1];
  assign high = carry_mid ? high_carry_set : high_carry_clear;

  logic unused_carry_bit;
  assign unused_carry_bit = high_carry_sum[0];

  // Predict both half residues from the operands
  logic [1:0] residue_a_low;
  logic [1:0] residue_b_low;
  logic [1:0] residue_a_high;
  logic [1:0] residue_b_high;
  logic [3:0] low_total;
  logic [2:0] high_total;
  logic [1:0] low_predict;
  logic [1:0] high_partial;

  lmg_residue3 #(
      .Width(HalfWidth)
  ) u_residue_a_low (
      .value  (operand_a[15:0]),
      .residue(residue_a_low)
  );

  lmg_residue3 #(
      .Width(HalfWidth)
  ) u_residue_b_low (
      .value  (operand_b[15:0]),
      .residue(residue_b_low)
  );

  lmg_residue3 #(
      .Width(HalfWidth)
  ) u_residue_a_high (
      .value  (operand_a[31:16]),
      .residue(residue_a_high)
  );

  lmg_residue3 #(
      .Width(HalfWidth)
  ) u_residue_b_high (
      .value  (operand_b[31:16]),
      .residue(residue_b_high)
  );

  assign low_total  = 4'(residue_a_low) + 4'(residue_b_low) + 4'(compare) + 4'(inject);
  assign high_total = 3'(residue_a_high) + 3'(residue_b_high);

  lmg_residue3 #(
      .Width(4)
  ) u_residue_low_predict (
      .value  (low_total),
      .residue(low_predict)
  );

  lmg_residue3 #(
      .Width(3)
  ) u_residue_high_partial (
      .value  (high_total),
      .residue(high_partial)
  );

  logic     [ HalfWidth:0] low_q1;
  logic     [ HalfWidth:0] high_q1;
  logic                    carry_mid_q1;
  logic     [         1:0] low_predict_q1;
  logic     [         1:0] high_partial_q1;
  logic     [WordBits-1:0] a_q1;
  logic     [WordBits-1:0] b_q1;
  lmg_fmt_e                fmt_q1;
  lmg_op_e                 op_q1;

  always_ff @(posedge clk) begin
    low_q1          <= low;
    high_q1         <= high;
    carry_mid_q1    <= carry_mid;
    low_predict_q1  <= low_predict;
    high_partial_q1 <= high_partial;
    a_q1            <= a;
    b_q1            <= b;
    fmt_q1          <= fmt;
    op_q1           <= op;
  end

  // Stage 2: check halves
  // The high half takes the carry that was really used, so a wrong low carry shows up in
  // the low check and never hides in the high one.
  logic [2:0] high_total_q1;
  logic [1:0] high_predict;
  logic [1:0] low_residue;
  logic [1:0] high_residue;
  logic       add_error;

  assign high_total_q1 = 3'(high_partial_q1) + 3'(carry_mid_q1);

  lmg_residue3 #(
      .Width(3)
  ) u_residue_high_predict (
      .value  (high_total_q1),
      .residue(high_predict)
  );

  lmg_residue3 #(
      .Width(HalfWidth + 1)
  ) u_residue_low (
      .value  (low_q1),
      .residue(low_residue)
  );

  lmg_residue3 #(
      .Width(HalfWidth + 1)
  ) u_residue_high (
      .value  (high_q1),
      .residue(high_residue)
  );

  assign add_error = (low_residue != low_predict_q1) || (high_residue != high_predict);

  // Select the minimum or maximum from the borrow, a below b when the carry is clear
  logic                take_b;
  logic                take_b_low;
  logic [WordBits-1:0] result_d;

  assign take_b = (op_q1 == OpMin) ? high_q1[HalfWidth] : !high_q1[HalfWidth];
  assign take_b_low = (op_q1 == OpMin) ? low_q1[HalfWidth] : !low_q1[HalfWidth];

  always_comb begin
    if (op_q1 == OpSum) begin
      result_d = {high_q1[HalfWidth-1:0], low_q1[HalfWidth-1:0]};
    end else if (fmt_q1 == FmtBf16) begin
      if (bf16_nan(a_q1[30:16]) || bf16_nan(b_q1[30:16])) begin
        result_d[31:16] = Bf16Nan;
      end else begin
        result_d[31:16] = take_b ? b_q1[31:16] : a_q1[31:16];
      end
      if (bf16_nan(a_q1[14:0]) || bf16_nan(b_q1[14:0])) begin
        result_d[15:0] = Bf16Nan;
      end else begin
        result_d[15:0] = take_b_low ? b_q1[15:0] : a_q1[15:0];
      end
    end else if ((fmt_q1 == FmtFp32) && (fp32_nan(a_q1[30:0]) || fp32_nan(b_q1[30:0]))) begin
      result_d = Fp32Nan;
    end else begin
      result_d = take_b ? b_q1 : a_q1;
    end
  end

  // Stages 3 and on: delay to the adder depth
  logic [Depth-2:0][WordBits-1:0] result_pipe;
  logic [Depth-2:0]               error_pipe;

  always_ff @(posedge clk) begin
    result_pipe[0] <= result_d;
    error_pipe[0]  <= add_error;
    for (int unsigned i = 1; i < Depth - 1; i++) begin
      result_pipe[i] <= result_pipe[i-1];
      error_pipe[i]  <= error_pipe[i-1];
    end
  end

  assign result = result_pipe[Depth-2];
  assign check_error = error_pipe[Depth-2];

endmodule
