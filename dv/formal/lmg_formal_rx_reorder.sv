// Formal harness of the receive reorder unit

module lmg_formal_rx_reorder
  import lmg_pkg::*;
#(
  parameter bit Sec = 1'b0
) (
  input logic         clk,
  input logic         rst_n,
  input lmg_rx_flit_t rx_flit,
  input logic         reinit,
  input logic         nak_taken,
  input logic [1:0]   stage_ready,
  input logic         verdict_pass,
  input logic [WindowBits-1:0] peek_seq
);

  lmg_flit_t          flit;
  logic               out_valid;
  lmg_body_t          out_body;
  logic [SeqBits-1:0] release_seq;
  logic               first_q = 1'b1;
  logic               valid_q;
  logic [SeqBits-1:0] delivered_q;
  logic               check_q;
  logic               pass;
  logic [SeqBits-1:0] expected_seq;

  assign flit = lmg_flit_t'(rx_flit.data);

  lmg_rx_reorder #(
    .Sec(Sec)
  ) u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_flit      (rx_flit),
    .reinit       (reinit),
    .nak_taken    (nak_taken),
    .stage_ready  (stage_ready),
    .out_valid    (out_valid),
    .out_body     (out_body),
    .verdict_pass (verdict_pass),
    .peek_seq     (peek_seq),
    .peek_held    (),
    .peek_slot    (),
    .next_valid   (),
    .next_slot    (),
    .held_slots   (),
    .nak_valid    (),
    .nak_seq      (),
    .release_seq  (release_seq),
    .flit_received(),
    .duplicate    (),
    .out_of_window(),
    .nak_sent     ()
  );

  // Start in reset
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assume property (@(posedge clk) !first_q || !rst_n);

  // Flits arrive at most every other cycle
  always_ff @(posedge clk) begin
    valid_q <= rx_flit.valid;
  end

  assume property (@(posedge clk) !(valid_q && rx_flit.valid));

  // Slot 0 of every flit carries its sequence, with the mark bit clear
  assume property (@(posedge clk) flit.slots_low[0][SeqBits:0] == {1'b0, flit.header.seq});

  // The verdict is a free input, sampled one cycle after each presentation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else if (reinit) begin
      check_q <= 1'b0;
    end else begin
      check_q <= out_valid;
    end
  end

  assign pass = Sec ? check_q && verdict_pass : out_valid;

  // Count passing deliveries since reset or re-initialization
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_q <= '0;
    end else if (reinit) begin
      delivered_q <= '0;
    end else if (pass) begin
      delivered_q <= delivered_q + 1'b1;
    end
  end

  // Presentation n, counting passes and the flit in its verdict cycle, carries sequence n,
  // unless it was read from an untracked RAM word
  assign expected_seq = delivered_q + SeqBits'(Sec && check_q);

  assert property (@(posedge clk)
    !out_valid || out_body.slots[0][SeqBits] || (out_body.slots[0][SeqBits-1:0] == expected_seq));

  // Release moves only on a pass: the ACK point counts the passing deliveries. Without the
  // check a presentation passes as it is made.
  assert property (@(posedge clk)
    !rst_n || (release_seq == delivered_q + SeqBits'(!Sec && out_valid)));

  // A held flit at read drains within three cycles while the stage is ready for it
  logic [1:0] blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= '0;
    end else if (u_dut.read_held && stage_ready[u_dut.read_slot] && !u_dut.fail && !u_dut.drain
                 && !reinit) begin
      blocked_q <= blocked_q + 1'b1;
    end else begin
      blocked_q <= '0;
    end
  end

  assert property (@(posedge clk)
    !rst_n || !u_dut.read_held || !stage_ready[u_dut.read_slot] || u_dut.fail || reinit
    || u_dut.drain || (blocked_q < 2'd2));

  // Strengthen the induction with the state behind each delivery. Each bank tracks one word.
  logic [1:0][WindowBits-1:0] tracked_slot;
  logic [1:0][   SeqBits:0]   tracked_word;
  logic [1:0][   SeqBits-1:0] tracked_offset;
  logic [   SeqBits:0]        deferred_word;
  logic [   SeqBits-1:0]      deferred_offset;
  lmg_body_t                  drained_body;

  assign tracked_slot[0]   = {u_dut.g_bank[0].u_ram.tracked_addr_q, 1'b0};
  assign tracked_slot[1]   = {u_dut.g_bank[1].u_ram.tracked_addr_q, 1'b1};
  assign tracked_word[0]   = u_dut.g_bank[0].u_ram.tracked_word_q[SeqBits:0];
  assign tracked_word[1]   = u_dut.g_bank[1].u_ram.tracked_word_q[SeqBits:0];
  assign tracked_offset[0] = tracked_word[0][SeqBits-1:0] - release_seq;
  assign tracked_offset[1] = tracked_word[1][SeqBits-1:0] - release_seq;
  assign deferred_word     = u_dut.defer_body_q.slots[0][SeqBits:0];
  assign deferred_offset   = deferred_word[SeqBits-1:0] - release_seq;
  assign drained_body      = u_dut.bank_rdata[u_dut.drain_bank_q];

  assert property (@(posedge clk)
    !(u_dut.present_q && u_dut.straight_q) ||
    (u_dut.straight_body_q.slots[0][SeqBits:0] == {1'b0, expected_seq}));

  assert property (@(posedge clk)
    !(u_dut.present_q && !u_dut.straight_q) || drained_body.slots[0][SeqBits] ||
    (drained_body.slots[0][SeqBits:0] == {1'b0, expected_seq}));

  // A held slot that is not waiting in the defer register is in its bank
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assert property (@(posedge clk)
      !u_dut.held_q[tracked_slot[b]] ||
      (u_dut.defer_q && (u_dut.defer_slot_q == tracked_slot[b])) ||
      (!tracked_word[b][SeqBits] && (tracked_word[b][WindowBits-1:0] == tracked_slot[b]) &&
       (tracked_offset[b] < SeqBits'(WindowFlits))));
  end

  // A deferred store carries the sequence of its slot, inside the window
  assert property (@(posedge clk)
    !rst_n || !u_dut.defer_q ||
    (u_dut.held_q[u_dut.defer_slot_q] && !deferred_word[SeqBits] &&
     (deferred_word[WindowBits-1:0] == u_dut.defer_slot_q) &&
     (deferred_offset < SeqBits'(WindowFlits))));

  // Read runs ahead of release by the presented flits that wait for their verdicts, and the slots
  // of those flits are empty. A presentation behind another one with the check is a drained
  // flit, whose word is still in its bank for a withdrawal.
  assert property (@(posedge clk)
    !rst_n || (u_dut.read_q == release_seq + (Sec
               ? SeqBits'(u_dut.present_q) + SeqBits'(u_dut.check_q) : '0)));

  assert property (@(posedge clk)
    !rst_n || !Sec || !(u_dut.present_q && u_dut.check_q) || !u_dut.straight_q);

  assert property (@(posedge clk) !rst_n || (check_q == u_dut.check_q));

  assert property (@(posedge clk)
    !rst_n || !Sec || !(u_dut.present_q || u_dut.check_q) ||
    !u_dut.held_q[release_seq[WindowBits-1:0]]);

  assert property (@(posedge clk)
    !rst_n || !Sec || !(u_dut.present_q && u_dut.check_q) ||
    !u_dut.held_q[WindowBits'(release_seq + 1'b1)]);

  for (genvar b = 0; b < 2; b++) begin : g_behind
    assert property (@(posedge clk)
      !rst_n || !Sec || !(u_dut.present_q && u_dut.check_q) ||
      (tracked_slot[b] != WindowBits'(release_seq + 1'b1)) ||
      (tracked_word[b] == {1'b0, release_seq + 1'b1}));
  end

endmodule

// Reorder RAM abstraction
//
// Only the word at one free constant address is stored. A read of any other word returns free
// data with the mark bit (word bit SeqBits) set, so the harness checks exactly the deliveries
// that come through the tracked word or the straight path. Every address is covered because the
// tracked address is free.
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

  localparam int unsigned MarkBit = lmg_pkg::SeqBits;

  (* anyseq *) logic [Width-1:0] other_word;
  logic [AddrBits-1:0] tracked_addr_q;
  logic [   Width-1:0] tracked_word_q;
  logic [   Width-1:0] marked_word;

  // Hold the tracked address from its free initial value
  always_ff @(posedge clk) begin
    tracked_addr_q <= tracked_addr_q;
  end

  always_comb begin
    marked_word          = other_word;
    marked_word[MarkBit] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (req && we && (addr == tracked_addr_q)) begin
      tracked_word_q <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (req && !we) begin
      rdata <= (addr == tracked_addr_q) ? tracked_word_q : marked_word;
    end
  end

endmodule
