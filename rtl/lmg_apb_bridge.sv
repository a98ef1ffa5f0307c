// APB4 slave and clock-domain bridge

module lmg_apb_bridge
  import lmg_pkg::*;
#(
  parameter type apb_req_t = lmg_apb_req_t,
  parameter type apb_rsp_t = lmg_apb_rsp_t
) (
  input  logic         pclk,
  input  logic         presetn,
  input  apb_req_t     apb_req,
  output apb_rsp_t     apb_rsp,

  input  logic         clk,
  input  logic         rst_n,
  output logic         core_req,
  output logic         core_write,
  output logic [ApbAddrBits-1:0] core_addr,
  output logic [ApbDataBits-1:0] core_wdata,
  output logic [3:0]   core_strb,
  input  logic         core_done,
  input  logic         core_error,
  input  logic [ApbDataBits-1:0] core_rdata
);

  // APB protocol state
  typedef enum logic [1:0] {
    ApbIdle,
    ApbWait,
    ApbDone
  } apb_state_e;

  apb_state_e                 apb_state;
  logic [ApbDataBits-1:0]     resp_rdata;
  logic                       access;
  logic                       start;
  logic                       finish;

  // Handshake state on pclk, reset with the core
  logic                       core_alive;
  logic                       req_level;
  logic                       ack_sync;
  logic [ApbAddrBits-1:0]     hold_addr;
  logic [ApbDataBits-1:0]     hold_wdata;
  logic [3:0]                 hold_strb;
  logic                       hold_write;
  logic                       resp_error;

  // Handshake state on clk
  logic                       req_sync;
  logic                       ack_level;
  logic                       busy;
  logic [ApbDataBits-1:0]     core_rdata_hold;
  logic                       core_error_hold;

  assign access = apb_req.psel && apb_req.penable;

  // Core reset as seen on pclk. It asserts with rst_n and releases two pclk edges after it. The
  // request level, the held fields, the acknowledge synchronizer and the response error flag
  // live in this reset, so an APB reset alone never withdraws or alters a request, and a core
  // reset clears the handshake on both sides at once.
  lmg_reset_sync u_core_alive (
    .clk       (pclk),
    .rst_n     (rst_n),
    .rst_n_sync(core_alive)
  );

  // Cross request and acknowledge levels
  lmg_sync #(
    .Width(1)
  ) u_req_sync (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (req_level),
    .q    (req_sync)
  );

  lmg_sync #(
    .Width(1)
  ) u_ack_sync (
    .clk  (pclk),
    .rst_n(core_alive),
    .d    (ack_level),
    .q    (ack_sync)
  );

  // Start a request only once the previous handshake has closed, also one left open by an APB
  // reset
  assign start  = (apb_state == ApbIdle) && access && core_alive && !req_level && !ack_sync;
  assign finish = (apb_state == ApbWait) && (ack_sync || !core_alive);

  // Request level and held fields
  always_ff @(posedge pclk or negedge core_alive) begin
    if (!core_alive) begin
      req_level  <= 1'b0;
      hold_addr  <= '0;
      hold_wdata <= '0;
      hold_strb  <= '0;
      hold_write <= 1'b0;
    end else if (start) begin
      req_level  <= 1'b1;
      hold_addr  <= apb_req.paddr;
      hold_wdata <= apb_req.pwdata;
      hold_strb  <= apb_req.pstrb;
      hold_write <= apb_req.pwrite;
    end else if (ack_sync) begin
      req_level <= 1'b0;
    end
  end

  // The core reset sets the error flag at once, so a transfer still waiting when it asserts
  // ends with PSLVERR even if its acknowledge is already in the synchronizer. Every other flop
  // that samples the reset on its way to PREADY can then resolve either way without letting a
  // cleared answer through as good.
  always_ff @(posedge pclk or negedge core_alive) begin
    if (!core_alive) begin
      resp_error <= 1'b1;
    end else if (finish) begin
      resp_error <= core_error_hold;
    end
  end

  // APB transfer sequencing
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_state  <= ApbIdle;
      resp_rdata <= '0;
    end else begin
      unique case (apb_state)
        ApbIdle: begin
          if (access && !core_alive) begin
            resp_rdata <= '0;
            apb_state  <= ApbDone;
          end else if (start) begin
            apb_state <= ApbWait;
          end
        end
        ApbWait: begin
          if (finish) begin
            resp_rdata <= core_rdata_hold;
            apb_state  <= ApbDone;
          end
        end
        default: begin
          apb_state <= ApbIdle;
        end
      endcase
    end
  end

  always_comb begin
    apb_rsp         = '0;
    apb_rsp.pready  = (apb_state == ApbDone);
    apb_rsp.prdata  = resp_rdata;
    apb_rsp.pslverr = resp_error;
  end

  // Four-phase handshake, core side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy            <= 1'b0;
      ack_level       <= 1'b0;
      core_rdata_hold <= '0;
      core_error_hold <= 1'b0;
    end else begin
      if (core_req) begin
        busy <= 1'b1;
      end
      if (busy && core_done) begin
        busy            <= 1'b0;
        ack_level       <= 1'b1;
        core_rdata_hold <= core_rdata;
        core_error_hold <= core_error;
      end
      if (ack_level && !req_sync) begin
        ack_level <= 1'b0;
      end
    end
  end

  assign core_req   = req_sync && !ack_level && !busy;
  assign core_write = hold_write;
  assign core_addr  = hold_addr;
  assign core_wdata = hold_wdata;
  assign core_strb  = hold_strb;

`ifndef SYNTHESIS
  // Held request fields stay stable while the request is up
  assert property (@(posedge pclk) disable iff (!core_alive)
    req_level && $past(req_level) |->
      $stable(hold_addr) && $stable(hold_wdata) && $stable(hold_strb) && $stable(hold_write))
  else $error("lmg_apb_bridge: request changed while in flight");

  // A request starts only with the previous handshake closed
  assert property (@(posedge pclk) disable iff (!core_alive)
    $rose(req_level) |-> !$past(ack_sync))
  else $error("lmg_apb_bridge: request raised over an open acknowledge");

  // One completion per access
  assert property (@(posedge pclk) disable iff (!presetn)
    apb_rsp.pready |=> !apb_rsp.pready)
  else $error("lmg_apb_bridge: pready held for two cycles");

  // Every transfer completes with PSLVERR while the core is in reset
  assert property (@(posedge pclk) disable iff (!presetn)
    apb_rsp.pready && !core_alive |-> apb_rsp.pslverr)
  else $error("lmg_apb_bridge: transfer completed without PSLVERR in core reset");

  // Core answers only a request it took
  assert property (@(posedge clk) disable iff (!rst_n)
    core_done |-> busy)
  else $error("lmg_apb_bridge: completion without a request");

  // Present each request for one cycle, then wait for its answer, so that a register file may
  // apply a write in the cycle after its request
  assert property (@(posedge clk) disable iff (!rst_n)
    core_req |=> !core_req && busy)
  else $error("lmg_apb_bridge: request held for a second cycle");
`endif

endmodule
