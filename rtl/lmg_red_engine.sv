// Reduction engine

module lmg_red_engine
  import lmg_pkg::*;
#(
  parameter lmg_cfg_t Cfg = lmg_pkg::LmgCfgDefault
) (
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  lmg_granule_t [NumPorts-1:0][SlotsPerHalf-1:0] granules,
  input  logic [NumPorts-1:0]                           engine_mode,
  output logic [NumPorts-1:0]                           result_valid,
  output lmg_red_msg_t                                  result,
  input  logic [NumPorts-1:0]                           result_ready,
  input  lmg_reg_req_t                                  reg_req,
  output lmg_reg_rsp_t                                  reg_rsp,
  output logic                                          irq,
  output logic [NumPorts-1:0]                           discard
);

  localparam int unsigned NumCtx = Cfg.NumContexts;

  lmg_alu_req_t                     alu_req;
  lmg_alu_inject_t                  alu_inject;
  lmg_alu_rsp_t                     alu_rsp;
  logic                             rewind;
  logic                             stall;
  logic                             free_valid;
  logic [ContextBits-1:0]           free_context;
  logic                             residue_event;
  logic                             poisoned_event;
  logic                             result_event;
  logic [NumPorts-1:0]              port_mask;
  logic [NumCtx-1:0]                ctx_enable;
  logic [NumCtx-1:0][ChunkBits-1:0] free_chunk;

  lmg_red_ctx #(
    .Cfg(Cfg)
  ) u_ctx (
    .clk         (clk),
    .rst_n       (rst_n),
    .granules    (granules),
    .engine_mode (engine_mode),
    .reg_req     (reg_req),
    .reg_rsp     (reg_rsp),
    .irq         (irq),
    .discard     (discard),
    .alu_req     (alu_req),
    .alu_inject  (alu_inject),
    .rewind      (rewind),
    .stall       (stall),
    .free_valid  (free_valid),
    .free_context(free_context),
    .residue_event (residue_event),
    .poisoned_event(poisoned_event),
    .result_event  (result_event),
    .port_mask   (port_mask),
    .ctx_enable  (ctx_enable),
    .free_chunk  (free_chunk)
  );

  lmg_red_alu u_alu (
    .clk       (clk),
    .rst_n     (rst_n),
    .alu_req   (alu_req),
    .alu_inject(alu_inject),
    .alu_rsp   (alu_rsp)
  );

  lmg_red_out #(
    .Cfg(Cfg)
  ) u_out (
    .clk         (clk),
    .rst_n       (rst_n),
    .alu_rsp     (alu_rsp),
    .result_valid(result_valid),
    .result      (result),
    .result_ready(result_ready),
    .issue_valid (alu_req.valid),
    .port_mask   (port_mask),
    .ctx_enable  (ctx_enable),
    .free_chunk  (free_chunk),
    .free_valid  (free_valid),
    .free_context(free_context),
    .rewind      (rewind),
    .stall       (stall),
    .residue_event (residue_event),
    .poisoned_event(poisoned_event),
    .result_event  (result_event)
  );

`ifndef SYNTHESIS
  // Results leave only as counted events, one cycle later
  assert property (@(posedge clk) disable iff (!rst_n) (|result_valid) |=> result_event)
  else $error("lmg_red_engine: result pushed without its event");

  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid != '0 |-> result.header.result && (result.header.rank == '0))
  else $error("lmg_red_engine: result header malformed");

  // Every armed beat is counted once in RESIDUES, through the ALU and the verdict
  localparam int unsigned InjectDelay = (MaxRanks - 1) * 5 + 1 + 3;

  a_inject_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_inject.valid && (alu_inject.stage != 2'd3) |-> ##InjectDelay residue_event)
  else $error("lmg_red_engine: armed beat without a counted residue error");
`endif

endmodule
