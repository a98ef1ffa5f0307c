// GHASH of one flit over two passes of eight multipliers

module lmg_sec_ghash
  import lmg_pkg::*;
  import lmg_sec_pkg::*;
(
  input  logic                                clk,
  input  logic                                first,
  input  logic                                second,
  input  lmg_sec_block_t  [HashLanes-1:0]     blocks,
  input  lmg_sec_powers_t                     powers,
  output lmg_sec_block_t                      hash
);

  lmg_sec_block_t [HashLanes-1:0] power_sel;
  lmg_sec_block_t [HashLanes-1:0] product;
  lmg_sec_block_t                 product_sum;
  lmg_sec_block_t                 first_sum_q;

  // First pass: AAD block 2 and ciphertext blocks 0 to 6 (H^15 to H^8).
  // Second pass: AAD block 1, ciphertext blocks 7 to 12 and the length block (H^16, H^7 to H^1).
  always_comb begin
    for (int l = 0; l < HashLanes; l++) begin
      if (second) begin
        power_sel[l] = (l == 0) ? powers[HashBlocks-1] : powers[HashLanes-1-l];
      end else begin
        power_sel[l] = powers[HashBlocks-2-l];
      end
    end
  end

  for (genvar l = 0; l < HashLanes; l++) begin : g_mul
    lmg_sec_ghash_mul u_mul (
      .clk    (clk),
      .enable (first || second),
      .a      (blocks[l]),
      .b      (power_sel[l]),
      .product(product[l])
    );
  end

  always_comb begin
    product_sum = '0;
    for (int l = 0; l < HashLanes; l++) product_sum = product_sum ^ product[l];
  end

  // Keep the first pass while the second one multiplies
  always_ff @(posedge clk) begin
    if (second) first_sum_q <= product_sum;
  end

  assign hash = first_sum_q ^ product_sum;

endmodule
