// Reduction register window

module lmg_red_regs
  import lmg_pkg::*;
#(
  parameter lmg_cfg_t Cfg = LmgCfgDefault,
  localparam int unsigned NumCtx = Cfg.NumContexts,
  localparam int unsigned SlotBits = 8,
  localparam int unsigned CountBits = SlotBits + 1,
  localparam int unsigned EventBits = 6
) (
  input  logic                                             clk,
  input  logic                                             rst_n,
  input  lmg_reg_req_t                                     reg_req,
  output lmg_reg_rsp_t                                     reg_rsp,
  output logic                                             irq,

  // Engine control
  output logic                                             red_enable,
  output logic [NumPorts-1:0]                              port_mask,
  output logic                                             inject_armed,
  output logic [1:0]                                       inject_stage,
  output logic [5:0]                                       inject_lane,
  input  logic                                             inject_taken,

  // Context table
  output logic [NumCtx-1:0]                                ctx_enable,
  output lmg_fmt_e [NumCtx-1:0]                            ctx_fmt,
  output lmg_op_e [NumCtx-1:0]                             ctx_op,
  output logic [NumCtx-1:0][2:0]                           ctx_ranks,
  output logic [NumCtx-1:0][MaxRanks-1:0][RankBits-1:0]    ctx_port,
  output logic [NumCtx-1:0][NumPorts-1:0][SlotBits-1:0]    slot_base,
  output logic [NumCtx-1:0][NumPorts-1:0][CountBits-1:0]   slot_count,
  output logic                                             clear_valid,
  output logic [ContextBits-1:0]                           clear_context,
  input  logic [NumCtx-1:0][ChunkBits-1:0]                 issue_chunk,

  // Events, counted per cycle
  input  logic [EventBits-1:0]                             discard_count,
  input  logic [2:0]                                       checksum_count,
  input  logic                                             residue_event,
  input  logic                                             poisoned_event,
  input  logic                                             result_event
);

  localparam int unsigned NumCounters = 5;
  localparam int unsigned CtxIdxBits = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned CfgBits = 16;
  localparam int unsigned CtxDataBits = 16 + CountBits;

  // Register offsets
  localparam logic [13:0] AddrCtrl = 14'h000;
  localparam logic [13:0] AddrPortMask = 14'h004;
  localparam logic [13:0] AddrInject = 14'h008;
  localparam logic [13:0] AddrCounter0 = 14'h010;
  localparam logic [13:0] AddrIrqStatus = 14'h024;
  localparam logic [13:0] AddrIrqEnable = 14'h028;
  localparam logic [13:0] AddrCntClear = 14'h02C;
  localparam int unsigned CtxBit = 13;
  localparam int unsigned InjectArmBit = 31;

  // Word inside a context block
  localparam logic [2:0] CtxWordCfg = 3'd0;
  localparam logic [2:0] CtxWordStatus = 3'd5;

  typedef logic [CtxIdxBits-1:0] ctx_idx_t;

  logic [NumCtx-1:0][CfgBits-1:0]   ctx_cfg_q;
  logic [NumCounters-1:0][31:0]     counter_q;
  logic [NumCounters-1:0]           irq_status_q;
  logic [NumCounters-1:0]           irq_enable_q;

  logic                             is_write;
  logic                             is_ctx;
  logic [7:0]                       ctx_index;
  logic [2:0]                       ctx_word;
  logic                             ctx_in_range;
  ctx_idx_t                         ctx_idx;
  logic                             counter_clear;
  logic [NumCounters-1:0][31:0]     increment;
  logic                             ctx_write;
  logic                             ctx_clear;

  // Context write, one cycle behind the request
  logic                             write_valid_q;
  ctx_idx_t                         write_index_q;
  logic [2:0]                       write_word_q;
  logic [CtxDataBits-1:0]           write_data_q;
  logic [3:0]                       write_strb_q;
  logic                             clear_valid_q;
  logic [ContextBits-1:0]           clear_context_q;

  // Decode
  assign is_write     = reg_req.valid && reg_req.write;
  assign is_ctx       = reg_req.addr[CtxBit];
  assign ctx_index    = reg_req.addr[12:5];
  assign ctx_word     = reg_req.addr[4:2];
  assign ctx_in_range = 32'(ctx_index) < NumCtx;
  assign ctx_idx      = CtxIdxBits'(ctx_index);
  assign counter_clear = is_write && !is_ctx && (reg_req.addr == AddrCntClear) &&
                         reg_req.strb[0] && reg_req.wdata[0];
  assign ctx_write     = is_write && is_ctx && ctx_in_range;

  // Control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      red_enable   <= 1'b0;
      port_mask    <= '1;
      inject_armed <= 1'b0;
      inject_stage <= '0;
      inject_lane  <= '0;
      irq_enable_q <= '0;
    end else begin
      if (inject_taken) begin
        inject_armed <= 1'b0;
      end
      if (is_write && !is_ctx) begin
        case (reg_req.addr)
          AddrCtrl: begin
            if (reg_req.strb[0]) red_enable <= reg_req.wdata[0];
          end
          AddrPortMask: begin
            if (reg_req.strb[0]) port_mask <= reg_req.wdata[NumPorts-1:0];
          end
          AddrInject: begin
            if (reg_req.strb[3]) inject_armed <= reg_req.wdata[InjectArmBit];
            if (reg_req.strb[1]) inject_stage <= reg_req.wdata[9:8];
            if (reg_req.strb[0]) inject_lane <= reg_req.wdata[5:0];
          end
          AddrIrqEnable: begin
            if (reg_req.strb[0]) irq_enable_q <= reg_req.wdata[NumCounters-1:0];
          end
          default: ;
        endcase
      end
    end
  end

  // Clear the state of a context that is disabled or newly enabled
  assign ctx_clear = ctx_write && (ctx_word == CtxWordCfg) && reg_req.strb[0] &&
                     !(reg_req.wdata[0] && ctx_cfg_q[ctx_idx][0]);

  // Hold the context write for one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q   <= 1'b0;
      write_index_q   <= '0;
      write_word_q    <= '0;
      write_data_q    <= '0;
      write_strb_q    <= '0;
      clear_valid_q   <= 1'b0;
      clear_context_q <= '0;
    end else begin
      write_valid_q <= ctx_write;
      clear_valid_q <= ctx_clear;
      if (ctx_write) begin
        write_index_q   <= ctx_idx;
        write_word_q    <= ctx_word;
        write_data_q    <= reg_req.wdata[CtxDataBits-1:0];
        write_strb_q    <= reg_req.strb;
        clear_context_q <= ContextBits'(ctx_index);
      end
    end
  end

  // Context configuration and slots, written in the cycle of the clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        ctx_cfg_q[c]  <= '0;
        slot_base[c]  <= '0;
        slot_count[c] <= '0;
      end
    end else if (write_valid_q) begin
      if (write_word_q == CtxWordCfg) begin
        if (write_strb_q[0]) ctx_cfg_q[write_index_q][7:0] <= write_data_q[7:0];
        if (write_strb_q[1]) ctx_cfg_q[write_index_q][15:8] <= write_data_q[15:8];
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (write_word_q == 3'(p + 1)) begin
          if (write_strb_q[0]) slot_base[write_index_q][p] <= write_data_q[7:0];
          if (write_strb_q[2]) slot_count[write_index_q][p][7:0] <= write_data_q[23:16];
          if (write_strb_q[3]) begin
            slot_count[write_index_q][p][CountBits-1] <= write_data_q[CtxDataBits-1];
          end
        end
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    assign ctx_enable[c] = ctx_cfg_q[c][0];
    assign ctx_fmt[c]    = lmg_fmt_e'(ctx_cfg_q[c][2:1]);
    assign ctx_op[c]     = lmg_op_e'(ctx_cfg_q[c][4:3]);
    assign ctx_ranks[c]  = ctx_cfg_q[c][7:5];
    for (genvar r = 0; r < MaxRanks; r++) begin : g_rank
      assign ctx_port[c][r] = ctx_cfg_q[c][8+2*r+:2];
    end
  end

  assign clear_valid   = clear_valid_q;
  assign clear_context = clear_context_q;

  // Counters
  assign increment[0] = 32'(discard_count);
  assign increment[1] = 32'(checksum_count);
  assign increment[2] = 32'(residue_event);
  assign increment[3] = 32'(poisoned_event);
  assign increment[4] = 32'(result_event);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q    <= '0;
      irq_status_q <= '0;
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        if (counter_clear) begin
          counter_q[i] <= '0;
        end else if (increment[i] != '0) begin
          counter_q[i] <= ({1'b0, counter_q[i]} + {1'b0, increment[i]} > 33'hFFFF_FFFF) ?
                          '1 : counter_q[i] + increment[i];
        end
        if (increment[i] != '0) begin
          irq_status_q[i] <= 1'b1;
        end else if (is_write && !is_ctx && (reg_req.addr == AddrIrqStatus) &&
                     reg_req.strb[0] && reg_req.wdata[i]) begin
          irq_status_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // Read data
  logic [31:0] read_data;
  logic        read_error;

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    if (is_ctx) begin
      if (!ctx_in_range) begin
        read_error = 1'b1;
      end else if (ctx_word == CtxWordCfg) begin
        read_data = 32'(ctx_cfg_q[ctx_idx]);
      end else if (ctx_word == CtxWordStatus) begin
        read_data = 32'(issue_chunk[ctx_idx]);
      end else if (ctx_word <= 3'(NumPorts)) begin
        read_data[7:0]           = slot_base[ctx_idx][ctx_word-1'b1];
        read_data[16+:CountBits] = slot_count[ctx_idx][ctx_word-1'b1];
      end else begin
        read_error = 1'b1;
      end
    end else begin
      case (reg_req.addr)
        AddrCtrl:      read_data = 32'(red_enable);
        AddrPortMask:  read_data = 32'(port_mask);
        AddrInject:    read_data = {inject_armed, 21'd0, inject_stage, 2'd0, inject_lane};
        AddrCounter0:  read_data = counter_q[0];
        AddrCounter0 + 14'h4: read_data = counter_q[1];
        AddrCounter0 + 14'h8: read_data = counter_q[2];
        AddrCounter0 + 14'hC: read_data = counter_q[3];
        AddrCounter0 + 14'h10: read_data = counter_q[4];
        AddrIrqStatus: read_data = 32'(irq_status_q);
        AddrIrqEnable: read_data = 32'(irq_enable_q);
        AddrCntClear:  read_data = '0;
        default:       read_error = 1'b1;
      endcase
    end
  end

  // Answer one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp.valid <= reg_req.valid;
      reg_rsp.error <= reg_req.valid && read_error;
      reg_rsp.rdata <= (reg_req.valid && !reg_req.write && !read_error) ? read_data : '0;
    end
  end

`ifndef SYNTHESIS
  // One answer per request
  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid |=> reg_rsp.valid)
  else $error("lmg_red_regs: request without an answer");

  assert property (@(posedge clk) disable iff (!rst_n) !reg_req.valid |=> !reg_rsp.valid)
  else $error("lmg_red_regs: answer without a request");

  // A held context write is applied before the next request is decoded
  assert property (@(posedge clk) disable iff (!rst_n) write_valid_q |-> !reg_req.valid)
  else $error("lmg_red_regs: request while a context write is held");

  // Clear only with a write of the same context
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_valid_q |-> write_valid_q && (write_word_q == CtxWordCfg) &&
                      (clear_context_q == ContextBits'(write_index_q)))
  else $error("lmg_red_regs: clear without its configuration write");
`endif

endmodule
