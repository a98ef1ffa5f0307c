// GF(2^128) multiplier, partial products then reduction

module lmg_sec_ghash_mul
  import lmg_sec_pkg::*;
(
  input  logic           clk,
  input  logic           enable,
  input  lmg_sec_block_t a,
  input  lmg_sec_block_t b,
  output lmg_sec_block_t product
);

  logic [NumSlices-1:0][PartialBits-1:0] partial_q;
  logic [ProductBits-1:0] wide;

  // Stage 1: one carry-less product per 32-bit slice of a
  always_ff @(posedge clk) begin
    if (enable) begin
      for (int j = 0; j < NumSlices; j++) begin
        partial_q[j] <= gf_slice_mul(a[SliceBits*j+:SliceBits], b);
      end
    end
  end

  // Stage 2: align the slices and reduce
  always_comb begin
    wide = '0;
    for (int j = 0; j < NumSlices; j++) begin
      wide = wide ^ (ProductBits'(partial_q[j]) << (SliceBits * j));
    end
  end

  assign product = gf_reduce(wide);

endmodule
