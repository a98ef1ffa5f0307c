// Lamongan-LL replay NAK queue

module lmg_replay_nak_queue
  import lmg_pkg::*;
#(
    localparam int unsigned UsedBits = $clog2(NakQueueDepth + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [ SeqBits-1:0] ack_point,
    input  logic                clear,
    input  logic                trim,
    input  logic [ SeqBits-1:0] trim_seq,
    input  logic [ SeqBits-1:0] op_seq,
    input  logic                insert,
    input  logic                rearm,
    input  logic                sent,
    input  logic [ SeqBits-1:0] sent_seq,
    output logic                op_hit,
    output logic                full,
    output logic                pick_valid,
    output logic [ SeqBits-1:0] pick_seq,
    output logic [UsedBits-1:0] used
);

  typedef logic [SeqBits-1:0] seq_t;

  typedef struct packed {
    logic valid;
    logic sent;
    seq_t seq;
  } entry_t;

  entry_t entry_q[NakQueueDepth];
  entry_t flagged[NakQueueDepth];
  entry_t entry_d[NakQueueDepth];
  seq_t entry_offset[NakQueueDepth];
  seq_t op_offset;
  seq_t trim_offset;
  logic [UsedBits-1:0] trim_count;
  logic [UsedBits-1:0] insert_pos;

  // Compare every entry with the operation and the ACK, as distances from the ACK point
  assign op_offset   = op_seq - ack_point;
  assign trim_offset = trim_seq - ack_point;

  always_comb begin
    op_hit     = 1'b0;
    trim_count = '0;
    insert_pos = '0;
    used       = '0;
    for (int unsigned i = 0; i < NakQueueDepth; i++) begin
      entry_offset[i] = entry_q[i].seq - ack_point;
      if (entry_q[i].valid) begin
        used = used + 1'b1;
        if (entry_q[i].seq == op_seq) begin
          op_hit = 1'b1;
        end
        if (entry_offset[i] < trim_offset) begin
          trim_count = trim_count + 1'b1;
        end
        if (entry_offset[i] < op_offset) begin
          insert_pos = insert_pos + 1'b1;
        end
      end
    end
  end

  assign full = entry_q[NakQueueDepth-1].valid;

  // Pick the oldest entry not yet replayed
  always_comb begin
    pick_valid = 1'b0;
    pick_seq   = '0;
    for (int i = NakQueueDepth - 1; i >= 0; i--) begin
      if (entry_q[i].valid && !entry_q[i].sent) begin
        pick_valid = 1'b1;
        pick_seq   = entry_q[i].seq;
      end
    end
  end

  // Update sent flags in place
  always_comb begin
    for (int unsigned i = 0; i < NakQueueDepth; i++) begin
      flagged[i] = entry_q[i];
      if (sent && entry_q[i].seq == sent_seq) begin
        flagged[i].sent = 1'b1;
      end
      if (rearm && entry_q[i].seq == op_seq) begin
        flagged[i].sent = 1'b0;
      end
    end
  end

  // Trim the passed prefix or insert in sequence order
  always_comb begin
    for (int unsigned i = 0; i < NakQueueDepth; i++) begin
      entry_d[i] = flagged[i];
      if (clear) begin
        entry_d[i] = '0;
      end else if (trim) begin
        if (i + 32'(trim_count) < NakQueueDepth) begin
          entry_d[i] = flagged[i+32'(trim_count)];
        end else begin
          entry_d[i] = '0;
        end
      end else if (insert) begin
        if (i == 32'(insert_pos)) begin
          entry_d[i] = '{valid: 1'b1, sent: 1'b0, seq: op_seq};
        end else if (i > 32'(insert_pos)) begin
          entry_d[i] = flagged[i-1];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NakQueueDepth; i++) begin
        entry_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NakQueueDepth; i++) begin
        entry_q[i] <= entry_d[i];
      end
    end
  end

`ifndef SYNTHESIS
  // Insert only with room and never as a duplicate
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> !full && !op_hit)
  else $error("lmg_replay_nak_queue: insert into a full queue or a duplicate");

  // One structural change per cycle
  assert property (@(posedge clk) disable iff (!rst_n) !(trim && insert))
  else $error("lmg_replay_nak_queue: trim and insert in one cycle");

  // Valid entries packed from the head, in sequence order, without duplicates
  for (genvar i = 1; i < NakQueueDepth; i++) begin : g_order
    assert property (@(posedge clk) disable iff (!rst_n) entry_q[i].valid |-> entry_q[i-1].valid)
    else $error("lmg_replay_nak_queue: gap before entry %0d", i);

    assert property (@(posedge clk) disable iff (!rst_n)
                     entry_q[i].valid |-> entry_offset[i-1] < entry_offset[i])
    else $error("lmg_replay_nak_queue: entry %0d out of order", i);
  end

  // Never more than the queue depth
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used) <= NakQueueDepth)
  else $error("lmg_replay_nak_queue: over %0d entries", NakQueueDepth);

  // No sequence held twice
  for (genvar i = 0; i < NakQueueDepth; i++) begin : g_unique
    for (genvar j = i + 1; j < NakQueueDepth; j++) begin : g_pair
      a_no_duplicate :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(entry_q[i].valid && entry_q[j].valid && (entry_q[i].seq == entry_q[j].seq)))
      else $error("lmg_replay_nak_queue: sequence %0d in entries %0d and %0d", entry_q[i].seq, i, j);
    end
  end

  // Every entry stays until the ACK passes it or the queue is cleared
  logic [NakQueueDepth-1:0] keep_q;
  seq_t                     keep_seq_q[NakQueueDepth];
  logic [NakQueueDepth-1:0] kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NakQueueDepth; i++) begin
        keep_q[i] <= entry_q[i].valid && !clear && !(trim && (entry_offset[i] < trim_offset));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NakQueueDepth; i++) begin
      keep_seq_q[i] <= entry_q[i].seq;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NakQueueDepth; i++) begin
      kept[i] = 1'b0;
      for (int unsigned j = 0; j < NakQueueDepth; j++) begin
        if (entry_q[j].valid && (entry_q[j].seq == keep_seq_q[i])) begin
          kept[i] = 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < NakQueueDepth; i++) begin : g_kept
    a_entry_kept :
    assert property (@(posedge clk) disable iff (!rst_n) keep_q[i] |-> kept[i])
    else $error("lmg_replay_nak_queue: sequence %0d lost from the queue", keep_seq_q[i]);
  end

  // Insert and trim only inside the window from the ACK point
  a_insert_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> op_offset < seq_t'(WindowFlits))
  else $error("lmg_replay_nak_queue: insert of %0d outside the window", op_seq);

  a_trim_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   trim |-> (trim_offset != '0) && (trim_offset <= seq_t'(WindowFlits)))
  else $error("lmg_replay_nak_queue: trim to %0d outside the window", trim_seq);

  // Move the ACK point only to the trim point, or on a clear
  a_ack_moves_on_trim :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !clear |=> (ack_point == $past(trim ? trim_seq : ack_point)))
  else $error("lmg_replay_nak_queue: ACK point moved to %0d without a trim", ack_point);
`endif

endmodule
