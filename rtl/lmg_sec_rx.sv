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

  // Streams are stored ahead while the reorder head waits on a hole, so that the backlog behind
  // it drains at one flit per cycle. A hole waits about 60 cycles for its replay at a channel
  // delay of 16, so about 30 flits queue behind it. The look-ahead adds the streams that are
  // still inside the AES pipelines and their lane register.
  localparam int unsigned StoreDepth = 32;
  localparam int unsigned IndexBits = $clog2(StoreDepth);
  localparam int unsigned CountBits = IndexBits + 1;
  localparam int unsigned BankDepth = StoreDepth / 2;
  localparam int unsigned BankBits = IndexBits - 1;
  localparam int unsigned StreamBits = $bits(lmg_sec_stream_t);
  localparam int unsigned Lookahead = StoreDepth + 11;
  localparam int unsigned DiffBits = 12;

  logic [ExtSeqBits-1:0]  release_ext_q;
  logic [ExtSeqBits-1:0]  release_ext_next;
  logic [ExtSeqBits-1:0]  gen_ext_q;
  // Only the low bits of the look-ahead distance are compared
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ExtSeqBits-1:0]  ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EpochBits-1:0]   epoch_q;
  logic   [StoreDepth-1:0] slot_q;
  logic   [IndexBits-1:0]  head_q;
  logic   [CountBits-1:0]  count_q;
  logic   [CountBits-1:0]  keep;
  logic   [IndexBits-1:0]  present_index;
  logic   [IndexBits-1:0]  avail_index;
  logic   [IndexBits-1:0]  push_index;
  logic   [CountBits-1:0]  avail_position;
  lmg_sec_stream_t         present;
  logic                    discard;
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
  logic                   ks_room;

  // Stream banks and their read-ahead
  logic                   want_read;
  logic                   read_bank;
  logic                   read_held;
  logic                   push_bank;
  logic                   defer_bank;
  logic                   defer_capture;
  logic                   defer_valid_q;
  logic [IndexBits-1:0]   defer_index_q;
  lmg_sec_stream_t        defer_stream_q;
  logic                   held_valid_q;
  logic [IndexBits-1:0]   held_index_q;
  lmg_sec_stream_t        held_stream_q;
  logic                   fresh_q;
  logic                   source_bank_q;
  logic                   read_valid_q;
  logic [IndexBits-1:0]   read_index_q;
  logic [1:0]             bank_read;
  logic [1:0]             bank_req;
  logic [1:0]             bank_we;
  logic [1:0][BankBits-1:0] bank_addr;
  lmg_sec_stream_t [1:0]  bank_wdata;
  lmg_sec_stream_t [1:0]  bank_rdata;

  // A flit is under check in the cycle it is presented and in the verdict cycle after it. The
  // head of the store belongs to the release point, and every flit under check holds one entry
  // until it passes.
  assign busy    = in_valid || check_q;
  assign pop     = check_q && pass_q;
  assign discard = check_q && !pass_q;

  // Stream for the next flit to present, behind those under check
  assign avail_position = CountBits'(check_q) + CountBits'(in_valid);
  assign avail_index    = head_q + IndexBits'(avail_position);
  assign avail_valid    = count_q > avail_position;
  assign avail_slot     = slot_q[avail_index];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      in_ready[k] = avail_valid && avail_slot == 1'(k) && !reinit && !key_change;
    end
  end

  // Restart generation when the flit at read names another key slot than predicted. A flush
  // keeps the entries of the flits under check, because a failed flit comes back under the same
  // key and a presented one is checked in the next cycle.
  assign mismatch  = !busy && next_valid && count_q != '0 && slot_q[head_q] != next_slot;
  assign flush     = reinit || key_change || mismatch;
  assign keep      = CountBits'(check_q) + CountBits'(in_valid);

  // Read the offered stream a cycle ahead. A flit can only be presented in the cycle after
  // in_ready, and the entry offered then is the one it will use, so the read is issued whenever
  // a stream is offered. An entry that the stream register already holds is not read again, so
  // an offer that waits on a hole leaves the banks free for the generator. The register is
  // needed because a bank gives its word in the cycle after the read only.
  assign want_read = avail_valid && !reinit && !key_change;
  assign read_bank = avail_index[0];
  assign read_held = held_valid_q && held_index_q == avail_index;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_read[b] = want_read && !read_held && read_bank == 1'(b);
    end
  end

  // Store finished streams in release order; a full store stalls the whole generator. The
  // ready leaves out the flush, which comes late in the cycle, so a stream of the current epoch
  // waits one cycle at a full store during a flush and is dropped after it.
  assign ks_current = ks_req.epoch == epoch_q && !flush;
  assign ks_room    = count_q != CountBits'(StoreDepth) || pop;
  assign push       = ks_valid && ks_current && ks_room;
  assign ks_ready   = !(ks_valid && ks_req.epoch == epoch_q) || ks_room;
  assign push_index = head_q + IndexBits'(count_q);
  assign push_bank  = push_index[0];

  // A stream whose bank is being read waits one cycle in the defer register. The offer moves by
  // at most one entry per cycle and the stream pushed is at least two entries past it, so in the
  // next cycle the offer either stays, which needs no read, or reads the other bank. The
  // deferred write therefore always goes through at once, and the deferred entry is never the
  // one offered.
  assign defer_capture = push && bank_read[push_bank];
  assign defer_bank    = defer_index_q[0];

  // Bank writes, deferred stream first
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      if (defer_valid_q && defer_bank == 1'(b)) begin
        bank_we[b]    = 1'b1;
        bank_addr[b]  = defer_index_q[IndexBits-1:1];
        bank_wdata[b] = defer_stream_q;
      end else begin
        bank_we[b]    = push && !bank_read[b] && push_bank == 1'(b);
        bank_addr[b]  = bank_we[b] ? push_index[IndexBits-1:1] : avail_index[IndexBits-1:1];
        bank_wdata[b] = ks_stream;
      end
      bank_req[b] = bank_we[b] || bank_read[b];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    lmg_ram_1p #(
      .Depth(BankDepth),
      .Width(StreamBits)
    ) u_ram (
      .clk  (clk),
      .req  (bank_req[b]),
      .we   (bank_we[b]),
      .addr (bank_addr[b]),
      .wdata(bank_wdata[b]),
      .rdata(bank_rdata[b])
    );
  end

  // Track the entry of the last read, the deferred stream, and the read source
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q      <= 1'b0;
      held_index_q      <= '0;
      fresh_q           <= 1'b0;
      defer_valid_q     <= 1'b0;
      defer_index_q     <= '0;
      source_bank_q     <= 1'b0;
      read_valid_q      <= 1'b0;
      read_index_q      <= '0;
    end else begin
      if (reinit) begin
        held_valid_q <= 1'b0;
      end else if (bank_read != '0) begin
        held_valid_q <= 1'b1;
        held_index_q <= avail_index;
      end else if (push && held_index_q == push_index) begin
        held_valid_q <= 1'b0;
      end
      fresh_q           <= bank_read != '0;
      defer_valid_q     <= defer_capture && !reinit;
      if (defer_capture) defer_index_q <= push_index;
      source_bank_q     <= read_bank;
      read_valid_q      <= want_read;
      read_index_q      <= avail_index;
    end
  end

  always_ff @(posedge clk) begin
    if (defer_capture) defer_stream_q <= ks_stream;
  end

  // Keep the word of the last read, which the bank does not hold
  always_ff @(posedge clk) begin
    if (fresh_q) held_stream_q <= bank_rdata[source_bank_q];
  end

  always_ff @(posedge clk) begin
    if (push) slot_q[push_index] <= ks_req.slot;
  end

  // Compare the folded tag with E(K, J0) and decrypt with the stream behind any flit in its
  // verdict cycle
  assign present_index = head_q + IndexBits'(check_q);
  assign present       = fresh_q ? bank_rdata[source_bank_q] : held_stream_q;
  assign head_ok = count_q > CountBits'(check_q) && slot_q[present_index] == in_body.key_slot;
  assign tag_ok  = in_body.slots[TagSlot] == present[0];
  assign pass    = head_ok && tag_ok;

  always_comb begin
    plain                = in_body;
    plain.slots[TagSlot] = '0;
    for (int s = 0; s < DataSlots; s++) begin
      plain.slots[s] = in_body.slots[s] ^ present[s+1];
    end
  end

  // Verdict, release point with its wrap count, and the slot of the last flit released
  assign release_ext_next = release_ext_q + ExtSeqBits'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q       <= 1'b0;
      pass_q        <= 1'b0;
      check_slot_q  <= 1'b0;
      release_ext_q <= '0;
      last_valid_q  <= 1'b0;
      last_slot_q   <= 1'b0;
      guess_q       <= 1'b0;
    end else if (reinit) begin
      check_q       <= 1'b0;
      pass_q        <= 1'b0;
      check_slot_q  <= 1'b0;
      release_ext_q <= '0;
      last_valid_q  <= 1'b0;
      last_slot_q   <= 1'b0;
      guess_q       <= 1'b0;
    end else begin
      check_q       <= in_valid;
      pass_q        <= in_valid && pass;
      check_slot_q  <= in_body.key_slot;
      release_ext_q <= release_ext_next;
      if (pop) begin
        last_valid_q <= 1'b1;
        last_slot_q  <= check_slot_q;
      end
      if (arrival_valid) guess_q <= arrival_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) plain_q <= plain;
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

  // Ring pointers and generation point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_ext_q <= '0;
      epoch_q   <= '0;
      head_q    <= '0;
      count_q   <= '0;
    end else if (flush) begin
      epoch_q      <= epoch_q + 1'b1;
      head_q       <= reinit ? '0 : head_q + IndexBits'(pop);
      count_q      <= reinit ? '0 : keep - CountBits'(pop);
      gen_ext_q    <= reinit ? '0 : release_ext_q + ExtSeqBits'(keep);
    end else begin
      if (issue_valid && issue_ready) gen_ext_q <= gen_ext_q + 1'b1;
      head_q  <= head_q + IndexBits'(pop);
      count_q <= count_q + CountBits'(push) - CountBits'(pop);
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
  // Shadow of every stored stream with its extended sequence
  logic [ExtSeqBits-1:0] check_ext   [StoreDepth];
  lmg_sec_stream_t       check_stream[StoreDepth];

  always_ff @(posedge clk) begin
    if (push) begin
      check_ext[push_index]    <= ks_req.ext;
      check_stream[push_index] <= ks_stream;
    end
  end

  // Nothing is presented in the cycle of a failed verdict, and every presentation finds its
  // stream
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !discard)
  else $error("lmg_sec_rx: flit presented in the cycle of a failed verdict");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> head_ok
                   && check_ext[present_index] == release_ext_q + ExtSeqBits'(check_q))
  else $error("lmg_sec_rx: flit presented without its keystream");

  // The stream was read in the cycle before the presentation and is the one stored
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> read_valid_q
                   && read_index_q == present_index)
  else $error("lmg_sec_rx: flit presented without a read of its entry");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |->
                   present == check_stream[present_index])
  else $error("lmg_sec_rx: stream read from the banks differs from the one stored");

  // One access per bank, and a deferred stream written in the next cycle and never offered
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_we[0] && bank_read[0])
                   && !(bank_we[1] && bank_read[1]))
  else $error("lmg_sec_rx: write and read in one bank");
  assert property (@(posedge clk) disable iff (!rst_n) defer_valid_q |-> !bank_read[defer_bank]
                   && !(push && push_bank == defer_bank))
  else $error("lmg_sec_rx: deferred stream meets another access to its bank");
  assert property (@(posedge clk) disable iff (!rst_n) want_read |-> !(defer_valid_q
                   && defer_index_q == avail_index))
  else $error("lmg_sec_rx: deferred stream offered before it was written");
  assert property (@(posedge clk) disable iff (!rst_n) defer_capture |->
                   CountBits'(push_index - avail_index) >= CountBits'(2))
  else $error("lmg_sec_rx: stream deferred within one entry of the offer");

  // Release only after a pass, and a failed flit is never passed on
  assert property (@(posedge clk) disable iff (!rst_n) release_ext_next != release_ext_q |-> check_q
                   && pass_q)
  else $error("lmg_sec_rx: release moved without a passing tag");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> pass_q)
  else $error("lmg_sec_rx: flit delivered without a passing tag");
  assert property (@(posedge clk) disable iff (!rst_n) release_ext_q[SeqBits-1:0] == release_seq)
  else $error("lmg_sec_rx: extended release apart from the reorder release");

  // Keystream in release order, entry i of the store for release point + i
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountBits'(StoreDepth))
  else $error("lmg_sec_rx: stream store over full");
  assert property (@(posedge clk) disable iff (!rst_n) count_q != '0 |->
                   check_ext[head_q] == release_ext_q)
  else $error("lmg_sec_rx: head stream is not for the release point");
  for (genvar i = 1; i < StoreDepth; i++) begin : g_order_check
    assert property (@(posedge clk) disable iff (!rst_n) count_q > CountBits'(i) |->
                     check_ext[head_q+IndexBits'(i)] == check_ext[head_q+IndexBits'(i-1)] + 1'b1)
    else $error("lmg_sec_rx: stored streams out of order at entry %0d", i);
  end
  assert property (@(posedge clk) disable iff (!rst_n) push |-> ks_req.ext ==
                   release_ext_q + ExtSeqBits'(count_q))
  else $error("lmg_sec_rx: stream stored out of order");

  // The flits under check keep their entries across a flush
  assert property (@(posedge clk) disable iff (!rst_n) flush && !reinit |-> count_q >= keep)
  else $error("lmg_sec_rx: flush drops the stream of a flit under check");
`endif

endmodule
