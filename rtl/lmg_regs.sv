// Tile register block

module lmg_regs
  import lmg_pkg::*;
#(
  parameter lmg_cfg_t Cfg = LmgCfgDefault
) (
  input  logic                                  clk,
  input  logic                                  rst_n,

  // Core-side access from the bridge
  input  logic                                  core_req,
  input  logic                                  core_write,
  input  logic [ApbAddrBits-1:0]                core_addr,
  input  logic [ApbDataBits-1:0]                core_wdata,
  input  logic [3:0]                            core_strb,
  output logic                                  core_done,
  output logic                                  core_error,
  output logic [ApbDataBits-1:0]                core_rdata,

  // Ports
  output lmg_port_ctrl_t   [NumPorts-1:0]       port_ctrl,
  input  lmg_port_status_t [NumPorts-1:0]       port_status,
  input  lmg_port_event_t  [NumPorts-1:0]       port_events,

  // Unit windows
  output lmg_reg_req_t                          red_reg_req,
  input  lmg_reg_rsp_t                          red_reg_rsp,
  input  logic                                  red_irq,
  output lmg_reg_req_t     [NumPorts-1:0]       sec_reg_req,
  input  lmg_reg_rsp_t     [NumPorts-1:0]       sec_reg_rsp,
  input  logic             [NumPorts-1:0]       sec_irq,

  output logic                                  irq
);

  localparam logic [31:0] IdValue = 32'h4C4D_474C;
  localparam int unsigned CounterBits = 32;

  // Block decode, address bits 15:12
  localparam logic [3:0] BlockGlobal = 4'h0;
  localparam logic [3:0] BlockPort = 4'h1;

  // Global offsets
  localparam logic [11:0] GlobalId = 12'h000;
  localparam logic [11:0] GlobalBuild = 12'h004;
  localparam logic [11:0] GlobalIrq = 12'h008;
  localparam logic [11:0] GlobalScratch = 12'h00C;

  // Port offsets
  localparam logic [9:0] PortCtrl = 10'h000;
  localparam logic [9:0] PortVcWeight = 10'h004;
  localparam logic [9:0] PortReplay = 10'h008;
  localparam logic [9:0] PortHeartbeat = 10'h00C;
  localparam logic [9:0] PortErrorWindow = 10'h010;
  localparam logic [9:0] PortLockLoss = 10'h014;
  localparam logic [9:0] PortTraining = 10'h018;
  localparam logic [9:0] PortStatus = 10'h020;
  localparam logic [9:0] PortSeq = 10'h024;
  localparam logic [9:0] PortIrqStatus = 10'h030;
  localparam logic [9:0] PortIrqEnable = 10'h034;
  localparam logic [9:0] PortCounterClear = 10'h038;
  localparam logic [9:0] PortCounterBase = 10'h040;

  // Control defaults
  localparam logic [15:0] DefaultReplayPeriod = 16'd256;
  localparam logic [7:0] DefaultReplayLimit = 8'd8;
  localparam logic [19:0] DefaultHeartbeat = 20'd4096;
  localparam logic [4:0] DefaultWindowLog2 = 5'd12;
  localparam logic [15:0] DefaultThreshold = 16'd64;
  localparam logic [7:0] DefaultLockLoss = 8'd16;
  localparam logic [19:0] DefaultTrainingTimeout = 20'd65536;

  typedef enum logic [1:0] {
    RegIdle,
    RegRed,
    RegSec,
    RegReply
  } reg_state_e;

  reg_state_e                                       state;
  logic [31:0]                                      scratch;
  lmg_port_ctrl_t [NumPorts-1:0]                    ctrl_q;
  logic [NumPorts-1:0][NumPortEvents-1:0]           irq_status;
  logic [NumPorts-1:0][NumPortEvents-1:0]           irq_enable;
  logic [NumPorts-1:0][NumPortEvents-1:0][CounterBits-1:0] counter;
  logic [NumPorts-1:0]                              counter_clear;
  logic [NumPorts-1:0]                              retrain_pulse;
  logic [ApbDataBits-1:0]                           read_data;
  logic                                             read_error;
  logic [ApbDataBits-1:0]                           reply_data;
  logic                                             reply_error;
  logic [1:0]                                       sec_port;

  logic [3:0]                                       block;
  logic [1:0]                                       port_index;
  logic [9:0]                                       port_offset;
  logic                                             is_red;
  logic                                             is_sec;
  logic                                             local_write;
  logic [ApbDataBits-1:0]                           write_mask;
  logic [ApbDataBits-1:0]                           port_word;
  logic                                             port_word_valid;
  logic [ApbDataBits-1:0]                           port_merged;
  logic [NumPorts-1:0]                              port_irq;

  assign block       = core_addr[15:12];
  assign port_index  = core_addr[11:10];
  assign port_offset = core_addr[9:0];
  assign is_red      = Cfg.EnableReduction && (core_addr[15:14] == 2'b01);
  assign is_sec      = Cfg.EnableSec && core_addr[15];
  assign local_write = core_req && core_write && !is_red && !is_sec;

  // Expand byte strobes
  assign write_mask = strobe_mask(core_strb);

  // Current value of the addressed port register that software can write
  always_comb begin
    port_word       = '0;
    port_word_valid = 1'b1;
    unique case (port_offset)
      PortCtrl: begin
        port_word = {28'd0, 1'b0, ctrl_q[port_index].engine_mode,
                     ctrl_q[port_index].fec_flag_only, ctrl_q[port_index].enable};
      end
      PortVcWeight:    port_word = {16'd0, ctrl_q[port_index].vc_weight};
      PortReplay: begin
        port_word = {8'd0, ctrl_q[port_index].replay_limit, ctrl_q[port_index].replay_period};
      end
      PortHeartbeat:   port_word = {12'd0, ctrl_q[port_index].heartbeat_period};
      PortErrorWindow: begin
        port_word = {ctrl_q[port_index].error_threshold, 11'd0,
                     ctrl_q[port_index].error_window_log2};
      end
      PortLockLoss:    port_word = {24'd0, ctrl_q[port_index].lock_loss_run};
      PortTraining:    port_word = {12'd0, ctrl_q[port_index].training_timeout};
      PortIrqEnable:   port_word = 32'(irq_enable[port_index]);
      default:         port_word_valid = 1'b0;
    endcase
  end

  // Keep the bytes whose strobe is clear
  assign port_merged = (port_word & ~write_mask) | (core_wdata & write_mask);

  // Read mux for local registers
  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    if (block == BlockGlobal) begin
      unique case (core_addr[11:0])
        GlobalId:      read_data = IdValue;
        GlobalBuild:   read_data = {30'd0, Cfg.EnableSec, Cfg.EnableReduction};
        GlobalIrq:     read_data = {26'd0, |sec_irq, red_irq, port_irq};
        GlobalScratch: read_data = scratch;
        default:       read_error = 1'b1;
      endcase
    end else if (block == BlockPort) begin
      read_error = 1'b0;
      if (port_offset >= PortCounterBase &&
          port_offset < PortCounterBase + 10'(4 * NumPortEvents)) begin
        read_data = counter[port_index][(port_offset - PortCounterBase) >> 2];
      end else if (port_word_valid) begin
        read_data = port_word;
      end else begin
        unique case (port_offset)
          PortStatus: begin
            read_data = {port_status[port_index].lane_skew, 9'd0,
                         port_status[port_index].peer_sec,
                         port_status[port_index].peer_engine_mode,
                         port_status[port_index].training_failed,
                         port_status[port_index].lane_reversed,
                         port_status[port_index].link_state};
          end
          PortSeq: begin
            read_data = {6'd0, port_status[port_index].rx_release, 6'd0,
                         port_status[port_index].tx_ack_point};
          end
          PortIrqStatus:    read_data = 32'(irq_status[port_index]);
          PortCounterClear: read_data = '0;
          default:          read_error = 1'b1;
        endcase
      end
    end else begin
      read_error = 1'b1;
    end
  end

  // Access sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= RegIdle;
      reply_data  <= '0;
      reply_error <= 1'b0;
      sec_port    <= '0;
    end else begin
      unique case (state)
        RegIdle: begin
          if (core_req) begin
            if (is_red) begin
              state <= RegRed;
            end else if (is_sec) begin
              sec_port <= core_addr[13:12];
              state    <= RegSec;
            end else begin
              reply_data  <= core_write ? '0 : read_data;
              reply_error <= read_error;
              state       <= RegReply;
            end
          end
        end
        RegRed: begin
          if (red_reg_rsp.valid) begin
            reply_data  <= red_reg_rsp.rdata;
            reply_error <= red_reg_rsp.error;
            state       <= RegReply;
          end
        end
        RegSec: begin
          if (sec_reg_rsp[sec_port].valid) begin
            reply_data  <= sec_reg_rsp[sec_port].rdata;
            reply_error <= sec_reg_rsp[sec_port].error;
            state       <= RegReply;
          end
        end
        default: begin
          state <= RegIdle;
        end
      endcase
    end
  end

  assign core_done  = (state == RegReply);
  assign core_rdata = reply_data;
  assign core_error = reply_error;

  // Forward unit windows
  always_comb begin
    red_reg_req       = '0;
    red_reg_req.valid = core_req && is_red;
    red_reg_req.write = core_write;
    red_reg_req.addr  = core_addr[13:0];
    red_reg_req.wdata = core_wdata;
    red_reg_req.strb  = core_strb;
    for (int p = 0; p < NumPorts; p++) begin
      sec_reg_req[p]       = '0;
      sec_reg_req[p].valid = core_req && is_sec && (core_addr[13:12] == 2'(p));
      sec_reg_req[p].write = core_write;
      sec_reg_req[p].addr  = {2'b00, core_addr[11:0]};
      sec_reg_req[p].wdata = core_wdata;
      sec_reg_req[p].strb  = core_strb;
    end
  end

  // Global writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch <= '0;
    end else if (local_write && block == BlockGlobal && core_addr[11:0] == GlobalScratch) begin
      scratch <= (scratch & ~write_mask) | (core_wdata & write_mask);
    end
  end

  // Port control writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        ctrl_q[p]                   <= '0;
        ctrl_q[p].enable            <= 1'b1;
        ctrl_q[p].vc_weight         <= {NumVcs{4'd1}};
        ctrl_q[p].replay_period     <= DefaultReplayPeriod;
        ctrl_q[p].replay_limit      <= DefaultReplayLimit;
        ctrl_q[p].heartbeat_period  <= DefaultHeartbeat;
        ctrl_q[p].error_window_log2 <= DefaultWindowLog2;
        ctrl_q[p].error_threshold   <= DefaultThreshold;
        ctrl_q[p].lock_loss_run     <= DefaultLockLoss;
        ctrl_q[p].training_timeout  <= DefaultTrainingTimeout;
        irq_enable[p]               <= '0;
      end
      retrain_pulse <= '0;
      counter_clear <= '0;
    end else begin
      retrain_pulse <= '0;
      counter_clear <= '0;
      if (local_write && block == BlockPort) begin
        unique case (port_offset)
          PortCtrl: begin
            if (core_strb[0]) begin
              ctrl_q[port_index].enable        <= core_wdata[0];
              ctrl_q[port_index].fec_flag_only <= core_wdata[1];
              ctrl_q[port_index].engine_mode   <= core_wdata[2] && Cfg.EnableReduction;
              retrain_pulse[port_index]        <= core_wdata[3];
            end
          end
          PortVcWeight: begin
            ctrl_q[port_index].vc_weight <= port_merged[15:0];
          end
          PortReplay: begin
            ctrl_q[port_index].replay_period <= port_merged[15:0];
            ctrl_q[port_index].replay_limit  <= port_merged[23:16];
          end
          PortHeartbeat: begin
            ctrl_q[port_index].heartbeat_period <= port_merged[19:0];
          end
          PortErrorWindow: begin
            ctrl_q[port_index].error_window_log2 <= port_merged[4:0];
            ctrl_q[port_index].error_threshold   <= port_merged[31:16];
          end
          PortLockLoss: begin
            ctrl_q[port_index].lock_loss_run <= port_merged[7:0];
          end
          PortTraining: begin
            ctrl_q[port_index].training_timeout <= port_merged[19:0];
          end
          PortIrqEnable: begin
            irq_enable[port_index] <= port_merged[NumPortEvents-1:0];
          end
          PortCounterClear: begin
            counter_clear[port_index] <= core_wdata[0] && core_strb[0];
          end
          default: begin
          end
        endcase
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_ctrl[p]         = ctrl_q[p];
      port_ctrl[p].retrain = retrain_pulse[p];
    end
  end

  // Saturating event counters and interrupt status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter    <= '0;
      irq_status <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int e = 0; e < NumPortEvents; e++) begin
          if (counter_clear[p]) begin
            counter[p][e] <= '0;
          end else if (port_events[p][e] && counter[p][e] != '1) begin
            counter[p][e] <= counter[p][e] + 1'b1;
          end
        end
        if (local_write && block == BlockPort && port_index == 2'(p) &&
            port_offset == PortIrqStatus) begin
          irq_status[p] <= (irq_status[p] & ~(core_wdata[NumPortEvents-1:0] &
                                              write_mask[NumPortEvents-1:0])) | port_events[p];
        end else begin
          irq_status[p] <= irq_status[p] | port_events[p];
        end
      end
    end
  end

  // Interrupt output
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_irq[p] = |(irq_status[p] & irq_enable[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |port_irq || red_irq || |sec_irq;
    end
  end

`ifndef SYNTHESIS
  // One access at a time
  assert property (@(posedge clk) disable iff (!rst_n) core_req |-> state == RegIdle)
  else $error("lmg_regs: request while busy");

  // Unit windows answer only when asked
  assert property (@(posedge clk) disable iff (!rst_n)
    red_reg_rsp.valid |-> state == RegRed)
  else $error("lmg_regs: unexpected reduction register response");
`endif

endmodule
