// Block checksum, carry-save half

module lmg_red_ctx_checksum
  import lmg_pkg::*;
(
  input  logic                          clk,
  input  logic [BlockWords-1:0][31:0]   words,
  output logic [31:0]                   sum_q,
  output logic [31:0]                   carry_q
);

  typedef logic [1:0][31:0] pair_t;

  function automatic pair_t add3(input logic [31:0] a, input logic [31:0] b, input logic [31:0] c);
    pair_t pair;
    pair[0] = a ^ b ^ c;
    pair[1] = {((a[30:0] & b[30:0]) | (a[30:0] & c[30:0]) | (b[30:0] & c[30:0])), 1'b0};
    return pair;
  endfunction

  function automatic pair_t add4(input logic [3:0][31:0] v);
    pair_t first;
    first = add3(v[0], v[1], v[2]);
    return add3(first[0], first[1], v[3]);
  endfunction

  logic [15:0][31:0] level1;
  logic [7:0][31:0]  level2;
  logic [3:0][31:0]  level3;
  pair_t             level4;

  // Compress 32 words to two in four 4:2 levels
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      {level1[2*i+1], level1[2*i]} = add4(words[4*i+:4]);
    end
    for (int i = 0; i < 4; i++) begin
      {level2[2*i+1], level2[2*i]} = add4(level1[4*i+:4]);
    end
    for (int i = 0; i < 2; i++) begin
      {level3[2*i+1], level3[2*i]} = add4(level2[4*i+:4]);
    end
    level4 = add4(level3);
  end

  always_ff @(posedge clk) begin
    sum_q   <= level4[0];
    carry_q <= level4[1];
  end

endmodule
