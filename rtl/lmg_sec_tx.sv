// Transmit encryption and tag

module lmg_sec_tx
  import lmg_pkg::*;
  import lmg_sec_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               reinit,
  input  lmg_tx_flit_t                       tx_in,
  output logic                               tx_in_ready,
  output lmg_tx_flit_t                       tx_out,
  input  logic                               tx_out_ready,
  input  logic                               tx_slot,
  input  logic               [1:0]           slot_valid,
  input  logic                               key_change,
  input  lmg_sec_round_keys_t [1:0]          round_keys,
  input  logic               [1:0][SaltBits-1:0] salt,
  input  lmg_sec_powers_t    [1:0]           powers,
  input  logic                               ack_valid,
  input  logic               [SeqBits-1:0]   ack_seq,
  output logic               [1:0]           slot_free
);

  localparam int unsigned Lookahead = 10;
  localparam int unsigned AheadBits = $clog2(Lookahead + 1);
  localparam int unsigned FifoDepth = 2;
  localparam int unsigned SinceBits = $clog2(WindowFlits + 1);
  localparam int unsigned DescFieldBits = NumSlots * $bits(lmg_desc_t);

  typedef struct packed {
    lmg_sec_req_t    req;
    lmg_sec_stream_t stream;
  } entry_t;

  typedef struct packed {
    logic [SeqBits-1:0]              seq;
    logic [ExtSeqBits-1:0]           ext;
    logic                            slot;
    logic [DescBytes*8-1:0]          desc;
    logic [DataSlots-1:0][AesBits-1:0] cipher;
    lmg_sec_block_t                  tag_mask;
  } stage_t;

  logic [ExtSeqBits-1:0]   next_ext_q;
  logic [ExtSeqBits-1:0]   gen_ext_q;
  logic [AheadBits-1:0]    ahead_q;
  logic [EpochBits-1:0]    epoch_q;
  logic                    tx_slot_q;
  logic                    flush;
  logic                    issue_valid;
  logic                    issue_ready;
  lmg_sec_req_t            issue_req;
  logic                    ks_valid;
  lmg_sec_req_t            ks_req;
  lmg_sec_stream_t         ks_stream;
  logic                    ks_ready;
  logic                    ks_current;
  entry_t [FifoDepth-1:0]  fifo_q;
  logic   [FifoDepth-1:0]  fifo_valid_q;
  logic                    fifo_full;
  logic                    push;
  logic                    head_hit;
  entry_t                  head;
  logic                    first_valid_q;
  logic                    second_valid_q;
  stage_t                  first_q;
  // The output stage needs no extended sequence and the accept stage no valid bit
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                  second_q;
  stage_t                  accept_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    go;
  logic                    move;
  logic [DescBytes*8-1:0]  in_desc;
  lmg_sec_block_t [HashLanes-1:0] hash_blocks;
  lmg_sec_block_t          hash;
  logic [1:0]              used_q;
  logic [1:0]              acked_q;
  logic [1:0][SeqBits-1:0] last_seq_q;
  logic [1:0][SinceBits-1:0] since_q;

  // Restart look-ahead on a slot switch, a key load or re-initialization
  assign flush = reinit || key_change || (tx_slot != tx_slot_q) || !slot_valid[tx_slot];

  // Request keystream for the next sequences
  assign issue_valid = !flush && (ahead_q < AheadBits'(Lookahead));
  assign issue_req   = '{
    ext: gen_ext_q,
    slot: tx_slot,
    epoch: epoch_q
  };

  lmg_sec_keystream u_keystream (
    .clk       (clk),
    .rst_n     (rst_n),
    .round_keys(round_keys),
    .salt      (salt),
    .req_valid (issue_valid),
    .req_ready (issue_ready),
    .req       (issue_req),
    .out_valid (ks_valid),
    .out_req   (ks_req),
    .out_stream(ks_stream),
    .out_ready (ks_ready)
  );

  // Queue finished keystream; streams of an older epoch are dropped. The ready leaves out the
  // flush, because the re-initialization input would otherwise reach the enable of every
  // pipeline stage. A stream of the current epoch then waits one cycle at a full queue during
  // a flush and is dropped after it.
  assign fifo_full  = fifo_valid_q[FifoDepth-1];
  assign ks_current = ks_req.epoch == epoch_q && !flush;
  assign ks_ready   = ks_req.epoch != epoch_q || !fifo_full;
  assign push       = ks_valid && ks_current && !fifo_full;
  assign head       = fifo_q[0];
  assign head_hit   = fifo_valid_q[0] && head.req.ext == next_ext_q && head.req.slot == tx_slot;

  // Take a flit when its keystream is ready and the first stage is free
  assign tx_in_ready = head_hit && !flush && !first_valid_q && (!second_valid_q || tx_out_ready);
  assign go          = tx_in.valid && tx_in_ready;
  assign move        = first_valid_q && (!second_valid_q || tx_out_ready);
  // Flit bytes 6 to 15 as sent: descriptors, cut mark and zero reserved bits
  assign in_desc     = (DescBytes * 8)'({tx_in.body.cut, tx_in.body.desc});

  always_comb begin
    accept_stage       = '0;
    accept_stage.seq   = tx_in.seq;
    accept_stage.ext   = next_ext_q;
    accept_stage.slot  = tx_slot;
    accept_stage.desc  = in_desc;
    for (int s = 0; s < DataSlots; s++) begin
      accept_stage.cipher[s] = tx_in.body.slots[s] ^ head.stream[s+1];
    end
    accept_stage.tag_mask = head.stream[0];
  end

  // Hash blocks of the pass in progress
  always_comb begin
    if (go) begin
      hash_blocks[0] = gf_order(aad_second(in_desc));
      for (int l = 1; l < HashLanes; l++) hash_blocks[l] = gf_order(accept_stage.cipher[l-1]);
    end else begin
      hash_blocks[0] = gf_order(aad_first(first_q.ext, first_q.slot, first_q.desc));
      for (int l = 1; l < HashLanes - 1; l++) begin
        hash_blocks[l] = gf_order(first_q.cipher[HashLanes-2+l]);
      end
      hash_blocks[HashLanes-1] = gf_order(LengthBlock);
    end
  end

  lmg_sec_ghash u_ghash (
    .clk   (clk),
    .first (go),
    .second(move),
    .blocks(hash_blocks),
    .powers(powers[go ? tx_slot : first_q.slot]),
    .hash  (hash)
  );

  // Sequence, look-ahead and keystream queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_ext_q   <= '0;
      gen_ext_q    <= '0;
      ahead_q      <= '0;
      epoch_q      <= '0;
      tx_slot_q    <= 1'b0;
      fifo_valid_q <= '0;
    end else begin
      tx_slot_q <= tx_slot;
      if (reinit) begin
        next_ext_q <= '0;
      end else if (go) begin
        next_ext_q <= next_ext_q + 1'b1;
      end
      if (flush) begin
        epoch_q      <= epoch_q + 1'b1;
        fifo_valid_q <= '0;
        ahead_q      <= '0;
        gen_ext_q    <= reinit ? '0 : next_ext_q + ExtSeqBits'(go);
      end else begin
        if (issue_valid && issue_ready) gen_ext_q <= gen_ext_q + 1'b1;
        ahead_q <= ahead_q + AheadBits'(issue_valid && issue_ready) - AheadBits'(go);
        if (go) begin
          fifo_valid_q <= {1'b0, fifo_valid_q[1] || push};
        end else if (push) begin
          fifo_valid_q <= fifo_valid_q[0] ? 2'b11 : 2'b01;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      fifo_q[0] <= push ? '{req: ks_req, stream: ks_stream} : fifo_q[1];
    end else if (push) begin
      fifo_q[fifo_valid_q[0]] <= '{req: ks_req, stream: ks_stream};
    end
  end

  // Encrypt and hash stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else if (reinit) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      if (go) begin
        first_valid_q <= 1'b1;
      end else if (move) begin
        first_valid_q <= 1'b0;
      end
      if (move) begin
        second_valid_q <= 1'b1;
      end else if (tx_out_ready) begin
        second_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      first_q.seq      <= accept_stage.seq;
      first_q.ext      <= accept_stage.ext;
      first_q.slot     <= accept_stage.slot;
      first_q.desc     <= accept_stage.desc;
      first_q.cipher   <= accept_stage.cipher;
      first_q.tag_mask <= accept_stage.tag_mask;
    end
    if (move) begin
      second_q.seq      <= first_q.seq;
      second_q.ext      <= first_q.ext;
      second_q.slot     <= first_q.slot;
      second_q.desc     <= first_q.desc;
      second_q.cipher   <= first_q.cipher;
      second_q.tag_mask <= first_q.tag_mask;
    end
  end

  // Ciphertext flit with the tag in slot 13
  always_comb begin
    tx_out               = '0;
    tx_out.valid         = second_valid_q;
    tx_out.seq           = second_q.seq;
    tx_out.body.key_slot = second_q.slot;
    tx_out.body.desc     = second_q.desc[DescFieldBits-1:0];
    tx_out.body.cut      = second_q.desc[DescFieldBits+:$bits(lmg_cut_t)];
    for (int s = 0; s < DataSlots; s++) tx_out.body.slots[s] = second_q.cipher[s];
    tx_out.body.slots[TagSlot] = gf_order(hash) ^ second_q.tag_mask;
  end

  // Slot use: the last sequence sent under each slot and whether the peer has acknowledged it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q     <= '0;
      acked_q    <= '0;
      last_seq_q <= '0;
      since_q    <= '0;
    end else if (reinit) begin
      used_q  <= '0;
      acked_q <= '0;
      since_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (go && tx_slot == 1'(k)) begin
          used_q[k]     <= 1'b1;
          acked_q[k]    <= 1'b0;
          last_seq_q[k] <= tx_in.seq;
          since_q[k]    <= '0;
        end else begin
          if (go && since_q[k] != SinceBits'(WindowFlits)) since_q[k] <= since_q[k] + 1'b1;
          if (ack_valid && seq_before(last_seq_q[k], ack_seq)) acked_q[k] <= 1'b1;
        end
      end
    end
  end

  // Past a full window of later flits, the flit must have been acknowledged
  for (genvar k = 0; k < 2; k++) begin : g_free
    assign slot_free[k] = !used_q[k] || acked_q[k] || since_q[k] == SinceBits'(WindowFlits);
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) go |-> tx_in.seq == next_ext_q[SeqBits-1:0])
  else $error("lmg_sec_tx: flit sequence %0d, expected %0d", tx_in.seq, next_ext_q[SeqBits-1:0]);
  assert property (@(posedge clk) disable iff (!rst_n) go |-> tx_in.body.desc[TagSlot] == '0)
  else $error("lmg_sec_tx: data flit uses the tag slot");
  assert property (@(posedge clk) disable iff (!rst_n || reinit)
                   tx_out.valid && !tx_out_ready |=> tx_out.valid && $stable(
      tx_out
  ))
  else $error("lmg_sec_tx: output flit changed while held");
  assert property (@(posedge clk) disable iff (!rst_n) !(go && move))
  else $error("lmg_sec_tx: both hash passes in one cycle");
`endif

endmodule
