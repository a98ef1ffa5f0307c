// Receive GHASH beside the CRC check

module lmg_sec_rx_hash
  import lmg_pkg::*;
  import lmg_sec_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  lmg_half_t                            in_half,
  input  lmg_rx_flit_t                         flit_in,
  output lmg_rx_flit_t                         flit_out,
  input  logic            [ExtSeqBits-1:0]     release_ext,
  input  logic            [1:0]                slot_valid,
  input  lmg_sec_powers_t [1:0]                powers,
  output logic                                 reject,
  output logic            [1:0]                busy_slots
);

  // Second-half byte offset of slot 7, and the CRC check depth after the second half
  localparam int unsigned HighOffset = Slot7Offset - HalfBytes;
  localparam int unsigned CheckDepth = 3;

  typedef struct packed {
    logic                   data;
    logic                   slot;
    logic                   slot_ok;
    logic [ExtSeqBits-1:0]  ext;
    logic [DescBytes*8-1:0] desc;
  } first_t;

  typedef struct packed {
    logic valid;
    logic slot;
  } track_t;

  // Only the sequence and key-slot bits of the first header are used here
  /* verilator lint_off UNUSEDSIGNAL */
  lmg_header_t                    in_header;
  lmg_header_t                    out_header;
  logic           [SeqBits-1:0]   in_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [ExtSeqBits-1:0] in_ext;
  logic           [DescBytes*8-1:0] in_desc;
  logic                           start;
  logic                           finish;
  logic                           have_first_q;
  first_t                         first_q;
  logic                           hash_valid_q;
  lmg_sec_block_t [HashLanes-1:0] hash_blocks;
  lmg_sec_block_t                 hash;
  lmg_sec_block_t                 fold_q;
  logic                           fold_slot_q;
  logic                           fold_ok_q;
  track_t         [CheckDepth-1:0] track_q;
  logic                           out_data;

  // Extended sequence from the release point, forward or behind it
  assign in_header = lmg_header_t'(in_half.data[HeaderBytes*8-1:0]);
  assign in_desc   = in_half.data[DescOffset*8+:DescBytes*8];
  assign in_offset = in_header.seq - release_ext[SeqBits-1:0];
  assign in_ext    = in_offset[SeqBits-1]
                   ? {release_ext[ExtSeqBits-1:SeqBits] - WrapBits'(in_header.seq
                                                                     > release_ext[SeqBits-1:0]),
                      in_header.seq}
                   : ext_forward(in_header.seq, release_ext[SeqBits-1:0],
                                 release_ext[ExtSeqBits-1:SeqBits]);

  // First pass on the first half, second pass on the second half
  assign start  = in_half.valid && !in_half.second;
  assign finish = in_half.valid && in_half.second && have_first_q;

  always_comb begin
    if (start) begin
      hash_blocks[0] = gf_order(aad_second(in_desc));
      for (int l = 1; l < HashLanes; l++) begin
        hash_blocks[l] = gf_order(in_half.data[(Slot0Offset+(l-1)*GranuleBytes)*8+:AesBits]);
      end
    end else begin
      hash_blocks[0] = gf_order(aad_first(first_q.ext, first_q.slot, first_q.desc));
      for (int l = 1; l < HashLanes - 1; l++) begin
        hash_blocks[l] = gf_order(in_half.data[(HighOffset+(l-1)*GranuleBytes)*8+:AesBits]);
      end
      hash_blocks[HashLanes-1] = gf_order(LengthBlock);
    end
  end

  lmg_sec_ghash u_ghash (
    .clk   (clk),
    .first (start),
    .second(finish),
    .blocks(hash_blocks),
    .powers(powers[start ? in_header.key_slot : first_q.slot]),
    .hash  (hash)
  );

  // Keep the first half's AAD fields for the second pass. Like the CRC check, this stage is not
  // cleared by a re-initialization, so the two stay aligned.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_first_q <= 1'b0;
      hash_valid_q <= 1'b0;
      track_q      <= '0;
    end else begin
      if (in_half.valid) have_first_q <= !in_half.second;
      hash_valid_q <= finish;
      track_q[0]   <= '{valid: finish && first_q.data, slot: first_q.slot};
      for (int d = 1; d < CheckDepth; d++) track_q[d] <= track_q[d-1];
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      first_q <= '{
        data: in_header.data,
        slot: in_header.key_slot,
        slot_ok: slot_valid[in_header.key_slot],
        ext: in_ext,
        desc: in_desc
      };
    end
  end

  // Hold the hash until the CRC check hands over the same flit
  always_ff @(posedge clk) begin
    if (hash_valid_q) begin
      fold_q      <= gf_order(hash);
      fold_slot_q <= track_q[0].slot;
      fold_ok_q   <= first_q.slot_ok;
    end
  end

  // Fold the hash into the tag slot; drop a data flit whose key slot is not valid
  assign out_header = flit_header(flit_in.data);
  assign out_data   = flit_in.valid && flit_in.good && out_header.data;
  assign reject     = out_data && !(fold_ok_q && slot_valid[fold_slot_q]);

  always_comb begin
    flit_out      = flit_in;
    flit_out.good = flit_in.good && !reject;
    if (out_header.data) begin
      flit_out.data[flit_slot_bit(TagSlot)+:AesBits] = flit_in.data[flit_slot_bit(TagSlot)+:AesBits]
                                                     ^ fold_q;
    end
  end

  // Key slots of data flits between the first half and the reorder unit
  always_comb begin
    busy_slots = '0;
    if (have_first_q && first_q.data) busy_slots[first_q.slot] = 1'b1;
    for (int d = 0; d < CheckDepth; d++) begin
      if (track_q[d].valid) busy_slots[track_q[d].slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // The CRC check hands over a flit exactly three cycles after its second half
  assert property (@(posedge clk) disable iff (!rst_n) out_data |-> track_q[CheckDepth-1].valid)
  else $error("lmg_sec_rx_hash: CRC output without a hashed data flit");
  assert property (@(posedge clk) disable iff (!rst_n) out_data |-> out_header.key_slot == fold_slot_q)
  else $error("lmg_sec_rx_hash: hash of another flit folded in");
  assert property (@(posedge clk) disable iff (!rst_n) finish |=> !finish)
  else $error("lmg_sec_rx_hash: second halves on consecutive cycles");
`endif

endmodule
