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

  // APB side state
  typedef enum logic [1:0] {
    ApbIdle,
    ApbWait,
    ApbDone
  } apb_state_e;

  apb_state_e                 apb_state;
  logic                       req_level;
  logic                       ack_sync;
  logic                       core_alive_sync;
  logic [ApbAddrBits-1:0]     hold_addr;
  logic [ApbDataBits-1:0]     hold_wdata;
  logic [3:0]                 hold_strb;
  logic                       hold_write;
  logic [ApbDataBits-1:0]     resp_rdata;
  logic                       resp_error;

  // Core side state
  logic                       req_sync;
  logic                       ack_level;
  logic                       armed;
  logic                       busy;
  logic                       core_alive;
  logic [ApbDataBits-1:0]     core_rdata_hold;
  logic                       core_error_hold;

  logic                       access;

  assign access = apb_req.psel && apb_req.penable;

  // Cross request and acknowledge levels
  lmg_sync #(
    .Width(1)
  ) u_req_sync (
    .clk  (clk),
    .rst_n(rst_n),
    .d    (req_level),
    .q    (req_sync)
  );

  // Start with the acknowledge seen high, so that after an APB reset alone a new request waits
  // until the core has closed any handshake that was in flight
  lmg_sync #(
    .Width     (1),
    .ResetValue(1'b1)
  ) u_ack_sync (
    .clk  (pclk),
    .rst_n(presetn),
    .d    (ack_level),
    .q    (ack_sync)
  );

  // Start as alive, so that an APB reset alone does not fail the next transfer. After a core
  // reset the level falls two edges later and a waiting transfer then ends with PSLVERR.
  lmg_sync #(
    .Width     (1),
    .ResetValue(1'b1)
  ) u_alive_sync (
    .clk  (pclk),
    .rst_n(presetn),
    .d    (core_alive),
    .q    (core_alive_sync)
  );

  // Four-phase handshake, APB side
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_state  <= ApbIdle;
      req_level  <= 1'b0;
      hold_addr  <= '0;
      hold_wdata <= '0;
      hold_strb  <= '0;
      hold_write <= 1'b0;
      resp_rdata <= '0;
      resp_error <= 1'b0;
    end else begin
      unique case (apb_state)
        ApbIdle: begin
          if (access) begin
            hold_addr  <= apb_req.paddr;
            hold_wdata <= apb_req.pwdata;
            hold_strb  <= apb_req.pstrb;
            hold_write <= apb_req.pwrite;
            if (!core_alive_sync) begin
              resp_rdata <= '0;
              resp_error <= 1'b1;
              apb_state  <= ApbDone;
            end else if (!ack_sync) begin
              req_level <= 1'b1;
              apb_state <= ApbWait;
            end
          end
        end
        ApbWait: begin
          if (!core_alive_sync) begin
            req_level  <= 1'b0;
            resp_rdata <= '0;
            resp_error <= 1'b1;
            apb_state  <= ApbDone;
          end else if (ack_sync) begin
            req_level  <= 1'b0;
            resp_rdata <= core_rdata_hold;
            resp_error <= core_error_hold;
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
      core_alive      <= 1'b0;
      armed           <= 1'b0;
      busy            <= 1'b0;
      ack_level       <= 1'b0;
      core_rdata_hold <= '0;
      core_error_hold <= 1'b0;
    end else begin
      core_alive <= 1'b1;
      if (!req_sync) begin
        armed <= 1'b1;
      end
      if (armed && req_sync && !ack_level && !busy) begin
        busy <= 1'b1;
      end

      // Refuse a request left over from before a core reset
      if (!armed && req_sync && !ack_level) begin
        ack_level       <= 1'b1;
        core_rdata_hold <= '0;
        core_error_hold <= 1'b1;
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

  assign core_req   = armed && req_sync && !ack_level && !busy;
  assign core_write = hold_write;
  assign core_addr  = hold_addr;
  assign core_wdata = hold_wdata;
  assign core_strb  = hold_strb;

`ifndef SYNTHESIS
  // Held request fields stay stable while the request is up
  assert property (@(posedge pclk) disable iff (!presetn)
    (apb_state == ApbWait) && ($past(apb_state) == ApbWait) |->
      $stable(hold_addr) && $stable(hold_wdata))
  else $error("lmg_apb_bridge: request changed while in flight");

  // One completion per access
  assert property (@(posedge pclk) disable iff (!presetn)
    apb_rsp.pready |=> !apb_rsp.pready)
  else $error("lmg_apb_bridge: pready held for two cycles");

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
