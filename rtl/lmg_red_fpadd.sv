// Residue-checked floating-point adder

module lmg_red_fpadd #(
    parameter  int unsigned ExpBits = 8,
    parameter  int unsigned ManBits = 23,
    localparam int unsigned Width   = 1 + ExpBits + ManBits
) (
    input  logic             clk,
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    input  logic             inject,
    output logic [Width-1:0] result,
    output logic             check_error,
    output logic             round_error
);

  localparam int unsigned SigBits = ManBits + 1;
  localparam int unsigned AlignBits = SigBits + 3;
  localparam int unsigned SumBits = AlignBits + 1;
  localparam int unsigned ShiftBits = $clog2(AlignBits + 1);
  localparam int unsigned MaxShift = (1 << ShiftBits) - 1;
  localparam int unsigned WindowBits = SigBits + MaxShift;
  localparam int unsigned PackBits = ExpBits + ManBits;
  localparam logic [ExpBits-1:0] ExpMax = '1;
  localparam logic [Width-1:0] CanonicalNan = {1'b0, ExpMax, 1'b1, (ManBits - 1)'(0)};

  typedef logic [ExpBits-1:0] exp_t;
  typedef logic [SigBits-1:0] sig_t;
  typedef logic [ShiftBits-1:0] shift_t;

  // Special-case summary carried down the pipe
  typedef struct packed {
    logic nan;
    logic infinite;
    logic infinite_sign;
    logic zero_sign;
  } special_t;

  // Stage 1: unpack and compare
  logic     sign_a;
  logic     sign_b;
  exp_t     exp_a;
  exp_t     exp_b;
  exp_t     eff_exp_a;
  exp_t     eff_exp_b;
  sig_t     sig_a;
  sig_t     sig_b;
  logic     nan_a;
  logic     nan_b;
  logic     inf_a;
  logic     inf_b;
  logic     a_larger;
  exp_t     diff_ab;
  exp_t     diff_ba;
  exp_t     diff;
  special_t special_1;

  assign sign_a = a[Width-1];
  assign sign_b = b[Width-1];
  assign exp_a = a[PackBits-1-:ExpBits];
  assign exp_b = b[PackBits-1-:ExpBits];
  assign sig_a = {exp_a != '0, a[ManBits-1:0]};
  assign sig_b = {exp_b != '0, b[ManBits-1:0]};
  assign eff_exp_a = (exp_a == '0) ? exp_t'(1) : exp_a;
  assign eff_exp_b = (exp_b == '0) ? exp_t'(1) : exp_b;
  assign nan_a = (exp_a == ExpMax) && (a[ManBits-1:0] != '0);
  assign nan_b = (exp_b == ExpMax) && (b[ManBits-1:0] != '0);
  assign inf_a = (exp_a == ExpMax) && (a[ManBits-1:0] == '0);
  assign inf_b = (exp_b == ExpMax) && (b[ManBits-1:0] == '0);

  // Compute both exponent differences beside the magnitude compare
  assign a_larger = a[PackBits-1:0] >= b[PackBits-1:0];
  assign diff_ab = eff_exp_a - eff_exp_b;
  assign diff_ba = eff_exp_b - eff_exp_a;
  assign diff = a_larger ? diff_ab : diff_ba;

  assign special_1.nan = nan_a || nan_b || (inf_a && inf_b && (sign_a != sign_b));
  assign special_1.infinite = inf_a || inf_b;
  assign special_1.infinite_sign = inf_a ? sign_a : sign_b;
  assign special_1.zero_sign = sign_a && sign_b;

  sig_t     sig_big_q1;
  sig_t     sig_small_q1;
  exp_t     exp_big_q1;
  shift_t   shift_q1;
  logic     sign_q1;
  logic     subtract_q1;
  special_t special_q1;
  logic     inject_q1;

  always_ff @(posedge clk) begin
    sig_big_q1   <= a_larger ? sig_a : sig_b;
    sig_small_q1 <= a_larger ? sig_b : sig_a;
    exp_big_q1   <= a_larger ? eff_exp_a : eff_exp_b;
    shift_q1     <= (diff > exp_t'(MaxShift)) ? shift_t'(MaxShift) : shift_t'(diff);
    sign_q1      <= a_larger ? sign_a : sign_b;
    subtract_q1  <= sign_a != sign_b;
    special_q1   <= special_1;
    inject_q1    <= inject;
  end

  // Stage 2: align
  // The shift runs in a window wide enough that no bit falls off, so the window parity
  // must equal the parity of the unshifted significand for every shift amount.
  logic [WindowBits-1:0] window;
  logic [ AlignBits-1:0] aligned;
  logic                  parity_error;

  assign window = {sig_small_q1, MaxShift'(0)} >> shift_q1;
  assign aligned = {
    window[WindowBits-1-:SigBits], window[MaxShift-1], window[MaxShift-2], |window[MaxShift-3:0]
  };
  assign parity_error = (^window) != (^sig_small_q1);

  sig_t                     sig_big_q2;
  logic     [AlignBits-1:0] aligned_q2;
  exp_t                     exp_big_q2;
  logic                     sign_q2;
  logic                     subtract_q2;
  special_t                 special_q2;
  logic                     inject_q2;
  logic                     error_q2;

  always_ff @(posedge clk) begin
    sig_big_q2  <= sig_big_q1;
    aligned_q2  <= aligned;
    exp_big_q2  <= exp_big_q1;
    sign_q2     <= sign_q1;
    subtract_q2 <= subtract_q1;
    special_q2  <= special_q1;
    inject_q2   <= inject_q1;
    error_q2    <= parity_error;
  end

  // Stage 3: significand add
  logic [SumBits-1:0] addend_a;
  logic [SumBits-1:0] addend_b;
  logic [  SumBits:0] sum_full;
  logic [        1:0] residue_a;
  logic [        1:0] residue_b;
  logic [        3:0] residue_total;
  logic [        1:0] sum_predict;

  assign addend_a = {1'b0, sig_big_q2, 3'b000};
  assign addend_b = {1'b0, aligned_q2} ^ {SumBits{subtract_q2}};
  assign sum_full = {1'b0, addend_a} + {1'b0, addend_b} + (SumBits + 1)'(subtract_q2);

  // Predict the sum residue from the operands alone
  lmg_residue3 #(
      .Width(SumBits)
  ) u_residue_a (
      .value  (addend_a),
      .residue(residue_a)
  );

  lmg_residue3 #(
      .Width(SumBits)
  ) u_residue_b (
      .value  (addend_b),
      .residue(residue_b)
  );

  assign residue_total = 4'(residue_a) + 4'(residue_b) + 4'(subtract_q2) + 4'(inject_q2);

  lmg_residue3 #(
      .Width(4)
  ) u_residue_predict (
      .value  (residue_total),
      .residue(sum_predict)
  );

  logic     [SumBits:0] sum_q3;
  logic     [      1:0] sum_predict_q3;
  exp_t                 exp_big_q3;
  logic                 sign_q3;
  special_t             special_q3;
  logic                 error_q3;

  always_ff @(posedge clk) begin
    sum_q3         <= sum_full;
    sum_predict_q3 <= sum_predict;
    exp_big_q3     <= exp_big_q2;
    sign_q3        <= sign_q2;
    special_q3     <= special_q2;
    error_q3       <= error_q2;
  end

  // Stage 4: check sum, normalize
  logic   [          1:0] sum_residue;
  logic                   sum_error;
  logic   [  SumBits-1:0] sum;
  logic                   carry;
  logic   [AlignBits-1:0] floor_mask;
  logic   [AlignBits-1:0] lead_input;
  shift_t                 lead;
  logic   [AlignBits-1:0] normalized;
  logic   [    ExpBits:0] exp_norm;
  logic                   hidden;
  logic                   overflow;
  logic                   round_up;
  logic   [ PackBits-1:0] packed_value;

  lmg_residue3 #(
      .Width(SumBits + 1)
  ) u_residue_sum (
      .value  (sum_q3),
      .residue(sum_residue)
  );

  assign sum_error = sum_residue != sum_predict_q3;
  assign sum = sum_q3[SumBits-1:0];
  assign carry = sum[SumBits-1];

  // Mark the bit that lands on the hidden position at exponent 1, so the count stops there
  // and a result below the normal range comes out subnormal.
  always_comb begin
    floor_mask = '0;
    for (int unsigned i = 1; i <= AlignBits; i++) begin
      if (exp_big_q3 == exp_t'(i)) begin
        floor_mask[AlignBits-i] = 1'b1;
      end
    end
  end

  assign lead_input = sum[AlignBits-1:0] | floor_mask;

  // Count leading zeros
  always_comb begin
    lead = '0;
    for (int unsigned i = 0; i < AlignBits; i++) begin
      if (lead_input[i]) begin
        lead = shift_t'(AlignBits - 1 - i);
      end
    end
  end

  assign normalized = carry ? {sum[SumBits-1:2], sum[1] | sum[0]} : sum[AlignBits-1:0] << lead;
  assign exp_norm = carry ? {1'b0, exp_big_q3} + 1'b1 : {1'b0, exp_big_q3} - (ExpBits + 1)'(lead);
  assign hidden = normalized[AlignBits-1];
  assign overflow = hidden && (exp_norm >= {1'b0, ExpMax});
  assign round_up = normalized[2] && (normalized[3] || normalized[1] || normalized[0]);
  assign packed_value = {hidden ? exp_norm[ExpBits-1:0] : exp_t'(0), normalized[AlignBits-2:3]};

  logic     [PackBits-1:0] packed_q4;
  logic                    round_up_q4;
  logic                    sign_q4;
  logic                    zero_q4;
  logic                    overflow_q4;
  special_t                special_q4;
  logic                    error_q4;

  always_ff @(posedge clk) begin
    packed_q4   <= packed_value;
    round_up_q4 <= round_up;
    sign_q4     <= sign_q3;
    zero_q4     <= sum == '0;
    overflow_q4 <= overflow;
    special_q4  <= special_q3;
    error_q4    <= error_q3 || sum_error;
  end

  // Stage 5: round and pack
  // Rounding adds into the packed exponent and fraction, so a carry out of the fraction
  // moves the exponent up and the largest finite value rounds to infinity.
  logic [PackBits:0] rounded;
  logic [       1:0] packed_residue;
  logic [       2:0] round_total;
  logic [       1:0] round_predict;
  logic              forced;
  logic              sign_out;
  logic [ Width-1:0] result_d;

  assign rounded = {1'b0, packed_q4} + (PackBits + 1)'(round_up_q4);

  lmg_residue3 #(
      .Width(PackBits)
  ) u_residue_packed (
      .value  (packed_q4),
      .residue(packed_residue)
  );

  assign round_total = 3'(packed_residue) + 3'(round_up_q4);

  lmg_residue3 #(
      .Width(3)
  ) u_residue_round_predict (
      .value  (round_total),
      .residue(round_predict)
  );

  assign forced   = special_q4.nan || special_q4.infinite || overflow_q4;
  assign sign_out = zero_q4 ? special_q4.zero_sign : sign_q4;

  always_comb begin
    if (special_q4.nan) begin
      result_d = CanonicalNan;
    end else if (special_q4.infinite) begin
      result_d = {special_q4.infinite_sign, ExpMax, ManBits'(0)};
    end else if (overflow_q4) begin
      result_d = {sign_q4, ExpMax, ManBits'(0)};
    end else begin
      result_d = {sign_out, rounded[PackBits-1:0]};
    end
  end

  logic       rounded_carry_q5;
  logic [1:0] round_predict_q5;
  logic       forced_q5;
  logic       error_q5;

  always_ff @(posedge clk) begin
    result           <= result_d;
    rounded_carry_q5 <= rounded[PackBits];
    round_predict_q5 <= round_predict;
    forced_q5        <= forced;
    error_q5         <= error_q4;
  end

  assign check_error = error_q5;

  // Check the rounding increment after the output register
  logic [1:0] rounded_residue;

  lmg_residue3 #(
      .Width(PackBits + 1)
  ) u_residue_rounded (
      .value  ({rounded_carry_q5, result[PackBits-1:0]}),
      .residue(rounded_residue)
  );

  assign round_error = !forced_q5 && (rounded_residue != round_predict_q5);

endmodule
