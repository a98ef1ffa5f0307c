// Receive decryption and tag check at the in-order point

module lmg_sec_rx
  import lmg_pkg::*;
  import lmg_sec_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic                                   reinit,
  input  logic                                   key_change,
  input  logic                [1:0]              slot_valid,
  input  lmg_sec_round_keys_t [1:0]              round_keys,
  input  logic                [1:0][SaltBits-1:0] salt,
  input  logic                                   in_valid,
  input  lmg_body_t                              in_body,
  output logic                [1:0]              in_ready,
  output logic                                   verdict_pass,
  output logic                                   out_valid,
  output lmg_body_t                              out_body,
  input  logic                                   next_valid,
  input  logic                                   next_slot,
  output logic                [WindowBits-1:0]   peek_seq,
  input  logic                                   peek_held,
  input  logic                                   peek_slot,
  input  logic                                   arrival_valid,
  input  logic                                   arrival_slot,
  // Only used by an assertion
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                [SeqBits-1:0]      release_seq,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                [ExtSeqBits-1:0]   release_ext,
  output logic                [1:0]              busy_slots,
  output logic                                   tag_error
);

  localparam int unsigned FifoDepth = 2;
  localparam int unsigned Lookahead = 12;
  localparam int unsigned DiffBits = 12;

  typedef struct packed {
    logic [ExtSeqBits-1:0] ext;
    logic                  slot;
    lmg_sec_stream_t       stream;
  } entry_t;

  logic [ExtSeqBits-1:0]  release_ext_q;
  logic [ExtSeqBits-1:0]  release_ext_next;
  logic [ExtSeqBits-1:0]  gen_ext_q;
  // Only the low bits of the look-ahead distance are compared
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ExtSeqBits-1:0]  ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EpochBits-1:0]   epoch_q;
  entry_t [FifoDepth-1:0] fifo_q;
  logic   [FifoDepth-1:0] fifo_valid_q;
  logic                   check_q;
  logic                   check_slot_q;
  logic                   pass_q;
  lmg_body_t              plain_q;
  lmg_body_t              plain;
  logic                   last_valid_q;
  logic                   last_slot_q;
  logic                   guess_q;
  logic                   busy;
  logic                   avail_valid;
  logic                   avail_slot;
  logic                   mismatch;
  logic                   flush;
  logic                   keep_head;
  logic                   head_ok;
  logic                   tag_ok;
  logic                   pass;
  logic                   pop;
  logic                   push;
  logic                   guess_slot;
  logic                   issue_slot;
  logic                   issue_valid;
  logic                   issue_ready;
  lmg_sec_req_t           issue_req;
  logic                   ks_valid;
  lmg_sec_req_t           ks_req;
  lmg_sec_stream_t        ks_stream;
  logic                   ks_ready;
  logic                   ks_current;

  // A flit is under check in the cycle it is presented and in the verdict cycle after it
  assign busy = in_valid || check_q;
  assign pop  = check_q && pass_q;

  // Stream for the next flit to present: the head, or the entry behind a passing head
  assign avail_valid = check_q ? fifo_valid_q[1] : (fifo_valid_q[0] && !in_valid);
  assign avail_slot  = check_q ? fifo_q[1].slot : fifo_q[0].slot;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      in_ready[k] = avail_valid && avail_slot == 1'(k) && !reinit && !key_change;
    end
  end

  // Restart generation when the flit at read names another key slot than predicted
  assign mismatch  = !busy && next_valid && fifo_valid_q[0] && fifo_q[0].slot != next_slot;
  assign flush     = reinit || key_change || mismatch;
  assign keep_head = fifo_valid_q[0] && (in_valid || (check_q && !pass_q));

  // Compare the folded tag with E(K, J0) and decrypt with the head stream
  assign head_ok = fifo_valid_q[0] && fifo_q[0].ext == release_ext_q
                && fifo_q[0].slot == in_body.key_slot;
  assign tag_ok  = in_body.slots[TagSlot] == fifo_q[0].stream[0];
  assign pass    = head_ok && tag_ok;

  always_comb begin
    plain                = in_body;
    plain.slots[TagSlot] = '0;
    for (int s = 0; s < DataSlots; s++) begin
      plain.slots[s] = in_body.slots[s] ^ fifo_q[0].stream[s+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q      <= 1'b0;
      pass_q       <= 1'b0;
      check_slot_q <= 1'b0;
    end else if (reinit) begin
      check_q      <= 1'b0;
      pass_q       <= 1'b0;
      check_slot_q <= 1'b0;
    end else begin
      check_q      <= in_valid;
      pass_q       <= in_valid && pass;
      check_slot_q <= in_body.key_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) plain_q <= plain;
  end

  // Release point with its wrap count, and the slot of the last flit released
  assign release_ext_next = release_ext_q + ExtSeqBits'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_ext_q <= '0;
      last_valid_q  <= 1'b0;
      last_slot_q   <= 1'b0;
      guess_q       <= 1'b0;
    end else if (reinit) begin
      release_ext_q <= '0;
      last_valid_q  <= 1'b0;
      last_slot_q   <= 1'b0;
      guess_q       <= 1'b0;
    end else begin
      release_ext_q <= release_ext_next;
      if (pop) begin
        last_valid_q <= 1'b1;
        last_slot_q  <= check_slot_q;
      end
      if (arrival_valid) guess_q <= arrival_slot;
    end
  end

  // Predict the key slot of each future flit: a held flit's own slot, else the latest arrival's
  assign peek_seq   = gen_ext_q[WindowBits-1:0];
  assign guess_slot = (gen_ext_q == release_ext_q && next_valid && !busy) ? next_slot
                    : (peek_held ? peek_slot : guess_q);
  assign issue_slot = slot_valid[guess_slot] ? guess_slot : !guess_slot;
  assign ahead      = gen_ext_q - release_ext_q;

  assign issue_valid = !flush && slot_valid[issue_slot] && ahead[DiffBits-1:0] < DiffBits'(Lookahead);
  assign issue_req   = '{ext: gen_ext_q, slot: issue_slot, epoch: epoch_q};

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

  // Park finished streams in release order; a full queue stalls the whole generator
  assign ks_current = ks_req.epoch == epoch_q && !flush;
  assign push       = ks_valid && ks_current && (!fifo_valid_q[FifoDepth-1] || pop);
  assign ks_ready   = !(ks_valid && ks_current) || push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_ext_q    <= '0;
      epoch_q      <= '0;
      fifo_valid_q <= '0;
    end else if (flush) begin
      epoch_q      <= epoch_q + 1'b1;
      fifo_valid_q <= {1'b0, keep_head && !reinit};
      gen_ext_q    <= reinit ? '0 : (keep_head ? release_ext_q + 1'b1 : release_ext_next);
    end else begin
      if (issue_valid && issue_ready) gen_ext_q <= gen_ext_q + 1'b1;
      if (pop && push) begin
        fifo_valid_q <= fifo_valid_q;
      end else if (pop) begin
        fifo_valid_q <= {1'b0, fifo_valid_q[1]};
      end else if (push) begin
        fifo_valid_q <= {fifo_valid_q[0], 1'b1};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      fifo_q[0] <= (push && !fifo_valid_q[1]) ? '{ext: ks_req.ext, slot: ks_req.slot,
                                                  stream: ks_stream} : fifo_q[1];
      if (push && fifo_valid_q[1]) fifo_q[1] <= '{ext: ks_req.ext, slot: ks_req.slot,
                                                  stream: ks_stream};
    end else if (push) begin
      fifo_q[fifo_valid_q[0]] <= '{ext: ks_req.ext, slot: ks_req.slot, stream: ks_stream};
    end
  end

  // Outputs
  assign verdict_pass = pass_q;
  assign out_valid    = check_q && pass_q;
  assign out_body     = plain_q;
  assign release_ext  = release_ext_q;
  assign tag_error    = check_q && !pass_q;

  always_comb begin
    busy_slots = '0;
    if (in_valid) busy_slots[in_body.key_slot] = 1'b1;
    if (check_q) busy_slots[check_slot_q] = 1'b1;
    if (last_valid_q) busy_slots[last_slot_q] = 1'b1;
  end

`ifndef SYNTHESIS
  // Presentations come at most every other cycle, and only with the stream at the head
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid)
  else $error("lmg_sec_rx: presentations on consecutive cycles");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> head_ok)
  else $error("lmg_sec_rx: flit presented without its keystream");

  // Release only after a pass, and a failed flit is never passed on
  assert property (@(posedge clk) disable iff (!rst_n) release_ext_next != release_ext_q |-> check_q
                   && pass_q)
  else $error("lmg_sec_rx: release moved without a passing tag");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> pass_q)
  else $error("lmg_sec_rx: flit delivered without a passing tag");
  assert property (@(posedge clk) disable iff (!rst_n) release_ext_q[SeqBits-1:0] == release_seq)
  else $error("lmg_sec_rx: extended release apart from the reorder release");

  // Keystream in release order
  assert property (@(posedge clk) disable iff (!rst_n) fifo_valid_q[0] && !check_q |->
                   fifo_q[0].ext == release_ext_q)
  else $error("lmg_sec_rx: head stream is not for the release point");
  assert property (@(posedge clk) disable iff (!rst_n) fifo_valid_q[1] |-> fifo_valid_q[0]
                   && fifo_q[1].ext == fifo_q[0].ext + 1'b1)
  else $error("lmg_sec_rx: parked streams out of order");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> ks_req.ext == (fifo_valid_q[1]
                   ? fifo_q[1].ext + 1'b1 : (fifo_valid_q[0] ? fifo_q[0].ext + 1'b1 : release_ext_q)))
  else $error("lmg_sec_rx: stream parked out of order");
`endif

endmodule
