// Lamongan-LL security definitions

package lmg_sec_pkg;
  import lmg_pkg::*;

  // AES-256 and GCM shape
  localparam int unsigned AesBits = 128;
  localparam int unsigned AesRounds = 14;
  localparam int unsigned KeyBits = 256;
  localparam int unsigned KeyWords = 8;
  localparam int unsigned SaltBits = 32;
  localparam int unsigned ExtSeqBits = 64;
  localparam int unsigned WrapBits = ExtSeqBits - SeqBits;
  localparam int unsigned DataSlots = NumSlots - 1;
  localparam int unsigned StreamBlocks = DataSlots + 1;
  localparam int unsigned AesLanes = 8;
  localparam int unsigned HashBlocks = 16;
  localparam int unsigned HashLanes = 8;
  localparam int unsigned SliceBits = 32;
  localparam int unsigned NumSlices = AesBits / SliceBits;
  localparam int unsigned PartialBits = SliceBits + AesBits - 1;
  localparam int unsigned ProductBits = 2 * AesBits - 1;
  localparam int unsigned EpochBits = 4;
  localparam int unsigned NumKeySlots = 4;

  // Length block: 152 AAD bits and 1664 ciphertext bits, big-endian
  localparam logic [AesBits-1:0] LengthBlock = {
    8'h80, 8'h06, 48'h0, 8'h98, 56'h0
  };

  typedef logic [AesBits-1:0] lmg_sec_block_t;
  typedef logic [AesRounds:0][AesBits-1:0] lmg_sec_round_keys_t;
  typedef logic [HashBlocks-1:0][AesBits-1:0] lmg_sec_powers_t;
  typedef logic [StreamBlocks-1:0][AesBits-1:0] lmg_sec_stream_t;

  // Keystream request; the epoch marks requests made before a flush
  typedef struct packed {
    logic [ExtSeqBits-1:0] ext;
    logic                  slot;
    logic [EpochBits-1:0]  epoch;
  } lmg_sec_req_t;

  // GF(2^8) product modulo x^8 + x^4 + x^3 + x + 1
  function automatic logic [7:0] gf8_mul(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] product;
    logic [7:0] shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product = product ^ shifted;
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? 8'h1B : 8'h00);
    end
    return product;
  endfunction

  // S-box from the field inverse (x^254) and the affine map
  function automatic logic [255:0][7:0] sbox_table();
    logic [255:0][7:0] table_out;
    logic [7:0] square;
    logic [7:0] inverse;
    logic [7:0] affine;
    for (int x = 0; x < 256; x++) begin
      square  = 8'(x);
      inverse = 8'h01;
      for (int k = 1; k < 8; k++) begin
        square  = gf8_mul(square, square);
        inverse = gf8_mul(inverse, square);
      end
      for (int i = 0; i < 8; i++) begin
        affine[i] = inverse[i] ^ inverse[(i+4)%8] ^ inverse[(i+5)%8] ^ inverse[(i+6)%8]
                  ^ inverse[(i+7)%8];
      end
      table_out[x] = affine ^ 8'h63;
    end
    return table_out;
  endfunction

  // S-box contents shared by every instance
  localparam logic [255:0][7:0] SboxTable = sbox_table();

  // Swap between byte order (byte 0 in bits 7:0) and GHASH order (bit i holds x^i)
  function automatic lmg_sec_block_t gf_order(input lmg_sec_block_t block);
    lmg_sec_block_t swapped;
    for (int i = 0; i < AesBits; i++) begin
      swapped[i] = block[8*(i/8)+7-(i%8)];
    end
    return swapped;
  endfunction

  // Carry-less product of one 32-bit slice and a block
  function automatic logic [PartialBits-1:0] gf_slice_mul(input logic [SliceBits-1:0] a,
                                                          input lmg_sec_block_t b);
    logic [PartialBits-1:0] product;
    product = '0;
    for (int i = 0; i < SliceBits; i++) begin
      if (a[i]) product = product ^ (PartialBits'(b) << i);
    end
    return product;
  endfunction

  // Reduce modulo x^128 + x^7 + x^2 + x + 1
  function automatic lmg_sec_block_t gf_reduce(input logic [ProductBits-1:0] product);
    logic [AesBits+6:0] folded;
    logic [6:0] top;
    lmg_sec_block_t result;
    folded = (AesBits+7)'(product[ProductBits-1:AesBits]);
    folded = folded ^ (folded << 1) ^ (folded << 2) ^ (folded << 7);
    top = folded[AesBits+6:AesBits];
    result = product[AesBits-1:0] ^ folded[AesBits-1:0];
    result = result ^ AesBits'({top, 7'b0}) ^ AesBits'({top, 2'b0}) ^ AesBits'({top, 1'b0})
           ^ AesBits'(top);
    return result;
  endfunction

  // Counter block: salt, extended sequence and 32-bit counter, all big-endian
  function automatic lmg_sec_block_t counter_block(input logic [SaltBits-1:0] salt,
                                                   input logic [ExtSeqBits-1:0] ext,
                                                   input logic [31:0] counter);
    lmg_sec_block_t block;
    for (int j = 0; j < 4; j++) block[8*j+:8] = salt[8*(3-j)+:8];
    for (int j = 0; j < 8; j++) block[8*(4+j)+:8] = ext[8*(7-j)+:8];
    for (int j = 0; j < 4; j++) block[8*(12+j)+:8] = counter[8*(3-j)+:8];
    return block;
  endfunction

  // First AAD block: extended sequence, key slot, descriptor bytes 6 to 12
  // Each AAD block takes its own part of the descriptor bytes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lmg_sec_block_t aad_first(input logic [ExtSeqBits-1:0] ext,
                                               input logic slot,
                                               input logic [DescBytes*8-1:0] desc);
    lmg_sec_block_t block;
    for (int j = 0; j < 8; j++) block[8*j+:8] = ext[8*(7-j)+:8];
    block[71:64] = {7'b0, slot};
    block[127:72] = desc[55:0];
    return block;
  endfunction

  // Second AAD block: descriptor bytes 13 to 15, zero padded
  function automatic lmg_sec_block_t aad_second(input logic [DescBytes*8-1:0] desc);
    return AesBits'(desc[79:56]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bit offset of a slot in the flit
  function automatic int unsigned flit_slot_bit(input int unsigned slot);
    return 8 * ((slot < SlotsPerHalf) ? Slot0Offset + slot * GranuleBytes
                                      : Slot7Offset + (slot - SlotsPerHalf) * GranuleBytes);
  endfunction

  // Rebuild an extended sequence from a sequence and a reference point before it
  function automatic logic [ExtSeqBits-1:0] ext_forward(input logic [SeqBits-1:0] seq,
                                                        input logic [SeqBits-1:0] base,
                                                        input logic [WrapBits-1:0] wrap);
    return {wrap + WrapBits'(seq < base), seq};
  endfunction

endpackage
