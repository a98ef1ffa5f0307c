// Receive sequence check and reorder buffer

module lmg_rx_reorder
  import lmg_pkg::*;
#(
  parameter bit Sec = 1'b0
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  lmg_rx_flit_t               rx_flit,
  input  logic                       reinit,
  input  logic                       nak_taken,
  input  logic         [        1:0] stage_ready,
  output logic                       out_valid,
  output lmg_body_t                  out_body,
  input  logic                       verdict_pass,
  input  logic         [WindowBits-1:0] peek_seq,
  output logic                       peek_held,
  output logic                       peek_slot,
  output logic                       next_valid,
  output logic                       next_slot,
  output logic         [        1:0] held_slots,
  output logic                       nak_valid,
  output logic         [SeqBits-1:0] nak_seq,
  output logic         [SeqBits-1:0] release_seq,
  output logic                       flit_received,
  output logic                       duplicate,
  output logic                       out_of_window,
  output logic                       nak_sent
);

  localparam int unsigned SlotBits = WindowBits;
  localparam int unsigned BankDepth = WindowFlits / 2;
  localparam int unsigned BankBits = SlotBits - 1;
  localparam int unsigned CountBits = WindowBits + 1;
  localparam logic [SeqBits-1:0] WindowSize = SeqBits'(WindowFlits);
  localparam logic [SeqBits-1:0] BehindStart = SeqBits'((1 << SeqBits) - WindowFlits);

  /* verilator lint_off UNUSEDSIGNAL */  // ACK, NAK and credit fields go to lmg_replay instead
  lmg_flit_t                     flit;
  lmg_header_t                   header;
  /* verilator lint_on UNUSEDSIGNAL */
  lmg_body_t                     body;

  logic        [    SeqBits-1:0] release_q;
  logic        [    SeqBits-1:0] read_q;
  logic        [    SeqBits-1:0] top_q;
  logic        [    SeqBits-1:0] frontier_q;
  logic        [WindowFlits-1:0] held_q;
  logic        [WindowFlits-1:0] held_slot_q;
  logic        [1:0][CountBits-1:0] held_count_q;
  logic                          present_q;
  logic                          check_q;
  logic                          straight_q;
  lmg_body_t                     straight_body_q;
  logic                          nak_pending_q;
  logic        [    SeqBits-1:0] nak_seq_q;
  logic                          renak_q;
  logic                          defer_q;
  logic        [   SlotBits-1:0] defer_slot_q;
  lmg_body_t                     defer_body_q;
  logic                          drain_bank_q;

  logic                          arrival;
  logic                          arrival_data;
  logic                          arrival_null;
  logic        [    SeqBits-1:0] offset;
  logic        [    SeqBits-1:0] read_offset;
  logic        [    SeqBits-1:0] top_offset;
  logic        [    SeqBits-1:0] frontier_offset;
  logic                          in_window;
  logic                          in_check;
  logic                          behind;
  logic                          slot_held;
  logic                          read_held;
  logic                          read_slot;
  logic                          pass;
  logic                          fail;
  logic                          allow;
  logic                          allow_straight;
  logic                          discard;
  logic        [   SlotBits-1:0] discard_slot;
  logic                          discard_key_slot;
  logic                          accept;
  logic                          straight;
  logic                          store;
  logic                          defer;
  logic                          drain;

  logic        [    SeqBits-1:0] release_next;
  logic        [    SeqBits-1:0] read_next;
  logic        [    SeqBits-1:0] top_next;
  logic        [    SeqBits-1:0] frontier_next;
  logic        [    SeqBits-1:0] frontier_advanced;
  logic        [    SeqBits-1:0] frontier_behind;
  logic        [WindowFlits-1:0] held_next;
  logic                          frontier_in_gap;
  logic                          frontier_held;
  logic                          frontier_arriving;
  logic                          nak_slot_free;
  logic                          nak_cancel;
  logic                          renak_arriving;
  logic                          renak_load;
  logic                          nak_load;
  logic                          frontier_step;

  logic        [            1:0] bank_req;
  logic        [            1:0] bank_we;
  logic        [            1:0] bank_read;
  logic        [1:0][BankBits-1:0] bank_addr;
  lmg_body_t   [            1:0] bank_rdata;
  logic                          write_valid;
  logic        [   SlotBits-1:0] write_slot;
  lmg_body_t                     write_body;

  // Decode the arriving flit
  assign flit   = lmg_flit_t'(rx_flit.data);
  assign header = flit.header;

  always_comb begin
    body          = '0;
    body.key_slot = header.key_slot;
    body.cut      = flit.cut;
    body.desc     = flit.desc;
    body.slots    = {flit.slots_high, flit.slots_low};
  end

  // Verdict of the flit presented in the cycle before. Without an in-order check every
  // presentation passes at once, so read and release stay equal.
  assign pass  = Sec ? check_q && verdict_pass : straight || drain;
  assign fail  = Sec && check_q && !verdict_pass;

  // Classify against the window; the flit under check counts as received
  assign arrival         = rx_flit.valid && rx_flit.good && !reinit;
  assign arrival_data    = arrival && header.data;
  assign arrival_null    = arrival && !header.data;
  assign offset          = header.seq - release_q;
  assign read_offset     = read_q - release_q;
  assign top_offset      = top_q - release_q;
  assign frontier_offset = frontier_q - release_q;
  assign in_window       = offset < WindowSize;
  assign in_check        = offset < read_offset;
  assign behind          = offset >= BehindStart;
  assign slot_held       = held_q[header.seq[SlotBits-1:0]];
  assign read_held       = held_q[read_q[SlotBits-1:0]];
  assign read_slot       = held_slot_q[read_q[SlotBits-1:0]];

  assign accept          = arrival_data && in_window && !in_check && !slot_held;

  // Held flits are presented back to back, each verdict one cycle behind its presentation, so
  // read runs up to two ahead of release. A failed verdict presents nothing and discards the
  // presentation behind it. A straight flit waits until no presentation is outstanding, so that
  // a discarded flit is always a drained one and still lies in the RAM.
  assign allow           = !fail;
  assign allow_straight  = !(Sec && present_q) && allow;
  assign straight        = accept && (header.seq == read_q) && (held_q == '0) && allow_straight
                         && stage_ready[header.key_slot];
  assign store           = accept && !straight;
  assign drain           = !reinit && !(defer_q && (defer_slot_q[0] == read_q[0])) && read_held
                         && allow && stage_ready[read_slot];

  // A store into the bank that the drain reads waits one cycle in the defer register. The drain
  // then reads the other bank, and no flit arrives, so the deferred write always goes through.
  // Giving the store priority instead would lock the drain to one flit every other cycle.
  assign defer           = store && drain && (header.seq[0] == read_q[0]);

  // Reorder RAM, two banks by sequence parity
  assign write_valid     = defer_q || (store && !defer);
  assign write_slot      = defer_q ? defer_slot_q : header.seq[SlotBits-1:0];
  assign write_body      = defer_q ? defer_body_q : body;

  // Steer the address by the drain, which never shares a bank with a write, so that the
  // arrival decode reaches only the enables and not the address of every macro
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_read[b] = drain && (read_q[0] == 1'(b));
      bank_we[b]   = write_valid && (write_slot[0] == 1'(b));
      bank_req[b]  = bank_we[b] || bank_read[b];
      bank_addr[b] = bank_read[b] ? read_q[SlotBits-1:1] : write_slot[SlotBits-1:1];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    lmg_ram_1p #(
      .Depth(BankDepth),
      .Width(BodyBits)
    ) u_ram (
      .clk  (clk),
      .req  (bank_req[b]),
      .we   (bank_we[b]),
      .addr (bank_addr[b]),
      .wdata(write_body),
      .rdata(bank_rdata[b])
    );
  end

  // Advance release on a pass. A fail leaves its own slot empty, holds the discarded flit behind
  // it again and rewinds read to release.
  assign discard          = fail && present_q;
  assign discard_slot     = SlotBits'(release_q + 1'b1);
  assign discard_key_slot = held_slot_q[discard_slot];
  assign release_next     = release_q + SeqBits'(pass);
  assign read_next        = fail ? release_q : read_q + SeqBits'(straight || drain);

  always_comb begin
    held_next = held_q;
    if (store) begin
      held_next[header.seq[SlotBits-1:0]] = 1'b1;
    end
    if (drain) begin
      held_next[read_q[SlotBits-1:0]] = 1'b0;
    end
    if (discard) begin
      held_next[discard_slot] = 1'b1;
    end
  end

  // Move top past new data and past null flits
  always_comb begin
    top_next = top_q;
    if (accept && (offset >= top_offset)) begin
      top_next = header.seq + 1'b1;
    end else if (arrival_null && (offset <= WindowSize) && (offset > top_offset)) begin
      top_next = header.seq;
    end
  end

  // A failed flit is NAKed again ahead of the frontier. The frontier itself stays, so that no
  // hole it has passed is NAKed twice.
  assign renak_arriving = renak_q && accept && (header.seq == release_q);
  assign renak_load = renak_q && !renak_arriving && nak_slot_free;

  // Walk the NAK frontier through the gap
  assign frontier_in_gap = frontier_offset < top_offset;
  assign frontier_held = held_q[frontier_q[SlotBits-1:0]];
  assign frontier_arriving = accept && (header.seq == frontier_q);
  // Withdraw an offered NAK whose flit arrives before a header takes it. The offer is combinational
  // so that a header built in the arrival cycle already carries an ACK instead.
  assign nak_cancel = nak_pending_q && arrival_data && (header.seq == nak_seq_q);
  assign nak_slot_free = !nak_pending_q || nak_taken || nak_cancel;
  assign nak_load = frontier_in_gap && !frontier_held && !frontier_arriving && nak_slot_free
                  && !renak_q;
  assign frontier_step = frontier_in_gap
                       && (frontier_held || frontier_arriving || (nak_slot_free && !renak_q));
  assign frontier_advanced = frontier_q + SeqBits'(frontier_step);
  assign frontier_behind = frontier_advanced - read_next;
  assign frontier_next = (frontier_behind[SeqBits-1] && !fail) ? read_next : frontier_advanced;

  // Sequence state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q     <= '0;
      read_q        <= '0;
      top_q         <= '0;
      frontier_q    <= '0;
      held_q        <= '0;
      present_q     <= 1'b0;
      check_q       <= 1'b0;
      straight_q    <= 1'b0;
      nak_pending_q <= 1'b0;
      nak_seq_q     <= '0;
      renak_q       <= 1'b0;
      defer_q       <= 1'b0;
    end else if (reinit) begin
      release_q     <= '0;
      read_q        <= '0;
      top_q         <= '0;
      frontier_q    <= '0;
      held_q        <= '0;
      present_q     <= 1'b0;
      check_q       <= 1'b0;
      straight_q    <= 1'b0;
      nak_pending_q <= 1'b0;
      nak_seq_q     <= '0;
      renak_q       <= 1'b0;
      defer_q       <= 1'b0;
    end else begin
      defer_q    <= defer;
      release_q  <= release_next;
      read_q     <= read_next;
      top_q      <= top_next;
      frontier_q <= frontier_next;
      held_q     <= held_next;
      present_q  <= straight || drain;
      check_q    <= out_valid;
      straight_q <= straight;
      if (renak_load) begin
        nak_pending_q <= 1'b1;
        nak_seq_q     <= release_q;
      end else if (nak_load) begin
        nak_pending_q <= 1'b1;
        nak_seq_q     <= frontier_q;
      end else if (nak_taken || nak_cancel) begin
        nak_pending_q <= 1'b0;
      end
      if (fail) begin
        renak_q <= 1'b1;
      end else if (renak_load || renak_arriving) begin
        renak_q <= 1'b0;
      end
    end
  end

  // Key slot of every held flit, and the number held per slot
  always_ff @(posedge clk) begin
    if (store) begin
      held_slot_q[header.seq[SlotBits-1:0]] <= header.key_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= '0;
    end else if (reinit) begin
      held_count_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        held_count_q[k] <= held_count_q[k] + CountBits'(store && header.key_slot == 1'(k))
                         + CountBits'(discard && discard_key_slot == 1'(k))
                         - CountBits'(drain && read_slot == 1'(k));
      end
    end
  end

  // Hold a straight flit for the in-order stage, and a deferred store for its bank
  always_ff @(posedge clk) begin
    if (straight) begin
      straight_body_q <= body;
    end
    if (defer) begin
      defer_slot_q <= header.seq[SlotBits-1:0];
      defer_body_q <= body;
    end
    if (drain) begin
      drain_bank_q <= read_q[0];
    end
  end

  assign out_valid = present_q && !fail;
  assign out_body  = straight_q ? straight_body_q : bank_rdata[drain_bank_q];

  // Outputs
  assign peek_held     = held_q[peek_seq];
  assign peek_slot     = held_slot_q[peek_seq];
  assign next_valid    = read_held || (accept && (header.seq == read_q));
  assign next_slot     = read_held ? read_slot : header.key_slot;
  assign held_slots[0] = held_count_q[0] != '0;
  assign held_slots[1] = held_count_q[1] != '0;
  assign nak_valid     = nak_pending_q && !nak_cancel;
  assign nak_seq       = nak_seq_q;
  assign release_seq   = release_q;
  assign flit_received = arrival_data;
  assign duplicate     = arrival_data && ((in_window && (slot_held || in_check)) || behind);
  assign out_of_window = arrival_data && !in_window && !behind;
  assign nak_sent      = nak_taken && nak_pending_q;

