// AES S-box

module lmg_sec_sbox
  import lmg_sec_pkg::*;
(
  input  logic [7:0] in_byte,
  output logic [7:0] out_byte
);

  localparam logic [255:0][7:0] Table = sbox_table();

  assign out_byte = Table[in_byte];

endmodule
