// Transmit credit proof harness

module lmg_formal_tx_credit
  import lmg_pkg::*;
  import lmg_tx_pkg::*;
#(
    parameter int ProofStep  = -1,
    parameter int ProofSteps = -1
) (
    input logic                  clk,
    input logic [1:0]            watch,
    input logic                  train,
    input logic                  reinit,
    input logic                  peer_reinit,
    input logic                  peer_engine_mode,
    input logic                  consume,
    input lmg_vc_e               consume_vc,
    input logic [CountBits-1:0]  consume_count,
    input logic                  consume_start,
    input logic                  header_form,
    input logic                  header_pop,
    input logic                  header_take,
    input logic                  other_valid,
    input logic [1:0]            other_vc,
    input logic [CreditBits-1:0] other_limit,
    input logic [CreditBits-1:0] arrive_count,
    input logic [CreditBits-1:0] free_count,
    input logic [CreditBits-1:0] kept_count
);

  localparam int unsigned RefBits = CreditBits + 3;
  localparam int unsigned SumBits = CreditBits + 3;
  localparam int unsigned LeftBits = $clog2(MaxMsgGranules + 1);
  localparam int unsigned Buffer = LmgCfgBuild.RxBufferGranules;

  typedef logic signed [RefBits-1:0] ref_t;
  typedef logic [SumBits-1:0] sum_t;
  typedef logic [CreditBits-1:0] credit_t;

  localparam credit_t BufferCredit = CreditBits'(Buffer);
  localparam sum_t BufferSum = SumBits'(Buffer);

  typedef enum int {
    StepUnit,
    StepPhase,
    StepLag,
    StepLimits,
    StepCredit,
    StepBacklog,
    StepDebt,
    StepBalance,
    StepBounds,
    StepRange,
    StepProperties,
    NumSteps
  } step_e;

  logic                 past_valid = 1'b0;
  logic [1:0]           watch_q = '0;
  lmg_rx_ctl_t          rx_ctl;
  logic                 rx_valid;
  logic [1:0]           rx_vc;
  credit_t              rx_limit;
  logic [NumVcs-1:0]    start_ok;
  credit_t [NumVcs-1:0] available;

  credit_t [NumVcs-1:0] ref_limit_q = '0;
  ref_t [NumVcs-1:0]    ref_avail_q = '0;
  logic [NumVcs-1:0]    ungated_q = '0;
  credit_t [NumVcs-1:0] returned;
  credit_t [NumVcs-1:0] consumed;
  logic                 msg_active_q = 1'b0;
  lmg_vc_e              msg_vc_q = VcRequest;
  logic [LeftBits-1:0]  msg_left_q = '0;

  logic                 local_training_q = 1'b0;
  logic                 peer_training_q = 1'b0;
  logic                 link_up;
  logic                 local_first;
  logic                 peer_first;
  logic                 first_reinit;
  logic                 tracked;
  logic                 header_push;
  logic                 header_deliver;
  logic                 header_taken;
  sum_t                 sent_count;
  sum_t                 taken_gap;
  sum_t                 queued_gap;
  sum_t                 flight_q = '0;
  sum_t                 occupancy_q = '0;
  sum_t                 lag_q = BufferSum;
  sum_t                 credit_q = '0;
  sum_t                 backlog_q = BufferSum;
  sum_t                 debt_q = BufferSum;
  credit_t              freed_q = '0;
  credit_t [1:0]        header_limit_q = '0;
  sum_t [1:0]           header_gap_q = '0;
  logic [1:0]           header_count_q = '0;
  logic [1:0]           count_next;
  credit_t [1:0]        limit_next;
  sum_t [1:0]           gap_next;
  credit_t              view_limit;
  sum_t                 held;
  logic                 latest;
  logic [NumSteps-1:0]  holds;
  logic [NumSteps-1:0]  holds_q = '0;

  // Check that the wrapper runs every step
  if ((ProofSteps >= 0) && (ProofSteps != int'(NumSteps))) begin : g_step_count
    $error("lmg_formal_tx_credit: %0d proof steps run, %0d defined", ProofSteps, NumSteps);
  end

  // Watch one VC, any of them, for the whole run. Its peer is modelled, and the other VCs
  // take free limits.
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    watch_q    <= watch;
  end

  always_comb begin
    if (past_valid) begin
      assume (watch == watch_q);
    end
  end

  // Deliver the header at the front of the watched channel, or lose it, or a free header. An
  // end in training takes no flit, so a header of the peer's new link reaches the unit only
  // after the unit's own re-initialization, or in that cycle, which ignores it.
  always_comb begin
    header_deliver = header_pop && header_take && (header_count_q != '0) &&
                     (!local_training_q || peer_training_q || reinit);
    rx_valid       = header_deliver;
    rx_vc          = watch;
    rx_limit       = header_limit_q[0];
    if (!header_pop && other_valid && (other_vc != watch)) begin
      rx_valid = 1'b1;
      rx_vc    = other_vc;
      rx_limit = other_limit;
    end
  end

  always_comb begin
    rx_ctl                     = '0;
    rx_ctl.valid               = rx_valid;
    rx_ctl.header.credit_vc    = rx_vc;
    rx_ctl.header.credit_limit = rx_limit;
  end

  // The run starts in the reset state, which a re-initialization restores
  lmg_tx_credit u_dut (
      .clk             (clk),
      .rst_n           (1'b1),
      .rx_ctl          (rx_ctl),
      .reinit          (reinit),
      .peer_engine_mode(peer_engine_mode),
      .consume         (consume),
      .consume_vc      (consume_vc),
      .consume_count   (consume_count),
      .start_ok        (start_ok),
      .available       (available)
  );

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
  always_ff @(posedge clk) begin
    if (reinit) begin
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

  // Arbiter rule: a message starts only on start_ok, is contiguous on one VC and holds at most
  // MaxMsgGranules granules, in beats of at most BeatGranules
  always_ff @(posedge clk) begin
    if (reinit) begin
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
    assume (32'(consume_count) <= BeatGranules);
    if (consume && consume_start) begin
      assume (start_ok[consume_vc]);
    end
    if (consume && !consume_start) begin
      assume (msg_active_q && (consume_vc == msg_vc_q));
      assume (LeftBits'(consume_count) <= msg_left_q);
    end
  end

  // Training: each end leaves it with its own re-initialization, in either order
  always_ff @(posedge clk) begin
    if (train || reinit) begin
      local_training_q <= train;
    end
    if (train || peer_reinit) begin
      peer_training_q <= train;
    end
  end

  always_comb begin
    if (train) begin
      assume (!local_training_q && !peer_training_q);
    end
    if (reinit) begin
      assume (local_training_q);
    end
    if (peer_reinit) begin
      assume (peer_training_q);
    end
  end

  assign link_up      = !local_training_q && !peer_training_q;
  assign local_first  = !local_training_q && peer_training_q;
  assign peer_first   = local_training_q && !peer_training_q;
  assign first_reinit = (reinit && peer_training_q) || (peer_reinit && local_training_q);
  assign tracked      = !ungated_q[watch] || peer_first;

  // Receiver rules of the peer
  always_comb begin
    assume (arrive_count <= flight_q);
    assume (free_count <= occupancy_q);
    assume (kept_count <= occupancy_q);
    assume (kept_count <= BufferCredit);
  end

  // Count granules that can reach the peer. Granules taken while the two ends are in
  // different links are cut at the local re-initialization and never arrive.
  assign sent_count = (consume && (consume_vc == lmg_vc_e'(watch)) && !reinit &&
                       (local_training_q == peer_training_q)) ? sum_t'(consume_count) : '0;

  // Form headers only on the peer's current link, never in its re-initialization cycle. A
  // header of the old link may still be formed before either end re-initializes.
  assign header_push  = header_form && !peer_reinit &&
                        (!peer_training_q || (local_training_q && !reinit));
  assign header_taken = header_deliver && !reinit;
  assign taken_gap    = header_taken ? header_gap_q[0] : '0;

  // Pop and push the header channel. Each header keeps the credit it returns over the one
  // before it, so a lost header passes its share on to the next.
  always_comb begin
    count_next = header_count_q;
    limit_next = header_limit_q;
    gap_next   = header_gap_q;
    if (first_reinit) begin
      count_next = '0;
    end else if (header_pop && (count_next != '0)) begin
      count_next    = count_next - 1'b1;
      limit_next[0] = header_limit_q[1];
      gap_next[0]   = header_gap_q[1] + (header_taken ? '0 : header_gap_q[0]);
    end
    queued_gap = (count_next != '0) ? gap_next[0] : '0;
    if (header_push && (count_next != 2'd2)) begin
      limit_next[count_next[0]] = freed_q + BufferCredit;
      gap_next[count_next[0]]   = lag_q - taken_gap - queued_gap;
      count_next                = count_next + 1'b1;
    end
  end

  // Peer of the watched VC. Granules still in flight at the first re-initialization of a
  // training are lost, whichever end drops them. The lag counts the granules freed since the
  // limit that the local end holds was formed, and the credit is that local end's credit as
  // the peer's link sees it.
  always_ff @(posedge clk) begin
    if (first_reinit) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + sent_count - sum_t'(arrive_count);
    end

    if (peer_reinit) begin
      occupancy_q <= sum_t'(kept_count);
      freed_q     <= credit_t'(0) - kept_count;
      lag_q       <= BufferSum - sum_t'(kept_count);
    end else begin
      occupancy_q <= occupancy_q + sum_t'(arrive_count) - sum_t'(free_count);
      freed_q     <= freed_q + free_count;
      lag_q       <= lag_q - taken_gap + sum_t'(free_count);
    end

    if (reinit || (peer_reinit && local_training_q)) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q - sent_count + taken_gap;
    end

    // Track the sums of the terms above, so that each balance below adds few terms
    if (peer_reinit) begin
      backlog_q <= BufferSum;
      debt_q    <= BufferSum;
    end else begin
      backlog_q <= backlog_q + sum_t'(arrive_count) - taken_gap;
      debt_q    <= debt_q + sent_count - taken_gap;
    end

    header_count_q <= count_next;
    header_limit_q <= limit_next;
    header_gap_q   <= gap_next;
  end

  // Local limit as the peer's link sees it, and the credit held against the buffer. The local
  // end holds the latest limit when no granule was freed after that limit was formed.
  always_comb begin
    view_limit = peer_first ? '0 : ref_limit_q[watch];
    held       = sum_t'(available[watch]) + flight_q + occupancy_q;
    latest     = lag_q == '0;
  end

  // Conservation, start rule and the unit's own registers
  always_comb begin
    holds = '1;
    for (int v = 0; v < NumVcs; v++) begin
      holds[StepUnit] &= available[v] == CreditBits'(ref_avail_q[v]);
      holds[StepUnit] &= (peer_engine_mode && (v == int'(VcReduction))) ||
                         (start_ok[v] == (available[v] >= CreditBits'(StartCredit)));
      holds[StepUnit] &= u_dut.limit_q[v] == ref_limit_q[v];
      holds[StepUnit] &= u_dut.start_ok_q[v] == (available[v] >= CreditBits'(StartCredit));
    end
    holds[StepUnit] &= 32'(msg_left_q) <= MaxMsgGranules;
    holds[StepUnit] &= !ungated_q[VcRequest] && !ungated_q[VcResponse] && !ungated_q[VcControl];
    holds[StepUnit] &= header_count_q != 2'd3;

    // Between the two re-initializations nothing is in flight and the local credit is zero
    if (local_first) begin
      holds[StepPhase] &= (header_count_q == '0) && (flight_q == '0) && (credit_q == '0);
      holds[StepPhase] &= ref_limit_q[watch] == '0;
      holds[StepPhase] &= ungated_q[watch] || (ref_avail_q[watch] == '0);
    end
    if (peer_first) begin
      holds[StepPhase] &= (flight_q == '0) && (credit_q == '0);
    end

    // Each limit is the freed count plus the buffer less its lag
    if (!local_first) begin
      holds[StepLag] &= freed_q + BufferCredit == view_limit + CreditBits'(lag_q);
      holds[StepLimits] &= (header_count_q == '0) ||
                           (header_limit_q[0] == view_limit + CreditBits'(header_gap_q[0]));
      holds[StepLimits] &= (header_count_q != 2'd2) ||
                           (header_limit_q[1] == header_limit_q[0] + CreditBits'(header_gap_q[1]));
    end

    // The model's credit is the unit's, and with the granules in flight, the granules held and
    // the lag it makes up the buffer
    if (tracked && !local_first) begin
      holds[StepCredit] &= peer_first || (credit_q == sum_t'(ref_avail_q[watch]));
      holds[StepBacklog] &= backlog_q == occupancy_q + lag_q;
      holds[StepDebt] &= debt_q == flight_q + backlog_q;
      holds[StepBalance] &= credit_q + debt_q == BufferSum;
      holds[StepBounds] &= (credit_q <= BufferSum) && (flight_q <= BufferSum);
      holds[StepBounds] &= (occupancy_q <= BufferSum) && (lag_q <= BufferSum);
      holds[StepBounds] &= (header_count_q == '0) || (header_gap_q[0] <= lag_q);
      holds[StepBounds] &= (header_count_q != 2'd2) || (header_gap_q[1] <= lag_q);
      holds[StepBounds] &= (header_count_q != 2'd2) ||
                           ((header_gap_q[0] + header_gap_q[1]) <= lag_q);
    end

    // Credit of the watched gated VC never below zero or over the buffer, and never overrun
    holds[StepRange] &= ungated_q[watch] || (ref_avail_q[watch] >= 0);
    holds[StepRange] &= ungated_q[watch] || (ref_avail_q[watch] <= ref_t'(Buffer));
    holds[StepRange] &= ungated_q[watch] || (available[watch] <= BufferCredit);
    holds[StepRange] &= !consume || reinit || (consume_vc != lmg_vc_e'(watch)) ||
                        ungated_q[watch] || (peer_engine_mode && (consume_vc == VcReduction)) ||
                        (CreditBits'(consume_count) <= available[watch]);
    holds[StepRange] &= !msg_active_q || ungated_q[msg_vc_q] || (msg_vc_q != lmg_vc_e'(watch)) ||
                        (ref_avail_q[msg_vc_q] >= ref_t'(msg_left_q));

    // Once both ends share a link, credit, granules in flight and granules held never exceed
    // the buffer, and an idle link whose latest limit has arrived holds exactly the buffer
    if (link_up && !ungated_q[watch]) begin
      holds[StepProperties] &= held <= BufferSum;
      holds[StepProperties] &= (flight_q != '0) || (occupancy_q != '0) || !latest ||
                               (available[watch] == BufferCredit);
    end
  end

  // Prove one step in each copy of the harness. Earlier steps are taken as proved, and later
  // steps as holding in the cycle before, which keeps each induction query small. A negative
  // step asserts all of them.
  always_ff @(posedge clk) begin
    holds_q <= holds;
  end

  always_comb begin
    for (int step = 0; step < NumSteps; step++) begin
      if ((ProofStep < 0) || (step == ProofStep)) begin
        assert (holds[step]);
      end else if (step < ProofStep) begin
        assume (holds[step]);
      end else if (past_valid) begin
        assume (holds_q[step]);
      end
    end
  end

endmodule

// Transmit credit proof, one harness per step

module lmg_formal_tx_credit_steps
  import lmg_pkg::*;
  import lmg_tx_pkg::*;
#(
    parameter int Steps = 11
) (
    input logic                                     clk,
    input logic    [Steps-1:0][1:0]                 watch,
    input logic    [Steps-1:0]                      train,
    input logic    [Steps-1:0]                      reinit,
    input logic    [Steps-1:0]                      peer_reinit,
    input logic    [Steps-1:0]                      peer_engine_mode,
    input logic    [Steps-1:0]                      consume,
    input lmg_vc_e [Steps-1:0]                      consume_vc,
    input logic    [Steps-1:0][CountBits-1:0]       consume_count,
    input logic    [Steps-1:0]                      consume_start,
    input logic    [Steps-1:0]                      header_form,
    input logic    [Steps-1:0]                      header_pop,
    input logic    [Steps-1:0]                      header_take,
    input logic    [Steps-1:0]                      other_valid,
    input logic    [Steps-1:0][1:0]                 other_vc,
    input logic    [Steps-1:0][CreditBits-1:0]      other_limit,
    input logic    [Steps-1:0][CreditBits-1:0]      arrive_count,
    input logic    [Steps-1:0][CreditBits-1:0]      free_count,
    input logic    [Steps-1:0][CreditBits-1:0]      kept_count
);

  logic [NumVcs-1:0]                 reset_start_ok;
  logic [NumVcs-1:0][CreditBits-1:0] reset_available;

  // Hold a second copy in reset, whose registers must read the values a re-initialization
  // gives them, because the steps start every register at zero in place of a reset
  lmg_tx_credit u_reset (
      .clk             (clk),
      .rst_n           (1'b0),
      .rx_ctl          ('0),
      .reinit          (1'b0),
      .peer_engine_mode(1'b0),
      .consume         (1'b0),
      .consume_vc      (VcRequest),
      .consume_count   ('0),
      .start_ok        (reset_start_ok),
      .available       (reset_available)
  );

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      assert ((u_reset.sent_q[v] == '0) && (u_reset.limit_q[v] == '0));
      assert (!u_reset.start_ok_q[v]);
    end
  end

  for (genvar step = 0; step < Steps; step++) begin : g_step
    lmg_formal_tx_credit #(
        .ProofStep (step),
        .ProofSteps(Steps)
    ) u_step (
        .clk             (clk),
        .watch           (watch[step]),
        .train           (train[step]),
        .reinit          (reinit[step]),
        .peer_reinit     (peer_reinit[step]),
        .peer_engine_mode(peer_engine_mode[step]),
        .consume         (consume[step]),
        .consume_vc      (consume_vc[step]),
        .consume_count   (consume_count[step]),
        .consume_start   (consume_start[step]),
        .header_form     (header_form[step]),
        .header_pop      (header_pop[step]),
        .header_take     (header_take[step]),
        .other_valid     (other_valid[step]),
        .other_vc        (other_vc[step]),
        .other_limit     (other_limit[step]),
        .arrive_count    (arrive_count[step]),
        .free_count      (free_count[step]),
        .kept_count      (kept_count[step])
    );
  end

endmodule
