// Transmit credit accounting

module lmg_tx_credit
  import lmg_pkg::*;
  import lmg_tx_pkg::*;
(
  input  logic                                        clk,
  input  logic                                        rst_n,
  input  lmg_rx_ctl_t                                 rx_ctl,
  input  logic                                        reinit,
  input  logic                                        peer_engine_mode,
  input  logic                                        consume,
  input  lmg_vc_e                                     consume_vc,
  input  logic        [CountBits-1:0]                 consume_count,
  output logic        [   NumVcs-1:0]                 start_ok,
  output logic        [   NumVcs-1:0][CreditBits-1:0] available
);

  localparam logic [CreditBits-1:0] StartLimit = CreditBits'(StartCredit);

  logic [NumVcs-1:0][CreditBits-1:0] sent_q;
  logic [NumVcs-1:0][CreditBits-1:0] limit_q;
  logic [NumVcs-1:0]                 start_ok_q;

  logic [NumVcs-1:0][CreditBits-1:0] sent_d;
  logic [NumVcs-1:0][CreditBits-1:0] limit_d;
  logic [NumVcs-1:0][CreditBits-1:0] room_d;

  // Count granules sent and take the latest limit of each VC
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      sent_d[v]  = sent_q[v];
      limit_d[v] = limit_q[v];
      if (consume && consume_vc == lmg_vc_e'(v)) begin
        sent_d[v] = sent_q[v] + CreditBits'(consume_count);
      end
      if (rx_ctl.valid && rx_ctl.header.credit_vc == v[1:0]) begin
        limit_d[v] = rx_ctl.header.credit_limit;
      end
      room_d[v] = limit_d[v] - sent_d[v];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q     <= '0;
      limit_q    <= '0;
      start_ok_q <= '0;
    end else if (reinit) begin
      sent_q     <= '0;
      limit_q    <= '0;
      start_ok_q <= '0;
    end else begin
      sent_q  <= sent_d;
      limit_q <= limit_d;
      for (int v = 0; v < NumVcs; v++) begin
        start_ok_q[v] <= (room_d[v] >= StartLimit);
      end
    end
  end

  // Leave VC 2 ungated toward an engine-mode peer
  always_comb begin
    start_ok = start_ok_q;
    if (peer_engine_mode) begin
      start_ok[VcReduction] = 1'b1;
    end
    for (int v = 0; v < NumVcs; v++) begin
      available[v] = limit_q[v] - sent_q[v];
    end
  end

`ifndef SYNTHESIS
  property p_credit_not_overrun;
    @(posedge clk) disable iff (!rst_n)
      (consume && !reinit && !(peer_engine_mode && consume_vc == VcReduction))
      |-> (CreditBits'(consume_count) <= available[consume_vc]);
  endproperty
  a_credit_not_overrun :
  assert property (p_credit_not_overrun);

  // Credit conserved per VC: the limit's advance is returned, every granule taken is spent
  localparam logic [CreditBits-1:0] GrantLimit = CreditBits'(LmgCfgBuild.RxBufferGranules);

  logic [NumVcs-1:0][CreditBits-1:0] credit_returned;
  logic [NumVcs-1:0][CreditBits-1:0] credit_spent;
  logic [NumVcs-1:0]                 ungated_q;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      credit_returned[v] = '0;
      credit_spent[v]    = '0;
      if (rx_ctl.valid && rx_ctl.header.credit_vc == v[1:0]) begin
        credit_returned[v] = rx_ctl.header.credit_limit - limit_q[v];
      end
      if (consume && consume_vc == lmg_vc_e'(v)) begin
        credit_spent[v] = CreditBits'(consume_count);
      end
    end
  end

  // Mark VC 2 once it is spent ungated, until the next re-initialization
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ungated_q <= '0;
    end else if (reinit) begin
      ungated_q <= '0;
    end else if (consume && peer_engine_mode && consume_vc == VcReduction) begin
      ungated_q[VcReduction] <= 1'b1;
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_credit
    a_credit_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !reinit |=> available[v] ==
                                 $past(CreditBits'(available[v] + credit_returned[v] - credit_spent[v])))
    else $error("lmg_tx_credit: VC %0d credit not conserved", v);

    a_credit_restart :
    assert property (@(posedge clk) disable iff (!rst_n) reinit |=> available[v] == '0)
    else $error("lmg_tx_credit: VC %0d credit left after re-initialization", v);

    // Never negative and never over the peer's buffer
    a_credit_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) !ungated_q[v] |-> available[v] <= GrantLimit)
    else $error("lmg_tx_credit: VC %0d credit %0d outside 0 to %0d", v, available[v], GrantLimit);
  end
`endif

endmodule