`ifndef SYNTHESIS
  // Flits arrive at most every other cycle
  assert property (@(posedge clk) disable iff (!rst_n) rx_flit.valid |=> !rx_flit.valid)
  else $error("lmg_rx_reorder: flits on consecutive cycles");

  // Pointer order release <= read <= release + 2, release <= frontier <= top <= release + 256
  assert property (@(posedge clk) disable iff (!rst_n) top_offset <= WindowSize)
  else $error("lmg_rx_reorder: top beyond the window");

  assert property (@(posedge clk) disable iff (!rst_n) frontier_offset <= top_offset)
  else $error("lmg_rx_reorder: NAK frontier beyond top");

  assert property (@(posedge clk) disable iff (!rst_n) read_offset <= SeqBits'(2)
                   && read_offset <= top_offset)
  else $error("lmg_rx_reorder: read pointer out of range");

  // Read runs ahead of release by the presentations that wait for their verdicts
  assert property (@(posedge clk) disable iff (!rst_n) read_offset == (Sec
                   ? SeqBits'(present_q) + SeqBits'(check_q) : '0))
  else $error("lmg_rx_reorder: read ahead of release by %0d with %0d flits under check",
              read_offset, 32'(present_q) + 32'(check_q));

  // Release moves only on a passing verdict
  assert property (@(posedge clk) disable iff (!rst_n) !reinit && release_next != release_q |-> pass)
  else $error("lmg_rx_reorder: release moved without a pass");

  // Held flits lie in the window
  assert property (@(posedge clk) disable iff (!rst_n) store |-> in_window && !slot_held)
  else $error("lmg_rx_reorder: store outside the window or into a held slot");

  // One access per bank and one presentation per cycle
  assert property (@(posedge clk) disable iff (!rst_n) !(straight && drain))
  else $error("lmg_rx_reorder: straight flit and drain together");

  assert property (@(posedge clk) disable iff (!rst_n)
    !(write_valid && drain && (write_slot[0] == read_q[0])))
  else $error("lmg_rx_reorder: write and drain in one bank");

  assert property (@(posedge clk) disable iff (!rst_n) !(defer_q && store))
  else $error("lmg_rx_reorder: store while a deferred store waits");

  assert property (@(posedge clk) disable iff (!rst_n) straight |-> !(Sec && present_q))
  else $error("lmg_rx_reorder: straight flit behind an outstanding presentation");

  // A discarded presentation is a drained flit, whose slot nothing else writes meanwhile
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> !straight_q
                   && !held_q[discard_slot] && read_offset == SeqBits'(2))
  else $error("lmg_rx_reorder: discarded presentation not a drained flit behind the failed one");

  assert property (@(posedge clk) disable iff (!rst_n) discard && store |->
                   header.seq[SlotBits-1:0] != discard_slot)
  else $error("lmg_rx_reorder: store into the slot of a discarded flit");

  // A deferred store is held and never the flit at read
  assert property (@(posedge clk) disable iff (!rst_n)
    defer_q |-> held_q[defer_slot_q] && (defer_slot_q != read_q[SlotBits-1:0]))
  else $error("lmg_rx_reorder: deferred store not held or wanted by the drain");

  assert property (@(posedge clk) disable iff (!rst_n) fail |-> !straight && !drain)
  else $error("lmg_rx_reorder: presentation in the cycle of a failed verdict");

  // Held counts match the held map
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(held_count_q[0]) + 32'(held_count_q[1]) == 32'($countones(held_q)))
  else $error("lmg_rx_reorder: held counts per key slot do not match the held map");

  // NAK handshake, held stable until taken
  assert property (@(posedge clk) disable iff (!rst_n) nak_taken |-> nak_pending_q)
  else $error("lmg_rx_reorder: NAK taken while none offered");

  assert property (@(posedge clk) disable iff (!rst_n)
    nak_pending_q && !nak_taken && !nak_cancel && !reinit |=> nak_pending_q && $stable(
    nak_seq_q
  ))
  else $error("lmg_rx_reorder: offered NAK changed before it was taken");

  // An offered NAK never names a held flit
  assert property (@(posedge clk) disable iff (!rst_n)
    nak_pending_q |-> !held_q[nak_seq_q[SlotBits-1:0]])
  else $error("lmg_rx_reorder: NAK offered for a held flit");

  // Sequence of every stored flit and of the flit presented
  logic [SeqBits-1:0] check_slot_seq  [WindowFlits];
  logic [SeqBits-1:0] check_out_seq_q;
  logic [SeqBits-1:0] check_delivered_q;

  always_ff @(posedge clk) begin
    if (store) begin
      check_slot_seq[header.seq[SlotBits-1:0]] <= header.seq;
    end
    if (straight) begin
      check_out_seq_q <= header.seq;
    end else if (drain) begin
      check_out_seq_q <= check_slot_seq[read_q[SlotBits-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_delivered_q <= '0;
    end else if (reinit) begin
      check_delivered_q <= '0;
    end else if (Sec ? pass : out_valid) begin
      check_delivered_q <= check_delivered_q + 1'b1;
    end
  end

  // Presentation n after reset or re-initialization, counting passes and the flit under check,
  // is sequence n
  a_deliver_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> check_out_seq_q == check_delivered_q + SeqBits'(Sec && check_q))
  else $error("lmg_rx_reorder: sequence %0d presented as delivery %0d", check_out_seq_q,
              check_delivered_q + SeqBits'(Sec && check_q));

  a_release_counts_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_q == check_delivered_q + SeqBits'(!Sec && out_valid))
  else $error("lmg_rx_reorder: release does not match the passing deliveries");

  // A held flit at read drains within three cycles while the stage is ready for it
  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (read_held && stage_ready[read_slot] && !fail && !drain && !reinit) [* 2] |=>
    drain || reinit || fail || !stage_ready[read_slot] || !read_held)
  else $error("lmg_rx_reorder: held flit at read not drained");
`endif

endmodule
