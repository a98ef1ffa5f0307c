// Lamongan-LL tile

module lmg_tile
  import lmg_pkg::*;
#(
  parameter lmg_cfg_t Cfg = LmgCfgDefault,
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

endmodule
