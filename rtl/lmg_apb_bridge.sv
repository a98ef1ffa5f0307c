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

  // APB protocol state, Gray coded
  typedef enum logic [1:0] {
    ApbIdle = 2'b00,
    ApbSend = 2'b01,
    ApbWait = 2'b11,
    ApbDone = 2'b10
  } apb_state_e;

  apb_state_e                 apb_state;
  logic [ApbDataBits-1:0]     resp_rdata;
  logic                       resp_good;
  logic                       access;
  logic                       capture;

  // Handshake state on pclk, reset with the core
  logic                       core_alive;
  logic                       captured;
  logic                       req_level;
  logic                       ack_sync;
  logic [ApbAddrBits-1:0]     hold_addr;
  logic [ApbDataBits-1:0]     hold_wdata;
  logic [3:0]                 hold_strb;
  logic                       hold_write;

  // Handshake state on clk
  logic                       req_sync;
  logic                       ack_level;
  logic                       busy;
  logic [ApbDataBits-1:0]     core_rdata_hold;
  logic                       core_error_hold;

  assign access = apb_req.psel && apb_req.penable;

  // Core reset as seen on pclk. It asserts with rst_n and releases two pclk edges after it. The
  // request level, the held fields and the acknowledge synchronizer live in this reset, so an
  // APB reset alone never withdraws or alters a request that the core may be sampling.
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

  // Take a transfer only once the previous handshake has closed, also one left open by an APB
  // reset
  assign capture = (apb_state == ApbIdle) && access && core_alive && !captured && !req_level &&
                   !ack_sync;

  // The fields are captured one edge before the request level rises, and the level rises only
  // if the APB side is still sending then. An APB reset that asserts next to either edge can
  // therefore drop the transfer or let it through, but never send fields that it disturbed,
  // because the fields cannot load again until the level has risen and fallen.
  always_ff @(posedge pclk or negedge core_alive) begin
    if (!core_alive) begin
      captured   <= 1'b0;
      req_level  <= 1'b0;
      hold_addr  <= '0;
      hold_wdata <= '0;
      hold_strb  <= '0;
      hold_write <= 1'b0;
    end else begin
      captured <= capture;
      if (capture) begin
        hold_addr  <= apb_req.paddr;
        hold_wdata <= apb_req.pwdata;
        hold_strb  <= apb_req.pstrb;
        hold_write <= apb_req.pwrite;
      end
      if (captured && apb_state == ApbSend) begin
        req_level <= 1'b1;
      end else if (ack_sync) begin
        req_level <= 1'b0;
      end
    end
  end

  // APB transfer sequencing. The answer is taken as good only with the acknowledge seen while
  // the core is alive, and is loaded in every waiting cycle from the held answer, which the core
  // reset leaves alone. A core reset that asserts next to an edge can then end the transfer
  // with PSLVERR or with the answer the core gave, never with a cleared one.
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_state  <= ApbIdle;
      resp_rdata <= '0;
      resp_good  <= 1'b0;
    end else begin
      unique case (apb_state)
        ApbIdle: begin
          resp_good <= 1'b0;
          if (access && !core_alive) begin
            apb_state <= ApbDone;
          end else if (capture) begin
            apb_state <= ApbSend;
          end
        end
        ApbSend: begin
          apb_state <= core_alive ? ApbWait : ApbDone;
        end
        ApbWait: begin
          resp_rdata <= core_rdata_hold;
          resp_good  <= ack_sync && core_alive && !core_error_hold;
          if (ack_sync || !core_alive) begin
            apb_state <= ApbDone;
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
    apb_rsp.prdata  = resp_good ? resp_rdata : '0;
    apb_rsp.pslverr = (apb_state == ApbDone) && !resp_good;
  end

  // Four-phase handshake, core side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      ack_level <= 1'b0;
    end else begin
      if (core_req) begin
        busy <= 1'b1;
      end
      if (busy && core_done) begin
        busy      <= 1'b0;
        ack_level <= 1'b1;
      end
      if (ack_level && !req_sync) begin
        ack_level <= 1'b0;
      end
    end
  end

  // Held answer, stable from the acknowledge until the next request
  always_ff @(posedge clk) begin
    if (busy && core_done) begin
      core_rdata_hold <= core_rdata;
      core_error_hold <= core_error;
    end
  end

  assign core_req   = req_sync && !ack_level && !busy;
  assign core_write = hold_write;
  assign core_addr  = hold_addr;
  assign core_wdata = hold_wdata;
  assign core_strb  = hold_strb;

`ifndef SYNTHESIS
  // Held request fields stay stable from capture until the request falls
  assert property (@(posedge pclk) disable iff (!core_alive)
    $past(captured || req_level) |->
      $stable(hold_addr) && $stable(hold_wdata) && $stable(hold_strb) && $stable(hold_write))
  else $error("lmg_apb_bridge: request changed while in flight");

  // A request rises only for a transfer that the APB side was still sending, with the previous
  // handshake closed
  assert property (@(posedge pclk) disable iff (!core_alive)
    $rose(req_level) |-> $past(captured) && $past(apb_state == ApbSend) && !$past(ack_sync))
  else $error("lmg_apb_bridge: request raised without a transfer being sent");

  // One completion per access
  assert property (@(posedge pclk) disable iff (!presetn)
    apb_rsp.pready |=> !apb_rsp.pready)
  else $error("lmg_apb_bridge: pready held for two cycles");

  // A good answer only with the acknowledge of a live core
  assert property (@(posedge pclk) disable iff (!presetn)
    $rose(resp_good) |-> $past(ack_sync) && $past(core_alive) && apb_rsp.pready)
  else $error("lmg_apb_bridge: good answer without an acknowledge");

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
