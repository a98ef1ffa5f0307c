// Lamongan-LL replay buffer and transmit selection

module lmg_replay
  import lmg_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  lmg_tx_flit_t                 new_flit,
    output logic                         new_ready,
    input  lmg_rx_ctl_t                  rx_ctl,
    input  lmg_rx_adv_t                  adv,
    output logic                         nak_taken,
    input  lmg_link_ctl_t                link,
    input  lmg_port_ctrl_t               ctrl,
    output lmg_half_t                    tx_half,
    output logic           [SeqBits-1:0] ack_point,
    output logic                         retrain_request,
    output logic                         flit_sent,
    output logic                         replay,
    output logic                         go_back_n,
    output logic                         timer_expiry,
    output logic                         nak_received
);

  localparam int unsigned CountBits = $clog2(MaxReplays + 1);
  localparam int unsigned TimerBits = $bits(ctrl.replay_period);
  localparam int unsigned RunBits = $bits(ctrl.replay_limit);
  localparam int unsigned HighBits = SlotsPerHalf * GranuleBits;
  localparam int unsigned UsedBits = $clog2(NakQueueDepth + 1);

  typedef logic [SeqBits-1:0] seq_t;
  typedef logic [WindowBits-1:0] index_t;
  typedef logic [CountBits-1:0] count_t;

  // Slot phase: a new flit is chosen while no first half is out, the RAM is read in between
  logic first_out_q;
  logic select_slot;
  logic read_slot;
  logic data_ok;

  // Window state
  seq_t ack_point_q;
  seq_t next_seq_q;
  seq_t outstanding;
  logic window_full;

  // Peer ACK/NAK
  lmg_header_t rx_header;
  seq_t rx_offset;
  logic rx_ack;
  logic rx_nak;
  logic ack_advance;
  logic nak_in_window;

  // Replay counts, NAK queue operation and go-back-N
  count_t replay_count_q[WindowFlits];
  logic clear_counts;
  logic nak_op;
  logic timer_op;
  logic op_valid;
  seq_t op_seq;
  logic op_hit;
  logic op_exhausted;
  logic op_insert;
  logic op_rearm;
  logic gbn_start;
  logic queue_clear;
  logic queue_full;
  logic pick_valid;
  seq_t pick_seq;
  logic [UsedBits-1:0] queue_used;
  logic gbn_active_q;
  seq_t gbn_ptr_q;
  seq_t gbn_seq;
  logic gbn_more;

  // Replay timer
  logic [TimerBits-1:0] timer_q;
  logic timer_due_q;
  logic [RunBits-1:0] expiry_run_q;
  logic timer_run;
  logic timer_restart;
  logic timer_expire;
  logic run_limit;

  // Read-slot choice and select-slot outcome
  logic candidate_valid;
  seq_t candidate_seq;
  logic candidate_gbn;
  logic replay_read;
  logic replay_sel_d;
  logic replay_sel_q;
  seq_t replay_seq_q;
  logic replay_gbn_q;
  logic replay_live;
  logic replay_go;
  logic new_go;
  logic resend_at_ack;

  // Header and output
  lmg_body_t ram_rdata;
  lmg_body_t send_body;
  lmg_header_t send_header;
  logic [HalfBits-1:0] send_first;
  logic send_nak;
  logic last_nak_q;
  seq_t last_ack_q;
  logic ack_due;
  logic [1:0] credit_vc_q;
  logic tx_valid_q;
  logic tx_second_q;
  logic [HalfBits-1:0] tx_data_q;
  logic [HighBits-1:0] high_hold_q;

  // Event pulses
  logic nak_taken_q;
  logic flit_sent_q;
  logic replay_q;
  logic go_back_n_q;
  logic timer_expiry_q;
  logic nak_received_q;
  logic retrain_request_q;

  // RAM port use
  logic ram_read;
  logic ram_write;
  index_t ram_addr;

  // Slot phase. No flit starts in the re-initialization cycle, because its header would carry
  // the ACK point and credit limits of the old link, and the peer may have re-initialized first.
  assign select_slot = link.flit_enable && !link.reinit && !first_out_q;
  assign read_slot   = first_out_q;
  assign data_ok     = link.data_enable && !link.rewind && !link.reinit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_out_q <= 1'b0;
    end else begin
      first_out_q <= select_slot;
    end
  end

  // Window occupancy
  assign outstanding = next_seq_q - ack_point_q;
  assign window_full = (outstanding == seq_t'(WindowFlits));

  // Decode the peer header; ACKs and NAKs outside the window are ignored
  assign rx_header = rx_ctl.header;
  assign rx_offset = rx_header.ack_seq - ack_point_q;
  assign rx_ack = rx_ctl.valid && (rx_header.ack_type == AckAck);
  assign rx_nak = rx_ctl.valid && (rx_header.ack_type == AckNak);
  assign ack_advance = rx_ack && (rx_offset != '0) && (rx_offset <= outstanding) && !link.reinit;
  assign nak_in_window = rx_offset < outstanding;

  // Timer run and expiry
  assign resend_at_ack = replay_go && (replay_seq_q == ack_point_q);
  assign timer_run = link.data_enable && !gbn_active_q && (outstanding != '0);
  assign timer_restart = !timer_run || ack_advance || resend_at_ack || link.rewind || link.reinit;
  assign timer_expire = !timer_restart && ({1'b0, timer_q} + 1'b1 >= {1'b0, ctrl.replay_period});
  assign run_limit = ({1'b0, expiry_run_q} + 1'b1 == {1'b0, ctrl.replay_limit});

  // Queue operation: a NAK from the peer, else a due timer expiry on the ACK point.
  // A NAK takes the cycle, so a due expiry waits one cycle. NAKs during a pass or in resync are
  // dropped, because the rewind that ends resync starts a pass that covers them. For the same
  // reason a due expiry is dropped when the link leaves active before it is acted on.
  assign nak_op = rx_nak && nak_in_window && !gbn_active_q && !link.resync;
  assign timer_op = timer_due_q && link.data_enable && !rx_nak && !ack_advance &&
                    !resend_at_ack && !gbn_active_q && (outstanding != '0);
  assign op_valid = (nak_op || timer_op) && !link.rewind && !link.reinit;

  // Select the sequence by the ACK type alone, to keep the window compare off the NAK queue
  // search. A NAK that is not taken also holds off the timer, so op_valid is low whenever the
  // two selects differ.
  assign op_seq = rx_nak ? rx_header.ack_seq : ack_point_q;

  assign op_exhausted = (replay_count_q[index_t'(op_seq)] >= count_t'(MaxReplays));
  assign op_insert = op_valid && !op_exhausted && !op_hit && !queue_full;
  assign op_rearm = op_valid && timer_op && !op_exhausted && op_hit;
  assign gbn_start = op_valid && (op_exhausted || (!op_hit && queue_full));
  assign queue_clear = gbn_start || link.rewind || link.reinit;
  assign clear_counts = queue_clear;

  lmg_replay_nak_queue u_nak_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .ack_point (ack_point_q),
      .clear     (queue_clear),
      .trim      (ack_advance),
      .trim_seq  (rx_header.ack_seq),
      .op_seq    (op_seq),
      .insert    (op_insert),
      .rearm     (op_rearm),
      .sent      (replay_go && !replay_gbn_q),
      .sent_seq  (replay_seq_q),
      .op_hit    (op_hit),
      .full      (queue_full),
      .pick_valid(pick_valid),
      .pick_seq  (pick_seq),
      .used      (queue_used)
  );

  // Go-back-N pointer, moved up to the ACK point when an ACK passes it
  assign gbn_seq  = seq_before(gbn_ptr_q, ack_point_q) ? ack_point_q : gbn_ptr_q;
  assign gbn_more = gbn_active_q && (gbn_seq != next_seq_q);

  // Choose the replay for the next slot: go-back-N pass, else the oldest queued NAK
  always_comb begin
    candidate_valid = 1'b0;
    candidate_seq   = pick_seq;
    candidate_gbn   = 1'b0;
    if (gbn_more) begin
      candidate_valid = 1'b1;
      candidate_seq   = gbn_seq;
      candidate_gbn   = 1'b1;
    end else if (pick_valid && !gbn_active_q) begin
      candidate_valid = 1'b1;
    end
  end

  // Read the candidate in every read cycle, and let a go-back-N start drop only the choice. The
  // start decodes the peer header through the replay counts and the NAK queue, too late for the
  // RAM enable. A read that is not sent is harmless, because only the next select cycle uses it.
  assign replay_read  = read_slot && data_ok && candidate_valid;
  assign replay_sel_d = replay_read && !queue_clear;

  // Send the chosen replay unless the ACK has passed it meanwhile
  assign replay_live  = (seq_t'(replay_seq_q - ack_point_q) < outstanding);
  assign replay_go    = select_slot && data_ok && replay_sel_q && replay_live;
  assign new_ready    = select_slot && data_ok && !replay_go && !gbn_active_q && !window_full;
  assign new_go       = new_flit.valid && new_ready;

  // Replay RAM: writes in select cycles, reads in the cycle before
  assign ram_read     = replay_read;
  assign ram_write    = new_go;
  assign ram_addr     = ram_write ? index_t'(new_flit.seq) : index_t'(candidate_seq);

  lmg_ram_1p #(
      .Depth(WindowFlits),
      .Width(BodyBits)
  ) u_ram (
      .clk  (clk),
      .req  (ram_read || ram_write),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(new_flit.body),
      .rdata(ram_rdata)
  );

  // Build the header at send time
  // Offer no NAK in resync, and none after a NAK header while the ACK has moved since it was sent
  assign ack_due   = adv.ack_seq != last_ack_q;
  assign send_nak  = adv.nak_valid && !link.resync && !(last_nak_q && ack_due);
  assign send_body = replay_go ? ram_rdata : (new_go ? new_flit.body : '0);

  always_comb begin
    send_header     = '0;
    send_header.seq = replay_go ? replay_seq_q : (new_go ? new_flit.seq : next_seq_q);
    send_header.data         = replay_go || new_go;
    send_header.key_slot     = send_body.key_slot;
    send_header.resync       = link.resync;
    send_header.ack_type     = send_nak ? AckNak : AckAck;
    send_header.ack_seq      = send_nak ? adv.nak_seq : adv.ack_seq;
    send_header.credit_vc    = credit_vc_q;
    send_header.credit_limit = adv.credit_limit[credit_vc_q];
  end

  assign send_first = {
    send_body.slots[SlotsPerHalf-1:0],
    {DescReservedBits{1'b0}},
    send_body.cut,
    send_body.desc,
    send_header
  };

  // Emit the two halves back to back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_q  <= 1'b0;
      tx_second_q <= 1'b0;
    end else begin
      tx_valid_q  <= select_slot || first_out_q;
      tx_second_q <= first_out_q;
    end
  end

  always_ff @(posedge clk) begin
    if (select_slot) begin
      tx_data_q   <= send_first;
      high_hold_q <= send_body.slots[NumSlots-1:SlotsPerHalf];
    end else if (first_out_q) begin
      tx_data_q <= {{((CrcBytes + ParityBytes) * 8) {1'b0}}, high_hold_q};
    end
  end

  assign tx_half = '{valid: tx_valid_q, second: tx_second_q, data: tx_data_q};

  // Sequence state and the replay for the next slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_point_q  <= '0;
      next_seq_q   <= '0;
      replay_sel_q <= 1'b0;
      replay_seq_q <= '0;
      replay_gbn_q <= 1'b0;
      last_nak_q   <= 1'b0;
      last_ack_q   <= '0;
      credit_vc_q  <= '0;
    end else begin
      replay_sel_q <= replay_sel_d;
      if (replay_sel_d) begin
        replay_seq_q <= candidate_seq;
        replay_gbn_q <= candidate_gbn;
      end
      if (link.reinit) begin
        ack_point_q <= '0;
        next_seq_q  <= '0;
      end else begin
        if (ack_advance) begin
          ack_point_q <= rx_header.ack_seq;
        end
        if (new_go) begin
          next_seq_q <= new_flit.seq + 1'b1;
        end
      end
      if (link.reinit) begin
        last_nak_q <= 1'b0;
        last_ack_q <= '0;
      end
      if (select_slot) begin
        last_nak_q  <= send_nak;
        credit_vc_q <= credit_vc_q + 1'b1;
        if (!send_nak) begin
          last_ack_q <= adv.ack_seq;
        end
      end
    end
  end

  // Go-back-N pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gbn_active_q <= 1'b0;
      gbn_ptr_q    <= '0;
    end else if (link.reinit) begin
      gbn_active_q <= 1'b0;
      gbn_ptr_q    <= '0;
    end else if (gbn_start || link.rewind) begin
      gbn_active_q <= 1'b1;
      gbn_ptr_q    <= ack_point_q;
    end else begin
      if (gbn_active_q && !gbn_more) begin
        gbn_active_q <= 1'b0;
      end
      if (replay_go && replay_gbn_q) begin
        gbn_ptr_q <= replay_seq_q + 1'b1;
      end
    end
  end

  // Replay counts: cleared when an entry is written, raised per selective replay
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < WindowFlits; i++) begin
        replay_count_q[i] <= '0;
      end
    end else if (clear_counts) begin
      for (int unsigned i = 0; i < WindowFlits; i++) begin
        replay_count_q[i] <= '0;
      end
    end else begin
      if (new_go) begin
        replay_count_q[index_t'(new_flit.seq)] <= '0;
      end
      if (replay_go && !replay_gbn_q &&
          (replay_count_q[index_t'(replay_seq_q)] < count_t'(MaxReplays))) begin
        replay_count_q[index_t'(replay_seq_q)] <= replay_count_q[index_t'(replay_seq_q)] + 1'b1;
      end
    end
  end

  // Replay timer and progress limit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q      <= '0;
      timer_due_q  <= 1'b0;
      expiry_run_q <= '0;
    end else begin
      if (timer_restart || timer_expire) begin
        timer_q <= '0;
      end else begin
        timer_q <= timer_q + 1'b1;
      end

      if (timer_expire) begin
        timer_due_q <= 1'b1;
      end else if (timer_op || ack_advance || resend_at_ack || queue_clear ||
                   !link.data_enable) begin
        timer_due_q <= 1'b0;
      end

      if (link.reinit || link.rewind || ack_advance) begin
        expiry_run_q <= '0;
      end else if (timer_expire) begin
        expiry_run_q <= run_limit ? '0 : expiry_run_q + 1'b1;
      end
    end
  end

  // Event pulses, aligned with the first half of the flit they describe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_taken_q       <= 1'b0;
      flit_sent_q       <= 1'b0;
      replay_q          <= 1'b0;
      go_back_n_q       <= 1'b0;
      timer_expiry_q    <= 1'b0;
      nak_received_q    <= 1'b0;
      retrain_request_q <= 1'b0;
    end else begin
      nak_taken_q       <= select_slot && send_nak;
      flit_sent_q       <= select_slot;
      replay_q          <= replay_go;
      go_back_n_q       <= gbn_start;
      timer_expiry_q    <= timer_expire;
      nak_received_q    <= rx_nak;
      retrain_request_q <= timer_expire && run_limit;
    end
  end

  assign ack_point       = ack_point_q;
  assign nak_taken       = nak_taken_q;
  assign flit_sent       = flit_sent_q;
  assign replay          = replay_q;
  assign go_back_n       = go_back_n_q;
  assign timer_expiry    = timer_expiry_q;
  assign nak_received    = nak_received_q;
  assign retrain_request = retrain_request_q;

  // Fields this unit does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{link.state, link.peer_engine_mode, link.peer_sec, rx_header.seq,
                           rx_header.data, rx_header.key_slot, rx_header.resync,
                           rx_header.credit_vc, rx_header.credit_limit, rx_header.reserved,
                           ctrl.enable, ctrl.fec_flag_only, ctrl.engine_mode, ctrl.retrain,
                           ctrl.vc_weight, ctrl.heartbeat_period, ctrl.error_window_log2,
                           ctrl.error_threshold, ctrl.lock_loss_run, ctrl.training_timeout};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // One RAM access per cycle
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && ram_write))
  else $error("lmg_replay: RAM read and write in one cycle");

  // Halves back to back
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_half.valid && !tx_half.second |=> tx_half.valid && tx_half.second)
  else $error("lmg_replay: first half not followed by its second half");

  assert property (@(posedge clk) disable iff (!rst_n) tx_half.valid && tx_half.second |-> $past(
      tx_half.valid && !tx_half.second
  ))
  else $error("lmg_replay: second half without a first half");

  // No entry freed before its ACK, and the window never over 256 flits
  assert property (@(posedge clk) disable iff (!rst_n) (ack_point_q != $past(
      ack_point_q
  )) |-> $past(
      link.reinit
  ) || ($past(
      ack_advance
  ) && ack_point_q == $past(
      rx_header.ack_seq
  )))
  else $error("lmg_replay: ACK point moved without an ACK");

  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= seq_t'(WindowFlits))
  else $error("lmg_replay: more than %0d flits unacknowledged", WindowFlits);

  // NAK queue never over its depth
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_used) <= NakQueueDepth)
  else $error("lmg_replay: NAK queue over %0d entries", NakQueueDepth);

  // New flits arrive in sequence, and only into a free window entry
  assert property (@(posedge clk) disable iff (!rst_n) new_go |-> new_flit.seq == next_seq_q)
  else $error("lmg_replay: new flit sequence %0d, expected %0d", new_flit.seq, next_seq_q);

  // Handshake: valid held until accepted, flit unchanged
  assert property (@(posedge clk) disable iff (!rst_n || link.reinit || !link.data_enable)
                   new_flit.valid && !new_ready |=> new_flit.valid && $stable(
      new_flit.seq
  ))
  else $error("lmg_replay: new flit withdrawn before it was accepted");

  // A replay is read only from the unacknowledged window
  assert property (@(posedge clk) disable iff (!rst_n)
                   ram_read |-> seq_t'(candidate_seq - ack_point_q) < outstanding)
  else $error("lmg_replay: replay read outside the window");

  // A timer re-arm never undoes the send of the same entry
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(op_rearm && replay_go && !replay_gbn_q && (replay_seq_q == op_seq)))
  else $error("lmg_replay: timer re-arm of the entry being replayed");

  // No NAK header after a NAK header while an ACK is due, and none in resync
  assert property (@(posedge clk) disable iff (!rst_n)
                   select_slot && last_nak_q && ack_due |-> !send_nak)
  else $error("lmg_replay: NAK header after a NAK header while an ACK is due");

  assert property (@(posedge clk) disable iff (!rst_n) select_slot && link.resync |-> !send_nak)
  else $error("lmg_replay: NAK in a resync header");

  // The replay count never passes its limit
  assert property (@(posedge clk) disable iff (!rst_n)
                   replay_go && !replay_gbn_q |->
                   replay_count_q[index_t'(replay_seq_q)] < count_t'(MaxReplays))
  else $error("lmg_replay: selective replay past %0d", MaxReplays);

  // A new flit never overwrites the slot of an unacknowledged one
  a_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ram_write |-> seq_t'(new_flit.seq - ack_point_q) < seq_t'(WindowFlits))
  else $error("lmg_replay: flit %0d written over an unacknowledged slot", new_flit.seq);

  // A replay sends an unacknowledged flit, from the slot read for it in the cycle before
  a_replay_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   replay_go |-> seq_t'(replay_seq_q - ack_point_q) < outstanding)
  else $error("lmg_replay: replay of acknowledged flit %0d", replay_seq_q);

  a_replay_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   replay_go |-> $past(ram_read) && !$past(ram_write) &&
                                 ($past(ram_addr) == index_t'(replay_seq_q)))
  else $error("lmg_replay: replay of %0d without a read of its slot", replay_seq_q);

  // The replay timer acts only while the link is active
  a_timer_active :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (timer_expire || timer_op) |-> link.data_enable)
  else $error("lmg_replay: replay timer expiry or queue operation outside active");

  // An operation acts on the NAK sequence when a NAK is taken, else on the ACK point
  a_op_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_valid |-> op_seq == (nak_op ? rx_header.ack_seq : ack_point_q))
  else $error("lmg_replay: queue operation on %0d, not on its own sequence", op_seq);

  // The NAK queue takes no insert while full
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) op_insert |-> !queue_full && !op_hit)
  else $error("lmg_replay: NAK queue insert while full or as a duplicate");
`endif

endmodule
