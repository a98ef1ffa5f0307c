// NAK queue proof harness

module lmg_formal_nak_queue
  import lmg_pkg::*;
#(
    // Prove the order invariants, else take them as proved and prove the entries
    parameter bit OrderPart = 1'b1,
    // Entries a trim drops in this order task, or -1 for every cycle without a trim or with a clear
    parameter int TrimDrop  = -1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input logic                 trim,
    input logic [SeqBits-1:0]   trim_seq,
    input logic [SeqBits-1:0]   op_seq,
    input logic                 insert,
    input logic                 rearm,
    input logic                 sent,
    input logic [SeqBits-1:0]   sent_seq,
    input logic [SeqBits-1:0]   ack_start
);

  localparam int unsigned UsedBits = $clog2(NakQueueDepth + 1);

  typedef logic [SeqBits-1:0] seq_t;

  logic                past_valid = 1'b0;
  seq_t                ack_point;
  logic                op_hit;
  logic                full;
  logic                pick_valid;
  seq_t                pick_seq;
  logic [UsedBits-1:0] used;

  seq_t                watch_seq;
  logic                watch_in_q;
  logic                watch_sent_q;
  logic                watch_sent_flag;
  logic [UsedBits-1:0] watch_copies;
  logic                watch_entry_sent;
  logic                picked_watch;
  logic                passed_watch;
  logic                order_ok;

  lmg_replay_nak_queue u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ack_point (ack_point),
      .clear     (clear),
      .trim      (trim),
      .trim_seq  (trim_seq),
      .op_seq    (op_seq),
      .insert    (insert),
      .rearm     (rearm),
      .sent      (sent),
      .sent_seq  (sent_seq),
      .op_hit    (op_hit),
      .full      (full),
      .pick_valid(pick_valid),
      .pick_seq  (pick_seq),
      .used      (used)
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
  end

  // Move the ACK point only on a trim, and anywhere on a clear, as lmg_replay does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_point <= ack_start;
    end else if (clear) begin
      ack_point <= ack_start;
    end else if (trim) begin
      ack_point <= trim_seq;
    end
  end

  // Keep to the caller rules of lmg_replay
  always_comb begin
    if (rst_n) begin
      assume (!(insert && (full || op_hit)));
      assume (!(insert && trim));
      assume (!insert || (seq_t'(op_seq - ack_point) < seq_t'(WindowFlits)));
      assume (!trim || (seq_t'(trim_seq - ack_point) != '0));
      assume (!trim || (seq_t'(trim_seq - ack_point) <= seq_t'(WindowFlits)));
    end
  end

  // Split the order part into tasks, because one induction step over every trim is too slow for
  // the solvers. The tasks together cover every cycle, since a trim drops 0 to NakQueueDepth
  // entries, so what each of them proves holds for the queue.
  always_comb begin
    if (rst_n && OrderPart) begin
      if (TrimDrop < 0) begin
        assume (!trim || clear);
      end else begin
        assume (!insert && !clear);
        assume (!trim || (32'(u_dut.trim_count) == TrimDrop));
      end
    end
  end

  // Reference for the watched sequence: queued, and its sent flag
  always_comb begin
    watch_sent_flag = watch_sent_q;
    if (sent && (sent_seq == watch_seq)) begin
      watch_sent_flag = 1'b1;
    end
    if (rearm && (op_seq == watch_seq)) begin
      watch_sent_flag = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_in_q   <= 1'b0;
      watch_sent_q <= 1'b0;
    end else if (clear) begin
      watch_in_q   <= 1'b0;
      watch_sent_q <= 1'b0;
    end else if (trim) begin
      if (seq_t'(watch_seq - ack_point) < seq_t'(trim_seq - ack_point)) begin
        watch_in_q <= 1'b0;
      end
      watch_sent_q <= watch_sent_flag;
    end else if (insert && (op_seq == watch_seq)) begin
      watch_in_q   <= 1'b1;
      watch_sent_q <= 1'b0;
    end else begin
      watch_sent_q <= watch_sent_flag;
    end
  end

  // Count the copies of the watched sequence
  always_comb begin
    watch_copies     = '0;
    watch_entry_sent = 1'b0;
    for (int unsigned i = 0; i < NakQueueDepth; i++) begin
      if (u_dut.entry_q[i].valid && (u_dut.entry_q[i].seq == watch_seq)) begin
        watch_copies     = watch_copies + 1'b1;
        watch_entry_sent = u_dut.entry_q[i].sent;
      end
    end
  end

  // Find whether the pick is the watched entry, or passes over it
  assign picked_watch = pick_valid && (pick_seq == watch_seq);
  assign passed_watch = pick_valid &&
                        (seq_t'(watch_seq - ack_point) < seq_t'(pick_seq - ack_point));

  // Check the order: packed from the head, in sequence order, inside the window
  always_comb begin
    order_ok = 1'b1;
    for (int unsigned i = 0; i < NakQueueDepth; i++) begin
      if (u_dut.entry_q[i].valid &&
          (seq_t'(u_dut.entry_q[i].seq - ack_point) >= seq_t'(WindowFlits))) begin
        order_ok = 1'b0;
      end
      if (i > 0) begin
        if (u_dut.entry_q[i].valid && !u_dut.entry_q[i-1].valid) begin
          order_ok = 1'b0;
        end
        if (u_dut.entry_q[i].valid &&
            (seq_t'(u_dut.entry_q[i-1].seq - ack_point) >=
             seq_t'(u_dut.entry_q[i].seq - ack_point))) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  // Order part: the order invariants and the counters
  always_comb begin
    if (rst_n && OrderPart) begin
      assert (order_ok);
      assert (32'(used) <= NakQueueDepth);
      assert (full == (32'(used) == NakQueueDepth));
    end
  end

  // Entry part: no loss, no duplicate and no corrupted entry. The order invariants proved by the
  // order tasks are assumed. The watched sequence is free, so each property covers every sequence.
  always_comb begin
    if (rst_n && !OrderPart) begin
      assume (order_ok);
      assert (watch_copies == UsedBits'(watch_in_q));
      assert (!watch_in_q || (watch_entry_sent == watch_sent_q));
      assert (!picked_watch || (watch_in_q && !watch_sent_q));
      assert (!(watch_in_q && !watch_sent_q) || (pick_valid && !passed_watch));
    end
  end

  // Reach a full queue, a trim of all of it, and a replay pick of the watched entry
  always_comb begin
    if (rst_n && !OrderPart) begin
      cover (full);
      cover (full && trim && (32'(u_dut.trim_count) == NakQueueDepth));
      cover (full && picked_watch && (pick_seq != u_dut.entry_q[0].seq));
    end
  end

endmodule
