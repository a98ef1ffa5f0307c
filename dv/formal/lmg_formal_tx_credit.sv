// Transmit credit proof harness

module lmg_formal_tx_credit
  import lmg_pkg::*;
  import lmg_tx_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rx_valid,
    input logic [1:0]            rx_vc,
    input logic [CreditBits-1:0] rx_limit,
    input logic                  reinit,
    input logic                  peer_engine_mode,
    input logic                  consume,
    input lmg_vc_e               consume_vc,
    input logic [CountBits-1:0]  consume_count,
    input logic                  consume_start
);

  localparam int unsigned RefBits = CreditBits + 3;
  localparam int unsigned LeftBits = $clog2(MaxMsgGranules + 1);

  typedef logic signed [RefBits-1:0] ref_t;

  logic                              past_valid = 1'b0;
  lmg_rx_ctl_t                       rx_ctl;
  logic [NumVcs-1:0]                 start_ok;
  logic [NumVcs-1:0][CreditBits-1:0] available;

  logic [NumVcs-1:0][CreditBits-1:0] grant;
  logic [NumVcs-1:0][CreditBits-1:0] ref_limit_q;
  ref_t [NumVcs-1:0]                 ref_avail_q;
  logic [NumVcs-1:0]                 ungated_q;
  logic [NumVcs-1:0][CreditBits-1:0] returned;
  logic [NumVcs-1:0][CreditBits-1:0] consumed;
  logic                              msg_active_q;
  lmg_vc_e                           msg_vc_q;
  logic [LeftBits-1:0]               msg_left_q;

  always_comb begin
    rx_ctl                     = '0;
    rx_ctl.valid               = rx_valid;
    rx_ctl.header.credit_vc    = rx_vc;
    rx_ctl.header.credit_limit = rx_limit;
  end

  lmg_tx_credit u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_ctl          (rx_ctl),
      .reinit          (reinit),
      .peer_engine_mode(peer_engine_mode),
      .consume         (consume),
      .consume_vc      (consume_vc),
      .consume_count   (consume_count),
      .start_ok        (start_ok),
      .available       (available)
  );

  // Start in reset. The grants have no reset, so each is a free constant.
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    grant      <= grant;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end
  end

  // Credit returned by each header and spent by each beat
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      returned[v] = '0;
      consumed[v] = '0;
      if (rx_valid && (rx_vc == v[1:0])) begin
        returned[v] = rx_limit - ref_limit_q[v];
      end
      if (consume && (consume_vc == lmg_vc_e'(v))) begin
        consumed[v] = CreditBits'(consume_count);
      end
    end
  end

  // Reference counters: zero until the first limit after a re-initialization
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_limit_q <= '0;
      ref_avail_q <= '0;
      ungated_q   <= '0;
    end else if (reinit) begin
      ref_limit_q <= '0;
      ref_avail_q <= '0;
      ungated_q   <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (rx_valid && (rx_vc == v[1:0])) begin
          ref_limit_q[v] <= rx_limit;
        end
        ref_avail_q[v] <= ref_avail_q[v] + ref_t'(returned[v]) - ref_t'(consumed[v]);
      end
      if (consume && peer_engine_mode && (consume_vc == VcReduction)) begin
        ungated_q[VcReduction] <= 1'b1;
      end
    end
  end

  // Peer rule: a limit is granules freed plus the buffer, and nothing is freed before it is sent
  always_comb begin
    if (rst_n && !reinit) begin
      for (int v = 0; v < NumVcs; v++) begin
        assume (grant[v] <= CreditBits'(LmgCfgBuild.RxBufferGranules));
        if (rx_valid && (rx_vc == v[1:0])) begin
          assume ((ref_avail_q[v] + ref_t'(returned[v])) <= ref_t'(grant[v]));
        end
      end
    end
  end

  // Arbiter rule: a message starts only on start_ok, is contiguous on one VC and holds at most
  // MaxMsgGranules granules, in beats of at most BeatGranules
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_active_q <= 1'b0;
      msg_vc_q     <= VcRequest;
      msg_left_q   <= '0;
    end else if (reinit) begin
      msg_active_q <= 1'b0;
    end else if (consume) begin
      msg_active_q <= 1'b1;
      if (consume_start) begin
        msg_vc_q   <= consume_vc;
        msg_left_q <= LeftBits'(MaxMsgGranules) - LeftBits'(consume_count);
      end else begin
        msg_left_q <= msg_left_q - LeftBits'(consume_count);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (32'(consume_count) <= BeatGranules);
      if (consume && consume_start) begin
        assume (start_ok[consume_vc]);
      end
      if (consume && !consume_start) begin
        assume (msg_active_q && (consume_vc == msg_vc_q));
        assume (LeftBits'(consume_count) <= msg_left_q);
      end
    end
  end

  // Properties: conservation on every VC, bounds and start rule on every gated VC
  always_comb begin
    if (rst_n) begin
      for (int v = 0; v < NumVcs; v++) begin
        assert (available[v] == CreditBits'(ref_avail_q[v]));
        assert (ungated_q[v] || (ref_avail_q[v] >= 0));
        assert (ungated_q[v] || (ref_avail_q[v] <= ref_t'(grant[v])));
        assert ((peer_engine_mode && (v == int'(VcReduction))) ||
                (start_ok[v] == (available[v] >= CreditBits'(StartCredit))));
      end
      assert (!consume || reinit || ungated_q[consume_vc] ||
              (peer_engine_mode && (consume_vc == VcReduction)) ||
              (CreditBits'(consume_count) <= available[consume_vc]));
    end
  end

  // Invariants the induction step needs
  always_comb begin
    if (rst_n) begin
      for (int v = 0; v < NumVcs; v++) begin
        assert (u_dut.limit_q[v] == ref_limit_q[v]);
        assert (u_dut.start_ok_q[v] == (available[v] >= CreditBits'(StartCredit)));
      end
      assert (32'(msg_left_q) <= MaxMsgGranules);
      assert (!msg_active_q || ungated_q[msg_vc_q] ||
              (ref_avail_q[msg_vc_q] >= ref_t'(msg_left_q)));
      assert (!ungated_q[VcRequest] && !ungated_q[VcResponse] && !ungated_q[VcControl]);
    end
  end

endmodule
