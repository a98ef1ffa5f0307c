// Transmit message packer

module lmg_tx_pack
  import lmg_pkg::*;
  import lmg_tx_pkg::*;
#(
  parameter type axis_req_t = lmg_pkg::lmg_axis_req_t,
  parameter type axis_rsp_t = lmg_pkg::lmg_axis_rsp_t,
  parameter bit  Sec        = 1'b0
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  axis_req_t                    s_axis_req,
  output axis_rsp_t                    s_axis_rsp,
  output logic           [ NumVcs-1:0] s_vc_ready,
  input  logic                         result_valid,
  input  lmg_red_msg_t                 result,
  output logic                         result_ready,
  input  lmg_port_ctrl_t               ctrl,
  input  lmg_link_ctl_t                link,
  input  lmg_rx_ctl_t                  rx_ctl,
  input  logic           [SeqBits-1:0] ack_point,
  output lmg_tx_flit_t                 flit,
  input  logic                         flit_ready,
  output logic                         tkeep_error,
  output logic                         overlength,
  output logic                         lost_message,
  output logic                         framing_error
);

  localparam int unsigned LostBits = 6;
  localparam int unsigned PendingBits = LostBits + 1;

  lmg_tx_beat_t [ NumSources-1:0]                 head;
  logic         [ NumSources-1:0]                 head_valid;
  logic         [ NumSources-1:0]                 pop;
  logic         [     NumVcs-1:0]                 start_ok;
  logic         [     NumVcs-1:0][CreditBits-1:0] available;
  lmg_tx_beat_t                                   beat;
  logic                                           beat_valid;
  logic                                           absorb;
  logic                                           consume;
  lmg_vc_e                                        consume_vc;
  logic         [  CountBits-1:0]                 consume_count;
  logic         [   LostBits-1:0]                 lost_starts;
  logic         [PendingBits-1:0]                 lost_pending_q;

  // Take the stream into the VC queues
  lmg_tx_ingress #(
    .axis_req_t(axis_req_t),
    .axis_rsp_t(axis_rsp_t)
  ) u_ingress (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_req   (s_axis_req),
    .s_axis_rsp   (s_axis_rsp),
    .s_vc_ready   (s_vc_ready),
    .pop          (pop[NumVcs-1:0]),
    .head         (head[NumVcs-1:0]),
    .head_valid   (head_valid[NumVcs-1:0]),
    .tkeep_error  (tkeep_error),
    .overlength   (overlength),
    .framing_error(framing_error)
  );

  // Queue reduction results
  lmg_tx_result u_result (
    .clk         (clk),
    .rst_n       (rst_n),
    .result_valid(result_valid),
    .result      (result),
    .result_ready(result_ready),
    .pop         (pop[ResultSource]),
    .head        (head[ResultSource]),
    .head_valid  (head_valid[ResultSource])
  );

  // Track peer credit
  lmg_tx_credit u_credit (
    .clk             (clk),
    .rst_n           (rst_n),
    .rx_ctl          (rx_ctl),
    .reinit          (link.reinit),
    .peer_engine_mode(link.peer_engine_mode),
    .consume         (consume),
    .consume_vc      (consume_vc),
    .consume_count   (consume_count),
    .start_ok        (start_ok),
    .available       (available)
  );

  // Choose messages
  lmg_tx_arbiter u_arbiter (
    .clk          (clk),
    .rst_n        (rst_n),
    .head         (head),
    .head_valid   (head_valid),
    .pop          (pop),
    .start_ok     (start_ok),
    .weight       (ctrl.vc_weight),
    .reinit       (link.reinit),
    .absorb       (absorb),
    .beat         (beat),
    .beat_valid   (beat_valid),
    .consume      (consume),
    .consume_vc   (consume_vc),
    .consume_count(consume_count)
  );

  // Pack granules into flits
  lmg_tx_gearbox #(
    .Sec(Sec)
  ) u_gearbox (
    .clk        (clk),
    .rst_n      (rst_n),
    .beat       (beat),
    .beat_valid (beat_valid),
    .absorb     (absorb),
    .data_enable(link.data_enable),
    .reinit     (link.reinit),
    .ack_point  (ack_point),
    .flit       (flit),
    .flit_ready (flit_ready),
    .lost_starts(lost_starts)
  );

  // Report discarded messages one pulse each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_pending_q <= '0;
    end else begin
      lost_pending_q <= lost_pending_q - PendingBits'(lost_pending_q != '0)
                        + (link.reinit ? PendingBits'(lost_starts) : '0);
    end
  end
  assign lost_message = (lost_pending_q != '0);

  // Unused control fields
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{ctrl, link, rx_ctl, available};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  property p_no_flit_while_disabled;
    @(posedge clk) disable iff (!rst_n) !link.data_enable |-> !flit.valid;
  endproperty
  property p_pending_bound;
    @(posedge clk) disable iff (!rst_n) !lost_pending_q[PendingBits-1];
  endproperty
  a_no_flit_while_disabled :
  assert property (p_no_flit_while_disabled);
  a_pending_bound :
  assert property (p_pending_bound);
`endif

endmodule
