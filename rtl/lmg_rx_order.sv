// Receive ordering, unpacking and delivery of one port

module lmg_rx_order
  import lmg_pkg::*;
#(
  parameter type         axis_req_t     = lmg_pkg::lmg_axis_req_t,
  parameter type         axis_rsp_t     = lmg_pkg::lmg_axis_rsp_t,
  parameter int unsigned BufferGranules = 2048,
  parameter bit          Sec            = 1'b0
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  lmg_rx_flit_t                      rx_flit,
  /* verilator lint_off UNUSEDSIGNAL */  // only reinit and engine_mode act here
  input  lmg_link_ctl_t                     link,
  input  lmg_port_ctrl_t                    ctrl,
  /* verilator lint_on UNUSEDSIGNAL */
  output lmg_rx_adv_t                       adv,
  input  logic                              nak_taken,
  output axis_req_t                         m_axis_req,
  input  axis_rsp_t                         m_axis_rsp,
  input  logic           [      NumVcs-1:0] m_vc_ready,
  output lmg_granule_t   [SlotsPerHalf-1:0] red_granules,
  output logic           [     SeqBits-1:0] release_seq,
  input  logic           [             1:0] stage_ready,
  output logic                              stage_valid,
  output lmg_body_t                         stage_body,
  input  logic                              verdict_pass,
  input  logic                              plain_valid,
  input  lmg_body_t                         plain_body,
  input  logic           [  WindowBits-1:0] peek_seq,
  output logic                              peek_held,
  output logic                              peek_slot,
  output logic                              next_valid,
  output logic                              next_slot,
  output logic           [             1:0] held_slots,
  output logic                              flit_received,
  output logic                              duplicate,
  output logic                              out_of_window,
  output logic                              nak_sent,
  output logic                              lost_message
);

  localparam int unsigned PosBits = $clog2(NumSlots + 1);
  localparam int unsigned DoneBits = $clog2(NumSlots + 2);
  localparam int unsigned CountBits = $clog2(BeatGranules + 1);
  localparam int unsigned LostBits = 16;
  localparam int unsigned StartBits = $clog2(WindowFlits * NumSlots + 1) + 1;
  localparam int unsigned FlitStartBits = $clog2(NumSlots + 1);

  logic                                                            nak_valid;
  logic      [     SeqBits-1:0]                                    nak_seq;

  logic      [    NumSlots-1:0][ GranuleBits-1:0]                  unpack_data;
  logic      [      NumVcs-1:0][    NumSlots-1:0]                  unpack_keep;
  logic      [    NumSlots-1:0][     PosBits-1:0]                  unpack_pos;
  logic      [    NumSlots-1:0]                                    unpack_last;
  logic      [    NumSlots-1:0]                                    unpack_error;
  logic      [      NumVcs-1:0][     PosBits-1:0]                  unpack_count;
  logic      [      NumVcs-1:0]                                    unpack_fix_prev;
  logic      [      NumVcs-1:0][     PosBits-1:0]                  unpack_drop;
  logic      [      NumVcs-1:0][    DoneBits-1:0]                  unpack_done;
  logic      [      NumVcs-1:0]                                    unpack_tail_valid;
  logic      [      NumVcs-1:0][     PosBits-1:0]                  unpack_tail_pos;

  logic      [      NumVcs-1:0]                                    beat_valid;
  logic      [      NumVcs-1:0]                                    beat_start;
  logic      [      NumVcs-1:0][BeatGranules-1:0][GranuleBits-1:0] beat_data;
  logic      [      NumVcs-1:0][   CountBits-1:0]                  beat_count;
  logic      [      NumVcs-1:0]                                    beat_last;
  logic      [      NumVcs-1:0]                                    beat_error;
  logic      [      NumVcs-1:0]                                    beat_take;
  logic      [      NumVcs-1:0][  CreditBits-1:0]                  freed;
  logic      [      NumVcs-1:0]                                    lost;
  logic      [    LostBits-1:0]                                    lost_pending_q;
  logic      [    LostBits-1:0]                                    lost_new;
  logic      [             1:0]                                    reorder_ready;

  logic      [   StartBits-1:0]                                    pending_q;
  logic      [   StartBits-1:0]                                    pending_lost;
  logic      [    NumSlots-1:0]                                    arrival_som;
  logic      [    NumSlots-1:0]                                    stage_som;
  logic      [FlitStartBits-1:0]                                   check_starts_q;
  logic                                                            check_q;
  logic      [    NumSlots-1:0]                                    work_som;
  logic      [    NumSlots-1:0]                                    work_red;
  logic      [FlitStartBits-1:0]                                   commit_q;
  logic      [FlitStartBits-1:0]                                   commit_red_q;
  logic                                                            tag_fail;
  logic                                                            unpack_valid;
  lmg_body_t                                                       unpack_body;

  // Sequence check and reorder buffer
  lmg_rx_reorder #(
    .Sec(Sec)
  ) u_reorder (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_flit      (rx_flit),
    .reinit       (link.reinit),
    .nak_taken    (nak_taken),
    .stage_ready  (reorder_ready),
    .out_valid    (stage_valid),
    .out_body     (stage_body),
    .verdict_pass (verdict_pass),
    .peek_seq     (peek_seq),
    .peek_held    (peek_held),
    .peek_slot    (peek_slot),
    .next_valid   (next_valid),
    .next_slot    (next_slot),
    .held_slots   (held_slots),
    .nak_valid    (nak_valid),
    .nak_seq      (nak_seq),
    .release_seq  (release_seq),
    .flit_received(flit_received),
    .duplicate    (duplicate),
    .out_of_window(out_of_window),
    .nak_sent     (nak_sent)
  );

  // Present engine-mode flits at most every other cycle, because the reduction engine takes one
  // half flit per cycle
  assign reorder_ready = stage_ready & {2{!(ctrl.engine_mode && stage_valid)}};

  // Without the in-order check, take the presented flit straight from the reorder buffer. The
  // path from the reorder RAM into the unpacker then stays inside this unit instead of leaving
  // through stage_body and coming back through plain_body.
  assign unpack_valid = Sec ? plain_valid : stage_valid;
  assign unpack_body  = Sec ? plain_body : stage_body;

  // Unpack one flit per cycle, as the in-order stage passes it
  lmg_rx_unpack u_unpack (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (link.reinit),
    .engine_mode   (ctrl.engine_mode),
    .in_valid      (unpack_valid),
    .in_body       (unpack_body),
    .out_data      (unpack_data),
    .out_keep      (unpack_keep),
    .out_pos       (unpack_pos),
    .out_last      (unpack_last),
    .out_error     (unpack_error),
    .out_count     (unpack_count),
    .out_fix_prev  (unpack_fix_prev),
    .out_drop      (unpack_drop),
    .out_done      (unpack_done),
    .out_tail_valid(unpack_tail_valid),
    .out_tail_pos  (unpack_tail_pos),
    .red_granules  (red_granules)
  );

  // Receive buffer per VC
  for (genvar v = 0; v < NumVcs; v++) begin : g_vc
    lmg_rx_buffer #(
      .BufferGranules(BufferGranules)
    ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .reinit       (link.reinit),
      .wr_data      (unpack_data),
      .wr_keep      (unpack_keep[v]),
      .wr_pos       (unpack_pos),
      .wr_last      (unpack_last),
      .wr_error     (unpack_error),
      .wr_count     (unpack_count[v]),
      .wr_fix_prev  (unpack_fix_prev[v]),
      .wr_drop      (unpack_drop[v]),
      .wr_done      (unpack_done[v]),
      .wr_tail_valid(unpack_tail_valid[v]),
      .wr_tail_pos  (unpack_tail_pos[v]),
      .beat_valid   (beat_valid[v]),
      .beat_start   (beat_start[v]),
      .beat_data    (beat_data[v]),
      .beat_count   (beat_count[v]),
      .beat_last    (beat_last[v]),
      .beat_error   (beat_error[v]),
      .beat_take    (beat_take[v]),
      .freed        (freed[v]),
      .lost_message (lost[v])
    );
  end

  // Deliver to m_axis
  lmg_rx_deliver #(
    .axis_req_t(axis_req_t),
    .axis_rsp_t(axis_rsp_t)
  ) u_deliver (
    .clk       (clk),
    .rst_n     (rst_n),
    .beat_valid(beat_valid),
    .beat_start(beat_start),
    .beat_data (beat_data),
    .beat_count(beat_count),
    .beat_last (beat_last),
    .beat_error(beat_error),
    .beat_take (beat_take),
    .vc_ready  (m_vc_ready),
    .m_axis_req(m_axis_req),
    .m_axis_rsp(m_axis_rsp)
  );

  // Advertise the ACK point, NAK and credit limits
  always_comb begin
    adv           = '0;
    adv.ack_seq   = release_seq;
    adv.nak_valid = nak_valid;
    adv.nak_seq   = nak_seq;
    for (int v = 0; v < NumVcs; v++) begin
      adv.credit_limit[v] = freed[v] + CreditBits'(BufferGranules);
    end
  end

  // Every message start that passed the window check and has not yet reached a receive buffer or
  // red_granules is counted in pending_q. A re-initialization drops them all, so each is lost.
  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      arrival_som[i] = flit_desc(rx_flit.data, i).valid && flit_desc(rx_flit.data, i).som;
      stage_som[i]   = stage_body.desc[i].valid && stage_body.desc[i].som;
    end
  end

  // Take the starts of the flit in the unpacker. Of its engine-mode VC 2 starts, only those of
  // the first half are on red_granules in the next cycle, because the second half follows a
  // cycle later and a re-initialization flushes it.
  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      work_som[i] = unpack_valid && !link.reinit && unpack_body.desc[i].valid
                  && unpack_body.desc[i].som;
      work_red[i] = ctrl.engine_mode && i < SlotsPerHalf && work_som[i]
                  && unpack_body.desc[i].vc == VcReduction;
    end
  end

  assign tag_fail = Sec && check_q && !verdict_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= '0;
      check_q        <= 1'b0;
      check_starts_q <= '0;
      commit_q       <= '0;
      commit_red_q   <= '0;
    end else begin
      if (link.reinit) begin
        pending_q <= '0;
      end else begin
        pending_q <= pending_q
                   + StartBits'((flit_received && !duplicate && !out_of_window) ?
                                count_slots(arrival_som) : '0)
                   - StartBits'(tag_fail ? check_starts_q : '0)
                   - StartBits'(commit_q);
      end
      check_q <= stage_valid && !link.reinit;
      if (stage_valid) begin
        check_starts_q <= count_slots(stage_som);
      end
      commit_q     <= count_slots(work_som);
      commit_red_q <= count_slots(work_red);
    end
  end

  // Of the starts that left the unpacker in the cycle before a re-initialization, only the
  // engine-mode VC 2 starts of the first half are kept, because the receive buffers ignore
  // writes during it
  assign pending_lost = pending_q - StartBits'(commit_red_q);

  // Pulse once per dropped message, several VCs may drop in one cycle
  always_comb begin
    lost_new = link.reinit ? LostBits'(pending_lost) : '0;
    for (int v = 0; v < NumVcs; v++) begin
      lost_new = lost_new + LostBits'(lost[v]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_pending_q <= '0;
    end else begin
      lost_pending_q <= lost_pending_q + lost_new - LostBits'(lost_pending_q != '0);
    end
  end

  assign lost_message = lost_pending_q != '0;

`ifndef SYNTHESIS
  // Pending lost-message pulses never wrap
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(lost_pending_q) + 32'(lost_new) < (1 << LostBits))
  else $error("lmg_rx_order: lost-message pulses overflow");

  // With nothing held, presented, under check or unpacked, no start is pending
  assert property (@(posedge clk) disable iff (!rst_n || link.reinit)
    held_slots == '0 && !stage_valid && !check_q && !unpack_valid |->
      pending_q == StartBits'(commit_q))
  else $error("lmg_rx_order: %0d message starts pending with the receive path empty",
              pending_q - StartBits'(commit_q));

  // The pending count never goes below zero
  assert property (@(posedge clk) disable iff (!rst_n) !pending_q[StartBits-1])
  else $error("lmg_rx_order: pending message starts below zero");
`endif

endmodule
