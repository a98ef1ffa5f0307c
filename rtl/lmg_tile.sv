// Lamongan-LL tile

module lmg_tile
  import lmg_pkg::*;
#(
  parameter lmg_cfg_t Cfg = LmgCfgBuild,
  parameter type axis_req_t = lmg_axis_req_t,
  parameter type axis_rsp_t = lmg_axis_rsp_t,
  parameter type apb_req_t = lmg_apb_req_t,
  parameter type apb_rsp_t = lmg_apb_rsp_t
) (
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  logic                                          pclk,
  input  logic                                          presetn,

  // SerDes lanes
  input  logic      [NumPorts-1:0][NumLanes-1:0][LaneBits-1:0] rx_lane_data,
  input  logic      [NumPorts-1:0][NumLanes-1:0]               rx_lane_valid,
  output logic      [NumPorts-1:0][NumLanes-1:0][LaneBits-1:0] tx_lane_data,
  output logic      [NumPorts-1:0][NumLanes-1:0]               tx_lane_valid,

  // Crossbar streams
  input  axis_req_t [NumPorts-1:0]                      s_axis_req,
  output axis_rsp_t [NumPorts-1:0]                      s_axis_rsp,
  output logic      [NumPorts-1:0][NumVcs-1:0]          s_vc_ready,
  output axis_req_t [NumPorts-1:0]                      m_axis_req,
  input  axis_rsp_t [NumPorts-1:0]                      m_axis_rsp,
  input  logic      [NumPorts-1:0][NumVcs-1:0]          m_vc_ready,

  // Registers
  input  apb_req_t                                      apb_req,
  output apb_rsp_t                                      apb_rsp,
  output logic                                          irq
);

  logic                                core_rst_n;
  logic                                apb_rst_n;

  logic                                core_req;
  logic                                core_write;
  logic [ApbAddrBits-1:0]              core_addr;
  logic [ApbDataBits-1:0]              core_wdata;
  logic [3:0]                          core_strb;
  logic                                core_done;
  logic                                core_error;
  logic [ApbDataBits-1:0]              core_rdata;

  lmg_port_ctrl_t   [NumPorts-1:0]     port_ctrl;
  lmg_port_status_t [NumPorts-1:0]     port_status;
  lmg_port_event_t  [NumPorts-1:0]     port_events;
  lmg_reg_req_t                        red_reg_req;
  lmg_reg_rsp_t                        red_reg_rsp;
  logic                                red_irq;
  lmg_reg_req_t     [NumPorts-1:0]     sec_reg_req;
  lmg_reg_rsp_t     [NumPorts-1:0]     sec_reg_rsp;
  logic             [NumPorts-1:0]     sec_irq;

  logic             [NumPorts-1:0]     result_valid;
  lmg_red_msg_t                        result;
  logic             [NumPorts-1:0]     result_ready;
  lmg_granule_t     [NumPorts-1:0][SlotsPerHalf-1:0] red_granules;
  logic             [NumPorts-1:0]     engine_mode;
  logic             [NumPorts-1:0]     vc2_discard;

  // Release resets synchronously
  lmg_reset_sync u_core_reset (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_n_sync(core_rst_n)
  );

  lmg_reset_sync u_apb_reset (
    .clk       (pclk),
    .rst_n     (presetn),
    .rst_n_sync(apb_rst_n)
  );

  // Registers
  lmg_apb_bridge #(
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_apb_bridge (
    .pclk      (pclk),
    .presetn   (apb_rst_n),
    .apb_req   (apb_req),
    .apb_rsp   (apb_rsp),
    .clk       (clk),
    .rst_n     (core_rst_n),
    .core_req  (core_req),
    .core_write(core_write),
    .core_addr (core_addr),
    .core_wdata(core_wdata),
    .core_strb (core_strb),
    .core_done (core_done),
    .core_error(core_error),
    .core_rdata(core_rdata)
  );

  lmg_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk        (clk),
    .rst_n      (core_rst_n),
    .core_req   (core_req),
    .core_write (core_write),
    .core_addr  (core_addr),
    .core_wdata (core_wdata),
    .core_strb  (core_strb),
    .core_done  (core_done),
    .core_error (core_error),
    .core_rdata (core_rdata),
    .port_ctrl  (port_ctrl),
    .port_status(port_status),
    .port_events(port_events),
    .red_reg_req(red_reg_req),
    .red_reg_rsp(red_reg_rsp),
    .red_irq    (red_irq),
    .sec_reg_req(sec_reg_req),
    .sec_reg_rsp(sec_reg_rsp),
    .sec_irq    (sec_irq),
    .irq        (irq)
  );

  // Ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    lmg_port #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
    ) u_port (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .rx_lane_data (rx_lane_data[p]),
      .rx_lane_valid(rx_lane_valid[p]),
      .tx_lane_data (tx_lane_data[p]),
      .tx_lane_valid(tx_lane_valid[p]),
      .s_axis_req   (s_axis_req[p]),
      .s_axis_rsp   (s_axis_rsp[p]),
      .s_vc_ready   (s_vc_ready[p]),
      .m_axis_req   (m_axis_req[p]),
      .m_axis_rsp   (m_axis_rsp[p]),
      .m_vc_ready   (m_vc_ready[p]),
      .result_valid (result_valid[p]),
      .result       (result),
      .result_ready (result_ready[p]),
      .red_granules (red_granules[p]),
      .engine_mode  (engine_mode[p]),
      .vc2_discard  (vc2_discard[p]),
      .ctrl         (port_ctrl[p]),
      .status       (port_status[p]),
      .events       (port_events[p]),
      .sec_reg_req  (sec_reg_req[p]),
      .sec_reg_rsp  (sec_reg_rsp[p]),
      .sec_irq      (sec_irq[p])
    );
  end

  // Reduction engine
  if (Cfg.EnableReduction) begin : g_red
    lmg_red_engine #(
      .Cfg(Cfg)
    ) u_red_engine (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .granules    (red_granules),
      .engine_mode (engine_mode),
      .result_valid(result_valid),
      .result      (result),
      .result_ready(result_ready),
      .reg_req     (red_reg_req),
      .reg_rsp     (red_reg_rsp),
      .irq         (red_irq),
      .discard     (vc2_discard)
    );
  end else begin : g_no_red
    assign result_valid = '0;
    assign result       = '0;
    assign red_reg_rsp  = '0;
    assign red_irq      = 1'b0;
    assign vc2_discard  = '0;
  end

endmodule
