// Link port

module lmg_port
  import lmg_pkg::*;
#(
  parameter lmg_cfg_t Cfg = LmgCfgDefault,
  parameter type axis_req_t = lmg_axis_req_t,
  parameter type axis_rsp_t = lmg_axis_rsp_t
) (
  input  logic                               clk,
  input  logic                               rst_n,

  // Lanes
  input  logic [NumLanes-1:0][LaneBits-1:0]  rx_lane_data,
  input  logic [NumLanes-1:0]                rx_lane_valid,
  output logic [NumLanes-1:0][LaneBits-1:0]  tx_lane_data,
  output logic [NumLanes-1:0]                tx_lane_valid,

  // Crossbar streams
  input  axis_req_t                          s_axis_req,
  output axis_rsp_t                          s_axis_rsp,
  output logic [NumVcs-1:0]                  s_vc_ready,
  output axis_req_t                          m_axis_req,
  input  axis_rsp_t                          m_axis_rsp,
  input  logic [NumVcs-1:0]                  m_vc_ready,

  // Reduction engine
  input  logic                               result_valid,
  input  lmg_red_msg_t                       result,
  output logic                               result_ready,
  output lmg_granule_t [SlotsPerHalf-1:0]    red_granules,
  output logic                               engine_mode,
  input  logic                               vc2_discard,

  // Registers
  input  lmg_port_ctrl_t                     ctrl,
  output lmg_port_status_t                   status,
  output lmg_port_event_t                    events,
  input  lmg_reg_req_t                       sec_reg_req,
  output lmg_reg_rsp_t                       sec_reg_rsp,
  output logic                               sec_irq
);

  // Transmit path
  lmg_tx_flit_t       packed_flit;
  logic               packed_ready;
  lmg_tx_flit_t       new_flit;
  logic               new_ready;
  lmg_half_t          replay_half;
  lmg_half_t          crc_half;
  lmg_half_t          fec_half;
  logic [SeqBits-1:0] ack_point;

  // Receive path
  lmg_half_t          phy_half;
  lmg_half_t          dec_half;
  logic               dec_uncorrectable;
  logic               dec_corrected;
  lmg_rx_flit_t       checked_flit;
  lmg_rx_ctl_t        rx_ctl;
  logic               crc_error;
  lmg_rx_flit_t       order_flit;
  lmg_rx_adv_t        adv;
  logic               nak_taken;
  logic [SeqBits-1:0] release_seq;

  // In-order stage between the reorder buffer and the unpacker
  logic [1:0]         stage_ready;
  logic               verdict_pass;
  logic               plain_valid;
  lmg_body_t          plain_body;
  logic [WindowBits-1:0] peek_seq;
  // Stage output and key-slot look-ahead of the reorder buffer, used only with security
  /* verilator lint_off UNUSEDSIGNAL */
  logic               stage_valid;
  lmg_body_t          stage_body;
  logic               peek_held;
  logic               peek_slot;
  logic               next_valid;
  logic               next_slot;
  logic [1:0]         held_slots;
  /* verilator lint_on UNUSEDSIGNAL */

  // Link management
  lmg_link_ctl_t      link;
  lmg_phy_pkg::lmg_phy_ctl_t    phy_ctl;
  lmg_phy_pkg::lmg_phy_status_t phy_status;
  logic               flit_uncorrectable;
  lmg_port_status_t   lsm_status;
  logic               retrain_event;
  logic               timeout_event;
  logic               replay_retrain;
  logic               tag_error;

  // Event pulses
  logic               tkeep_error;
  logic               overlength;
  logic               tx_lost_message;
  logic               framing_error;
  logic               flit_sent;
  logic               replay_event;
  logic               go_back_n;
  logic               timer_expiry;
  logic               nak_received;
  logic               flit_received;
  logic               duplicate;
  logic               out_of_window;
  logic               nak_sent;
  logic               rx_lost_message;
  logic [7:0]         lost_merge_q;

  assign engine_mode = ctrl.engine_mode;

  // Pack messages into flits
  lmg_tx_pack #(
    .axis_req_t(axis_req_t),
    .axis_rsp_t(axis_rsp_t),
    .Sec       (Cfg.EnableSec)
  ) u_tx_pack (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_req   (s_axis_req),
    .s_axis_rsp   (s_axis_rsp),
    .s_vc_ready   (s_vc_ready),
    .result_valid (result_valid),
    .result       (result),
    .result_ready (result_ready),
    .ctrl         (ctrl),
    .link         (link),
    .rx_ctl       (rx_ctl),
    .ack_point    (ack_point),
    .flit         (packed_flit),
    .flit_ready   (packed_ready),
    .tkeep_error  (tkeep_error),
    .overlength   (overlength),
    .lost_message (tx_lost_message),
    .framing_error(framing_error)
  );

  // Encrypt data flits
  if (Cfg.EnableSec) begin : g_sec
    lmg_sec u_sec (
      .clk        (clk),
      .rst_n      (rst_n),
      .link       (link),
      .tx_in      (packed_flit),
      .tx_in_ready(packed_ready),
      .tx_out     (new_flit),
      .tx_out_ready(new_ready),
      .rx_half    (dec_half),
      .rx_in      (checked_flit),
      .rx_out     (order_flit),
      .stage_valid(stage_valid),
      .stage_body (stage_body),
      .stage_ready(stage_ready),
      .verdict_pass(verdict_pass),
      .plain_valid(plain_valid),
      .plain_body (plain_body),
      .next_valid (next_valid),
      .next_slot  (next_slot),
      .peek_seq   (peek_seq),
      .peek_held  (peek_held),
      .peek_slot  (peek_slot),
      .held_slots (held_slots),
      .release_seq(release_seq),
      .reg_req    (sec_reg_req),
      .reg_rsp    (sec_reg_rsp),
      .irq        (sec_irq),
      .tag_error  (tag_error)
    );
  end else begin : g_no_sec
    assign new_flit     = packed_flit;
    assign packed_ready = new_ready;
    assign order_flit   = checked_flit;
    assign stage_ready  = '1;
    assign verdict_pass = 1'b1;
    assign plain_valid  = 1'b0;
    assign plain_body   = '0;
    assign peek_seq     = '0;
    assign sec_reg_rsp  = '0;
    assign sec_irq      = 1'b0;
    assign tag_error    = 1'b0;
  end

  // Select new, replayed or null flits
  lmg_replay u_replay (
    .clk            (clk),
    .rst_n          (rst_n),
    .new_flit       (new_flit),
    .new_ready      (new_ready),
    .rx_ctl         (rx_ctl),
    .adv            (adv),
    .nak_taken      (nak_taken),
    .link           (link),
    .ctrl           (ctrl),
    .tx_half        (replay_half),
    .ack_point      (ack_point),
    .retrain_request(replay_retrain),
    .flit_sent      (flit_sent),
    .replay         (replay_event),
    .go_back_n      (go_back_n),
    .timer_expiry   (timer_expiry),
    .nak_received   (nak_received)
  );

  // Generate CRC
  lmg_crc #(
    .Check(1'b0)
  ) u_crc_gen (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_half  (replay_half),
    .in_bad   (1'b0),
    .out_half (crc_half),
    .out_flit (),
    .out_ctl  (),
    .crc_error()
  );

  // Encode FEC parity
  lmg_fec #(
    .Decode(1'b0)
  ) u_fec_enc (
    .clk              (clk),
    .rst_n            (rst_n),
    .flag_only        (1'b0),
    .in_half          (crc_half),
    .out_half         (fec_half),
    .out_uncorrectable(),
    .out_corrected    ()
  );

  // Lanes and training
  lmg_phy_adapt u_phy_adapt (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_lane_data (rx_lane_data),
    .rx_lane_valid(rx_lane_valid),
    .tx_lane_data (tx_lane_data),
    .tx_lane_valid(tx_lane_valid),
    .tx_half      (fec_half),
    .rx_half      (phy_half),
    .phy_ctl      (phy_ctl),
    .phy_status   (phy_status)
  );

  // Link state
  lmg_lsm u_lsm (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl             (ctrl),
    .rx_ctl           (rx_ctl),
    .crc_error        (crc_error),
    .fec_uncorrectable(flit_uncorrectable),
    .replay_retrain   (replay_retrain),
    .local_sec        (Cfg.EnableSec),
    .link             (link),
    .retrain_event    (retrain_event),
    .timeout_event    (timeout_event),
    .status           (lsm_status),
    .phy_ctl          (phy_ctl),
    .phy_status       (phy_status)
  );

  // Decode FEC
  lmg_fec #(
    .Decode(1'b1)
  ) u_fec_dec (
    .clk              (clk),
    .rst_n            (rst_n),
    .flag_only        (ctrl.fec_flag_only),
    .in_half          (phy_half),
    .out_half         (dec_half),
    .out_uncorrectable(dec_uncorrectable),
    .out_corrected    (dec_corrected)
  );

  // Check CRC
  lmg_crc #(
    .Check(1'b1)
  ) u_crc_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_half  (dec_half),
    .in_bad   (dec_uncorrectable),
    .out_half (),
    .out_flit (checked_flit),
    .out_ctl  (rx_ctl),
    .crc_error(crc_error)
  );

  // Order, unpack and deliver
  lmg_rx_order #(
    .axis_req_t    (axis_req_t),
    .axis_rsp_t    (axis_rsp_t),
    .BufferGranules(Cfg.RxBufferGranules),
    .Sec           (Cfg.EnableSec)
  ) u_rx_order (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_flit      (order_flit),
    .link         (link),
    .ctrl         (ctrl),
    .adv          (adv),
    .nak_taken    (nak_taken),
    .m_axis_req   (m_axis_req),
    .m_axis_rsp   (m_axis_rsp),
    .m_vc_ready   (m_vc_ready),
    .red_granules (red_granules),
    .release_seq  (release_seq),
    .stage_ready  (stage_ready),
    .stage_valid  (stage_valid),
    .stage_body   (stage_body),
    .verdict_pass (verdict_pass),
    .plain_valid  (plain_valid),
    .plain_body   (plain_body),
    .peek_seq     (peek_seq),
    .peek_held    (peek_held),
    .peek_slot    (peek_slot),
    .next_valid   (next_valid),
    .next_slot    (next_slot),
    .held_slots   (held_slots),
    .flit_received(flit_received),
    .duplicate    (duplicate),
    .out_of_window(out_of_window),
    .nak_sent     (nak_sent),
    .lost_message (rx_lost_message)
  );

  // One pulse per flit with an uncorrectable codeword
  assign flit_uncorrectable = dec_uncorrectable && dec_half.valid && dec_half.second;

  // Status and events
  always_comb begin
    status              = lsm_status;
    status.tx_ack_point = ack_point;
    status.rx_release   = release_seq;
  end

  // Merge the transmit and receive lost-message pulses, which can come in the same cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_merge_q <= '0;
    end else begin
      lost_merge_q <= lost_merge_q + 8'(tx_lost_message) + 8'(rx_lost_message)
                    - 8'(lost_merge_q != '0);
    end
  end

  always_comb begin
    events                   = '0;
    events.flit_sent         = flit_sent;
    events.flit_received     = flit_received;
    events.crc_error         = crc_error;
    events.fec_corrected     = dec_corrected;
    events.fec_uncorrectable = flit_uncorrectable;
    events.tag_error         = tag_error;
    events.duplicate         = duplicate;
    events.out_of_window     = out_of_window;
    events.nak_sent          = nak_sent;
    events.nak_received      = nak_received;
    events.replay            = replay_event;
    events.go_back_n         = go_back_n;
    events.timer_expiry      = timer_expiry;
    events.retrain           = retrain_event;
    events.training_timeout  = timeout_event;
    events.tkeep_error       = tkeep_error;
    events.overlength        = overlength;
    events.framing_error     = framing_error;
    events.lost_message      = lost_merge_q != '0;
    events.vc2_discard       = vc2_discard;
  end

`ifndef SYNTHESIS
  // Merged lost-message pulses never wrap
  assert property (@(posedge clk) disable iff (!rst_n) lost_merge_q < 8'hFE)
  else $error("lmg_port: lost-message pulses overflow");
`endif

endmodule
