// Receive decryption and tag check

module lmg_sec_rx
  import lmg_pkg::*;
  import lmg_sec_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               reinit,
  input  lmg_rx_flit_t                       rx_in,
  output lmg_rx_flit_t                       rx_out,
  input  logic               [SeqBits-1:0]   release_seq,
  input  logic               [SeqBits-1:0]   top_seq,
  input  logic               [SeqBits-1:0]   hole_seq,
  input  logic               [1:0]           slot_valid,
  input  logic                               key_change,
  input  lmg_sec_round_keys_t [1:0]          round_keys,
  input  logic               [1:0][SaltBits-1:0] salt,
  input  lmg_sec_powers_t    [1:0]           powers,
  output logic                               tag_error
);

  localparam int unsigned QueueDepth = 16;
  localparam int unsigned PointerBits = $clog2(QueueDepth);
  localparam int unsigned CountBits = $clog2(QueueDepth + 1);
  localparam int unsigned Lookahead = 10;
  localparam int unsigned FifoDepth = 2;
  localparam int unsigned DiffBits = 12;

  typedef struct packed {
    lmg_rx_flit_t          flit;
    logic [ExtSeqBits-1:0] ext;
  } queue_entry_t;

  typedef struct packed {
    lmg_sec_req_t    req;
    lmg_sec_stream_t stream;
  } entry_t;

  typedef struct packed {
    logic                  valid;
    logic                  requested;
    logic [ExtSeqBits-1:0] ext;
    logic                  slot;
  } spare_t;

  typedef struct packed {
    logic                              good;
    logic                              data;
    logic                              reject;
    logic                              slot;
    logic [ExtSeqBits-1:0]             ext;
    logic [FlitBits-1:0]               flit;
    logic [DataSlots-SlotsPerHalf-1:0][AesBits-1:0] cipher_high;
    lmg_sec_block_t                    tag_mask;
  } stage_t;

  // Signed distance between two nearby extended sequences, from the low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [DiffBits-1:0] ext_diff(input logic [ExtSeqBits-1:0] a,
                                                          input logic [ExtSeqBits-1:0] b);
    return DiffBits'(a[DiffBits-1:0] - b[DiffBits-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic ext_before(input logic [ExtSeqBits-1:0] a,
                                      input logic [ExtSeqBits-1:0] b);
    return ext_diff(a, b) < 0;
  endfunction

  // Bit offset of a slot in the flit
  function automatic int unsigned slot_bit(input int unsigned slot);
    return 8 * ((slot < SlotsPerHalf) ? Slot0Offset + slot * GranuleBytes
                                      : Slot7Offset + (slot - SlotsPerHalf) * GranuleBytes);
  endfunction

  logic [SeqBits-1:0]      release_q;
  logic [WrapBits-1:0]     wrap_q;
  queue_entry_t [QueueDepth-1:0] queue_q;
  logic [PointerBits-1:0]  write_q;
  logic [PointerBits-1:0]  read_q;
  logic [CountBits-1:0]    count_q;
  // Only the sequence, data and key-slot bits of a header are used here
  /* verilator lint_off UNUSEDSIGNAL */
  lmg_header_t             in_header;
  logic [SeqBits-1:0]      in_offset;
  logic [ExtSeqBits-1:0]   in_ext;
  queue_entry_t            head;
  logic                    head_valid;
  lmg_header_t             head_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    head_data;
  logic                    head_null;
  logic                    head_slot;
  logic [ExtSeqBits-1:0]   head_ext;
  logic                    head_slot_ok;
  logic [DescBytes*8-1:0]  head_desc;
  logic                    top_hit;
  logic                    hole_hit;
  logic                    demand_hit;
  lmg_sec_stream_t         head_stream;
  logic                    ahead_of_top;
  logic                    fifo_after_head;
  logic                    wait_top;
  logic                    wait_other;
  logic                    slot_switch;
  logic                    start;
  logic                    skip_null;
  logic                    enqueue;
  logic                    start_hash;
  logic                    move;
  logic [ExtSeqBits-1:0]   top_ext_q;
  logic [ExtSeqBits-1:0]   gen_ext_q;
  logic                    top_slot_q;
  logic [EpochBits-1:0]    key_epoch_q;
  logic [EpochBits-1:0]    top_epoch_q;
  logic                    key_flush;
  logic                    top_restart;
  entry_t [FifoDepth-1:0]  fifo_q;
  logic   [FifoDepth-1:0]  fifo_valid_q;
  logic                    fifo_full;
  logic                    fifo_stale;
  logic                    pop;
  logic                    push;
  spare_t                  hole_q;
  spare_t                  demand_q;
  lmg_sec_stream_t         hole_stream_q;
  lmg_sec_stream_t         demand_stream_q;
  logic                    hole_open;
  logic [ExtSeqBits-1:0]   hole_ext;
  logic                    need_hole;
  logic                    hole_fill;
  logic                    demand_fill;
  logic                    need_demand;
  logic                    need_top;
  logic                    issue_valid;
  logic                    issue_ready;
  lmg_sec_req_t            issue_req;
  logic                    ks_valid;
  lmg_sec_req_t            ks_req;
  lmg_sec_stream_t         ks_stream;
  logic                    ks_ready;
  logic                    ks_current;
  logic                    ks_top_stall;
  logic                    first_valid_q;
  logic                    second_valid_q;
  stage_t                  first_q;
  // The last stage keeps neither the ciphertext nor the extended sequence
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                  second_q;
  stage_t                  start_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  lmg_sec_block_t [HashLanes-1:0] hash_blocks;
  lmg_sec_block_t          hash;
  logic                    tag_ok;
  logic                    out_valid_q;
  logic                    out_good_q;
  logic [FlitBits-1:0]     out_data_q;
  logic                    tag_error_q;

  // Extended sequence of an arriving flit, forward from the release point or behind it
  assign in_header = flit_header(rx_in.data);
  assign in_offset = in_header.seq - release_q;
  assign in_ext    = in_offset[SeqBits-1]
                   ? {wrap_q - WrapBits'(in_header.seq > release_q), in_header.seq}
                   : ext_forward(in_header.seq, release_q, wrap_q);

  // Input queue: flits wait here for their keystream, in arrival order
  assign head        = queue_q[read_q];
  assign head_valid  = count_q != '0;
  assign head_header = flit_header(head.flit.data);
  assign head_data   = head.flit.good && head_header.data;
  assign head_null   = head.flit.good && !head_header.data;
  assign head_slot   = head_header.key_slot;
  assign head_ext    = head.ext;
  assign head_slot_ok = slot_valid[head_slot];
  assign head_desc   = head.flit.data[DescOffset*8+:DescBytes*8];

  // Find the keystream of the head flit
  assign top_hit    = head_data && fifo_valid_q[0] && fifo_q[0].req.ext == head_ext
                   && fifo_q[0].req.slot == head_slot;
  assign hole_hit   = head_data && hole_q.valid && hole_q.ext == head_ext && hole_q.slot == head_slot;
  assign demand_hit = head_data && demand_q.valid && demand_q.ext == head_ext && demand_q.slot == head_slot;
  assign head_stream = top_hit ? fifo_q[0].stream : (hole_hit ? hole_stream_q : demand_stream_q);

  assign ahead_of_top    = !ext_before(head_ext, top_ext_q);
  assign fifo_after_head = fifo_valid_q[0] && ext_before(head_ext, fifo_q[0].req.ext);
  assign wait_top    = head_valid && head_data && head_slot_ok && !top_hit && !hole_hit
                    && !demand_hit && ahead_of_top && head_slot == top_slot_q && !fifo_after_head;
  assign slot_switch = head_valid && head_data && head_slot_ok && !top_hit && !hole_hit
                    && !demand_hit && ahead_of_top && head_slot != top_slot_q;
  assign wait_other  = head_valid && head_data && head_slot_ok && !top_hit && !hole_hit
                    && !demand_hit && !wait_top && !slot_switch;

  // Drop a null flit that another flit already follows, to work off a backlog
  assign skip_null = head_valid && head_null && count_q > CountBits'(1);

  // Start one flit per two cycles, since each one takes both hash passes
  assign start      = head_valid && !first_valid_q && !skip_null
                   && (!head_data || !head_slot_ok || top_hit || hole_hit || demand_hit);
  assign start_hash = start && head_data && head_slot_ok;
  assign move       = first_valid_q;

  always_comb begin
    start_stage        = '0;
    start_stage.good   = head.flit.good;
    start_stage.data   = head_data;
    start_stage.reject = head_data && !head_slot_ok;
    start_stage.slot   = head_slot;
    start_stage.ext    = head_ext;
    start_stage.flit   = head.flit.data;
    for (int s = SlotsPerHalf; s < DataSlots; s++) begin
      start_stage.cipher_high[s-SlotsPerHalf] = head.flit.data[slot_bit(s)+:AesBits];
    end
    start_stage.tag_mask = head_stream[0];
    if (start_hash) begin
      for (int s = 0; s < DataSlots; s++) begin
        start_stage.flit[slot_bit(s)+:AesBits] = head.flit.data[slot_bit(s)+:AesBits]
                                               ^ head_stream[s+1];
      end
    end
  end

  // Hash blocks of the pass in progress
  always_comb begin
    if (start_hash) begin
      hash_blocks[0] = gf_order(aad_second(head_desc));
      for (int l = 1; l < HashLanes; l++) begin
        hash_blocks[l] = gf_order(head.flit.data[slot_bit(l-1)+:AesBits]);
      end
    end else begin
      hash_blocks[0] = gf_order(aad_first(first_q.ext, first_q.slot,
                                          first_q.flit[DescOffset*8+:DescBytes*8]));
      for (int l = 1; l < HashLanes - 1; l++) begin
        hash_blocks[l] = gf_order(first_q.cipher_high[l-1]);
      end
      hash_blocks[HashLanes-1] = gf_order(LengthBlock);
    end
  end

  lmg_sec_ghash u_ghash (
    .clk   (clk),
    .first (start_hash),
    .second(move && first_q.data && !first_q.reject),
    .blocks(hash_blocks),
    .powers(powers[start_hash ? head_slot : first_q.slot]),
    .hash  (hash)
  );

  // Keystream requests: the waiting head first, then the oldest hole, then look-ahead
  assign key_flush = reinit || key_change;
  assign hole_open = top_seq != release_seq;
  assign hole_ext  = ext_forward(hole_seq, release_q, wrap_q);
  assign need_demand = wait_other && !(demand_q.requested && demand_q.ext == head_ext
                                       && demand_q.slot == head_slot)
                    && !(hole_q.requested && hole_q.ext == head_ext && hole_q.slot == head_slot);
  assign need_hole = hole_open && ext_before(hole_ext, top_ext_q)
                  && slot_valid[top_slot_q]
                  && !((hole_q.valid || hole_q.requested) && hole_q.ext == hole_ext
                       && hole_q.slot == top_slot_q);
  assign need_top  = slot_valid[top_slot_q]
                  && ext_diff(gen_ext_q, top_ext_q) < DiffBits'(Lookahead)
                  && !ext_before(gen_ext_q, top_ext_q);

  always_comb begin
    issue_req = '{
      ext: gen_ext_q,
      slot: top_slot_q,
      kind: StreamTop,
      key_epoch: key_epoch_q,
      top_epoch: top_epoch_q
    };
    if (need_demand) begin
      issue_req.ext  = head_ext;
      issue_req.slot = head_slot;
      issue_req.kind = StreamDemand;
    end else if (need_hole) begin
      issue_req.ext  = hole_ext;
      issue_req.kind = StreamHole;
    end
  end

  assign issue_valid = !key_flush && !top_restart && !slot_switch
                    && (need_demand || need_hole || need_top);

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

  // Finished streams; look-ahead stalls the generator when its queue is full
  assign ks_current   = ks_req.key_epoch == key_epoch_q && !key_flush;
  assign fifo_full    = fifo_valid_q[FifoDepth-1];
  assign ks_top_stall = ks_valid && ks_current && ks_req.kind == StreamTop
                     && ks_req.top_epoch == top_epoch_q && fifo_full;
  assign ks_ready     = !ks_top_stall;
  assign push         = ks_valid && ks_current && ks_req.kind == StreamTop
                     && ks_req.top_epoch == top_epoch_q && !fifo_full && !top_restart;

  // Restart look-ahead if it blocks a stream that the head flit waits for
  assign top_restart = slot_switch || (ks_top_stall && wait_other && !fifo_stale);

  // Drop look-ahead streams that fell behind
  assign fifo_stale = fifo_valid_q[0] && !top_hit
                   && (ext_before(fifo_q[0].req.ext, top_ext_q)
                       || (wait_top && ext_before(fifo_q[0].req.ext, head_ext)));
  assign pop        = (start && top_hit) || fifo_stale;

  // Release point and its wrap count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
      wrap_q    <= '0;
    end else if (reinit) begin
      release_q <= '0;
      wrap_q    <= '0;
    end else begin
      release_q <= release_seq;
      if (release_seq < release_q) wrap_q <= wrap_q + 1'b1;
    end
  end

  // Input queue; the reorder unit ignores flits that failed the CRC, so they are not kept
  assign enqueue = rx_in.valid && rx_in.good;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else if (reinit) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (enqueue) write_q <= write_q + 1'b1;
      if (start || skip_null) read_q <= read_q + 1'b1;
      count_q <= count_q + CountBits'(enqueue) - CountBits'(start || skip_null);
    end
  end

  always_ff @(posedge clk) begin
    if (enqueue) queue_q[write_q] <= '{flit: rx_in, ext: in_ext};
  end

  // Look-ahead position, epochs and the look-ahead queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_ext_q    <= '0;
      top_slot_q   <= 1'b0;
      key_epoch_q  <= '0;
      top_epoch_q  <= '0;
      fifo_valid_q <= '0;
    end else if (reinit) begin
      gen_ext_q    <= '0;
      top_slot_q   <= 1'b0;
      key_epoch_q  <= key_epoch_q + 1'b1;
      top_epoch_q  <= top_epoch_q + 1'b1;
      fifo_valid_q <= '0;
    end else if (key_change) begin
      key_epoch_q  <= key_epoch_q + 1'b1;
      fifo_valid_q <= '0;
      gen_ext_q    <= top_ext_q;
    end else if (top_restart) begin
      top_epoch_q  <= top_epoch_q + 1'b1;
      fifo_valid_q <= '0;
      if (slot_switch) begin
        top_slot_q <= head_slot;
        gen_ext_q  <= head_ext;
      end else begin
        gen_ext_q <= top_ext_q;
      end
    end else begin
      if (issue_valid && issue_ready && issue_req.kind == StreamTop) begin
        gen_ext_q <= gen_ext_q + 1'b1;
      end else if (ext_before(gen_ext_q, top_ext_q)) begin
        gen_ext_q <= top_ext_q;
      end

      if (pop && push) begin
        fifo_valid_q <= 2'b01;
      end else if (pop) begin
        fifo_valid_q <= {1'b0, fifo_valid_q[1]};
      end else if (push) begin
        fifo_valid_q <= fifo_valid_q[0] ? 2'b11 : 2'b01;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      fifo_q[0] <= push ? '{req: ks_req, stream: ks_stream} : fifo_q[1];
    end else if (push) begin
      fifo_q[fifo_valid_q[0]] <= '{req: ks_req, stream: ks_stream};
    end
  end

  // Move the top past every started or announced sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_ext_q <= '0;
    end else if (reinit) begin
      top_ext_q <= '0;
    end else if (slot_switch) begin
      top_ext_q <= head_ext;
    end else if (start && head_data && ahead_of_top) begin
      top_ext_q <= head_ext + 1'b1;
    end else if ((start || skip_null) && head_null && !ext_before(head_ext, top_ext_q)) begin
      top_ext_q <= head_ext;
    end else if (wait_top && ext_diff(head_ext, top_ext_q) != '0) begin
      top_ext_q <= head_ext;
    end
  end

  // Hole and demand streams
  assign hole_fill   = ks_valid && ks_current && ks_req.kind == StreamHole && hole_q.requested
                    && ks_req.ext == hole_q.ext && ks_req.slot == hole_q.slot
                    && !(issue_valid && issue_ready && issue_req.kind == StreamHole);
  assign demand_fill = ks_valid && ks_current && ks_req.kind == StreamDemand && demand_q.requested
                    && ks_req.ext == demand_q.ext && ks_req.slot == demand_q.slot
                    && !(issue_valid && issue_ready && issue_req.kind == StreamDemand);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hole_q.valid       <= 1'b0;
      hole_q.requested   <= 1'b0;
      hole_q.ext         <= '0;
      hole_q.slot        <= 1'b0;
      demand_q.valid     <= 1'b0;
      demand_q.requested <= 1'b0;
      demand_q.ext       <= '0;
      demand_q.slot      <= 1'b0;
    end else if (key_flush) begin
      hole_q.valid       <= 1'b0;
      hole_q.requested   <= 1'b0;
      demand_q.valid     <= 1'b0;
      demand_q.requested <= 1'b0;
    end else begin
      if (issue_valid && issue_ready && issue_req.kind == StreamHole) begin
        hole_q.valid     <= 1'b0;
        hole_q.requested <= 1'b1;
        hole_q.ext       <= issue_req.ext;
        hole_q.slot      <= issue_req.slot;
      end else if (hole_fill) begin
        hole_q.valid     <= 1'b1;
        hole_q.requested <= 1'b0;
      end
      if (issue_valid && issue_ready && issue_req.kind == StreamDemand) begin
        demand_q.valid     <= 1'b0;
        demand_q.requested <= 1'b1;
        demand_q.ext       <= issue_req.ext;
        demand_q.slot      <= issue_req.slot;
      end else if (demand_fill) begin
        demand_q.valid     <= 1'b1;
        demand_q.requested <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hole_fill) hole_stream_q <= ks_stream;
    if (demand_fill) demand_stream_q <= ks_stream;
  end

  // Decrypt and hash stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else if (reinit) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      first_valid_q  <= start;
      second_valid_q <= move;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      first_q.good        <= start_stage.good;
      first_q.data        <= start_stage.data;
      first_q.reject      <= start_stage.reject;
      first_q.slot        <= start_stage.slot;
      first_q.ext         <= start_stage.ext;
      first_q.flit        <= start_stage.flit;
      first_q.cipher_high <= start_stage.cipher_high;
      first_q.tag_mask    <= start_stage.tag_mask;
    end
    if (move) begin
      second_q.good     <= first_q.good;
      second_q.data     <= first_q.data;
      second_q.reject   <= first_q.reject;
      second_q.slot     <= first_q.slot;
      second_q.ext      <= first_q.ext;
      second_q.flit     <= first_q.flit;
      second_q.tag_mask <= first_q.tag_mask;
    end
  end

  // Compare tags and drop a failing flit like a CRC failure
  assign tag_ok = (gf_order(hash) ^ second_q.tag_mask) == second_q.flit[slot_bit(TagSlot)+:AesBits];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_good_q  <= 1'b0;
      tag_error_q <= 1'b0;
    end else if (reinit) begin
      out_valid_q <= 1'b0;
      out_good_q  <= 1'b0;
      tag_error_q <= 1'b0;
    end else begin
      out_valid_q <= second_valid_q;
      out_good_q  <= second_valid_q && second_q.good
                  && !(second_q.data && (second_q.reject || !tag_ok));
      tag_error_q <= second_valid_q && second_q.data && (second_q.reject || !tag_ok);
    end
  end

  always_ff @(posedge clk) begin
    if (second_valid_q) out_data_q <= second_q.flit;
  end

  assign rx_out    = '{valid: out_valid_q, good: out_good_q, data: out_data_q};
  assign tag_error = tag_error_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) enqueue |-> count_q != CountBits'(QueueDepth)
                   || start || skip_null)
  else $error("lmg_sec_rx: input queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) rx_in.valid |=> !rx_in.valid)
  else $error("lmg_sec_rx: flits closer than one flit slot");
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start)
  else $error("lmg_sec_rx: two starts in a row");
  assert property (@(posedge clk) disable iff (!rst_n) !(push && fifo_full))
  else $error("lmg_sec_rx: look-ahead queue overflow");
`endif

endmodule
