// Replay buffer proof harness

module lmg_formal_replay
  import lmg_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           new_valid,
    input lmg_body_t      new_body,
    input lmg_rx_ctl_t    rx_ctl,
    input lmg_rx_adv_t    adv,
    input lmg_link_ctl_t  link,
    input lmg_port_ctrl_t ctrl
);

  typedef logic [SeqBits-1:0] seq_t;
  typedef logic [WindowBits-1:0] index_t;

  logic         past_valid = 1'b0;
  lmg_tx_flit_t new_flit;
  logic         new_ready;
  logic         nak_taken;
  lmg_half_t    tx_half;
  seq_t         ack_point;
  logic         retrain_request;
  logic         flit_sent;
  logic         replay;
  logic         go_back_n;
  logic         timer_expiry;
  logic         nak_received;

  seq_t         watch_seq;
  seq_t         ref_ack_q;
  seq_t         ref_next_q;
  seq_t         ack_offset;
  logic         ref_ack_moves;
  logic         watch_held;
  logic         watch_held_q;
  logic         new_go;
  lmg_header_t  out_header;
  seq_t         out_tag;
  logic         ram_write;
  index_t       ram_addr;
  seq_t         ram_tag;

  // New flits come in sequence, each tagged with its own sequence in slot 0
  always_comb begin
    new_flit                          = '{valid: new_valid, seq: ref_next_q, body: new_body};
    new_flit.body.slots[0][SeqBits-1:0] = ref_next_q;
  end

  lmg_replay u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .new_flit       (new_flit),
      .new_ready      (new_ready),
      .rx_ctl         (rx_ctl),
      .adv            (adv),
      .nak_taken      (nak_taken),
      .link           (link),
      .ctrl           (ctrl),
      .tx_half        (tx_half),
      .ack_point      (ack_point),
      .retrain_request(retrain_request),
      .flit_sent      (flit_sent),
      .replay         (replay),
      .go_back_n      (go_back_n),
      .timer_expiry   (timer_expiry),
      .nak_received   (nak_received)
  );

  // Start in reset. The watched sequence has no reset, so it is a free constant.
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    watch_seq  <= watch_seq;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end
    assume (u_dut.u_ram.watch_addr == index_t'(watch_seq));
  end

  // Reference window [ack, next): an ACK of s in (ack, next] moves ack to s
  assign new_go        = new_valid && new_ready;
  assign ack_offset    = rx_ctl.header.ack_seq - ref_ack_q;
  assign ref_ack_moves = rx_ctl.valid && (rx_ctl.header.ack_type == AckAck) &&
                         (ack_offset != '0) && (ack_offset <= seq_t'(ref_next_q - ref_ack_q));
  assign watch_held    = seq_t'(watch_seq - ref_ack_q) < seq_t'(ref_next_q - ref_ack_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ack_q    <= '0;
      ref_next_q   <= '0;
      watch_held_q <= 1'b0;
    end else begin
      watch_held_q <= watch_held;
      if (link.reinit) begin
        ref_ack_q  <= '0;
        ref_next_q <= '0;
      end else begin
        if (ref_ack_moves) begin
          ref_ack_q <= rx_ctl.header.ack_seq;
        end
        if (new_go) begin
          ref_next_q <= ref_next_q + 1'b1;
        end
      end
    end
  end

  // Observed RAM writes and first halves
  assign ram_write  = u_dut.u_ram.req && u_dut.u_ram.we;
  assign ram_addr   = u_dut.u_ram.addr;
  assign ram_tag    = u_dut.u_ram.wdata[SeqBits-1:0];
  assign out_header = lmg_header_t'(tx_half.data[HeaderBytes*8-1:0]);
  assign out_tag    = tx_half.data[Slot0Offset*8+:SeqBits];

  // The RAM has no reset, so its invariant holds in reset too
  always_comb begin
    assert (!u_dut.u_ram.read_watch ||
            (u_dut.u_ram.rdata[SeqBits-1:0] == u_dut.u_ram.watch_word[SeqBits-1:0]));
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      assert (ack_point == ref_ack_q);
      assert (u_dut.next_seq_q == ref_next_q);
      assert (32'(seq_t'(ref_next_q - ref_ack_q)) <= WindowFlits);

      // The slot of an unacknowledged flit is written by nothing else
      assert (!(watch_held && ram_write && (ram_addr == index_t'(watch_seq)) &&
                (ram_tag != watch_seq)));

      // A replay of the watched flit goes out while it is held, with its own data
      if (tx_half.valid && !tx_half.second && replay && (out_header.seq == watch_seq)) begin
        assert (watch_held_q);
        assert (out_header.data);
        assert (out_tag == watch_seq);
      end

      // Invariants the induction step needs
      assert (!watch_held || (u_dut.u_ram.watch_word[SeqBits-1:0] == watch_seq));
      assert (!u_dut.replay_sel_q || !u_dut.first_out_q);
      assert (!u_dut.replay_sel_q || (u_dut.u_ram.read_addr == index_t'(u_dut.replay_seq_q)));
      assert (!(u_dut.replay_sel_q && (u_dut.u_ram.read_addr == u_dut.u_ram.watch_addr)) ||
              u_dut.u_ram.read_watch);

      // The NAK queue takes no insert while full or as a duplicate
      assert (!(u_dut.u_nak_queue.insert && (u_dut.u_nak_queue.full ||
                                             u_dut.u_nak_queue.op_hit)));
      assert (32'(u_dut.queue_used) <= NakQueueDepth);
    end
  end

endmodule

// Stand-in for the RAM wrapper in this proof. It keeps the word of one free address exactly and
// returns a free value for every other address, so the proof covers every address at once.
module lmg_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    input  logic                req,
    input  logic                we,
    input  logic [AddrBits-1:0] addr,
    input  logic [   Width-1:0] wdata,
    output logic [   Width-1:0] rdata
);

  logic [AddrBits-1:0] watch_addr;
  logic [   Width-1:0] watch_word;
  logic [   Width-1:0] other_word;
  logic [AddrBits-1:0] read_addr;
  logic                read_watch = 1'b0;

  // Hold the watched address, free from the first cycle
  always_ff @(posedge clk) begin
    watch_addr <= watch_addr;
  end

  always_ff @(posedge clk) begin
    if (req && we && (addr == watch_addr)) begin
      watch_word <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (req && !we) begin
      rdata <= (addr == watch_addr) ? watch_word : other_word;
    end
  end

  // Remember the last read, and whether rdata still equals the watched word
  always_ff @(posedge clk) begin
    if (req && !we) begin
      read_addr  <= addr;
      read_watch <= (addr == watch_addr);
    end else if (req && we && (addr == watch_addr)) begin
      read_watch <= 1'b0;
    end
  end

endmodule
