// AES round

module lmg_sec_aes_round
  import lmg_sec_pkg::*;
(
  input  lmg_sec_block_t state_in,
  input  lmg_sec_block_t round_key,
  input  logic           last,
  output lmg_sec_block_t state_out
);

  logic [15:0][7:0] substituted;
  logic [15:0][7:0] shifted;
  logic [15:0][7:0] mixed;

  // Substitute bytes
  for (genvar i = 0; i < 16; i++) begin : g_sbox
    lmg_sec_sbox u_sbox (
      .in_byte (state_in[8*i+:8]),
      .out_byte(substituted[i])
    );
  end

  // Shift rows, byte r + 4c takes row r of column c + r
  always_comb begin
    for (int c = 0; c < 4; c++) begin
      for (int r = 0; r < 4; r++) begin
        shifted[r+4*c] = substituted[r+4*((c+r)%4)];
      end
    end
  end

  // Mix columns
  always_comb begin
    for (int c = 0; c < 4; c++) begin
      for (int r = 0; r < 4; r++) begin
        mixed[r+4*c] = gf8_mul(shifted[r+4*c], 8'h02) ^ gf8_mul(shifted[(r+1)%4+4*c], 8'h03)
                     ^ shifted[(r+2)%4+4*c] ^ shifted[(r+3)%4+4*c];
      end
    end
  end

  assign state_out = (last ? shifted : mixed) ^ round_key;

endmodule
