// Lamongan-LL link state machine

module lmg_lsm
  import lmg_pkg::*;
  import lmg_phy_pkg::*;
#(
    parameter int unsigned Ts2Words = 32,
    parameter int unsigned UncorrectableLead = 3
) (
    input  logic             clk,
    input  logic             rst_n,
    // Only the enable, engine mode, retrain and link timing fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lmg_port_ctrl_t   ctrl,
    // Only the valid bit is read, the header goes to replay and tx_pack
    input  lmg_rx_ctl_t      rx_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             crc_error,
    input  logic             fec_uncorrectable,
    input  logic             replay_retrain,
    input  logic             local_sec,
    output lmg_link_ctl_t    link,
    output logic             retrain_event,
    output logic             timeout_event,
    output lmg_port_status_t status,
    output lmg_phy_ctl_t     phy_ctl,
    input  lmg_phy_status_t  phy_status
);

  localparam int unsigned ExitBits = $clog2(Ts2Words);
  localparam int unsigned HeartbeatBits = $bits(ctrl.heartbeat_period);
  localparam int unsigned RunBits = $bits(ctrl.lock_loss_run);
  localparam int unsigned ThresholdBits = $bits(ctrl.error_threshold);
  localparam int unsigned WindowCountBits = 32;
  localparam int unsigned TrainBits = $bits(ctrl.training_timeout);
  localparam int unsigned HoldBits = $clog2(RestartHoldCycles);

  typedef logic [ExitBits-1:0] exit_t;
  typedef logic [HeartbeatBits-1:0] heartbeat_t;
  typedef logic [RunBits-1:0] run_t;
  typedef logic [ThresholdBits:0] errors_t;
  typedef logic [WindowCountBits:0] window_t;
  typedef logic [TrainBits-1:0] train_t;
  typedef logic [HoldBits-1:0] hold_t;
  typedef logic [RestartCountBits-1:0] count_t;

  lmg_link_e           state;
  lmg_link_e           state_next;
  lmg_ts_phase_e       ts_phase;
  lmg_ts_phase_e       ts_phase_next;
  exit_t               exit_count;
  exit_t               exit_count_next;
  logic                fresh;
  logic                fresh_next;
  logic                restart;
  logic                restart_next;
  logic                restart_entry;
  count_t              restart_count;
  hold_t               hold_left;
  logic                settled;
  logic                fail_held;
  logic                training_failed;
  logic                training_failed_next;
  logic                peer_engine_mode;
  logic                peer_sec;
  logic                latch_peer;
  logic                rewind;
  logic                rewind_next;
  logic                reinit;
  logic                reinit_next;
  logic                retrain_next;
  logic                timeout_next;

  logic                flit_state;
  logic                peer_ready;
  logic                peer_restarted;
  logic                trigger;

  heartbeat_t          heartbeat_count;
  run_t                bad_run;
  window_t             window_size;
  window_t             window_flits;
  window_t             window_flits_next;
  errors_t             window_errors;
  errors_t             window_errors_next;
  logic                window_exceeded;
  logic                heartbeat_expired;
  logic                lock_lost;
  logic          [1:0] flit_events;
  logic          [1:0] error_events;
  logic                uncorrectable;

  train_t              train_count;
  logic                train_waiting;
  logic                train_expired;
  logic                train_clear;

  assign flit_state = (state == LinkResync) || (state == LinkActive);

  // Peer has confirmed TS2 and acknowledged our fresh-init flag and our latest restart
  assign peer_ready = phy_status.locked && (phy_status.ts.phase == Ts2) &&
                      (phy_status.ts.reinit_ack == fresh) &&
                      (phy_status.ts.restart_ack == restart_count);
  assign peer_restarted = phy_status.locked && (phy_status.ts.phase == Ts1);

  // Collect retrain triggers
  assign heartbeat_expired = (ctrl.heartbeat_period != '0) &&
                             (heartbeat_count >= ctrl.heartbeat_period);
  assign lock_lost = (ctrl.lock_loss_run != '0) && (bad_run >= ctrl.lock_loss_run);
  assign trigger = ctrl.retrain || replay_retrain || heartbeat_expired || lock_lost ||
                   window_exceeded || peer_restarted || train_expired;

  // Bound every step of bring-up: TS1 without lock, TS2 without the exit, resync without a flit
  assign train_waiting = (state == LinkTraining) || (state == LinkRetrain) ||
                         (state == LinkResync);
  assign train_expired = train_waiting && (ctrl.training_timeout != '0) &&
                         (train_count >= ctrl.training_timeout);

  // Next link state
  always_comb begin
    state_next           = state;
    ts_phase_next        = ts_phase;
    exit_count_next      = exit_count;
    fresh_next           = fresh;
    restart_next         = 1'b0;
    training_failed_next = training_failed;
    latch_peer           = 1'b0;
    rewind_next          = 1'b0;
    reinit_next          = 1'b0;
    retrain_next         = 1'b0;
    timeout_next         = 1'b0;

    unique case (state)
      LinkReset: begin
        restart_next = 1'b1;
        if (ctrl.enable && settled) begin
          state_next    = LinkTraining;
          ts_phase_next = Ts1;
        end
      end

      // A restart takes one cycle to clear the lock, so status is ignored while it is high
      LinkTraining, LinkRetrain: begin
        if (restart || !settled) begin
          exit_count_next = '0;
        end else if (train_expired) begin
          training_failed_next = 1'b1;
          timeout_next         = 1'b1;
          ts_phase_next        = Ts1;
          exit_count_next      = '0;
          restart_next         = 1'b1;
        end else if (phy_status.fail || fail_held) begin
          training_failed_next = 1'b1;
          ts_phase_next        = Ts1;
          exit_count_next      = '0;
          restart_next         = 1'b1;
        end else if (ts_phase == Ts1) begin
          if (phy_status.locked) begin
            ts_phase_next   = Ts2;
            exit_count_next = '0;
          end
        end else if (!peer_ready) begin
          exit_count_next = '0;
        end else if (exit_count != exit_t'(Ts2Words - 1)) begin
          exit_count_next = exit_count + exit_t'(1);
        end else begin
          state_next           = LinkResync;
          reinit_next          = fresh || phy_status.ts.fresh_init;
          latch_peer           = 1'b1;
          training_failed_next = 1'b0;
        end
      end

      LinkResync, LinkActive: begin
        if (trigger) begin
          state_next      = LinkRetrain;
          ts_phase_next   = Ts1;
          exit_count_next = '0;
          restart_next    = 1'b1;
          retrain_next    = 1'b1;
          if (train_expired) begin
            training_failed_next = 1'b1;
            timeout_next         = 1'b1;
          end
        end else if ((state == LinkResync) && rx_ctl.valid) begin
          state_next  = LinkActive;
          rewind_next = 1'b1;
          fresh_next  = 1'b0;
        end
      end

      default: begin
        state_next   = LinkReset;
        restart_next = 1'b1;
      end
    endcase

    // Disable overrides everything
    if (!ctrl.enable) begin
      state_next      = LinkReset;
      ts_phase_next   = Ts1;
      exit_count_next = '0;
      restart_next    = 1'b1;
      rewind_next     = 1'b0;
      reinit_next     = 1'b0;
      retrain_next    = 1'b0;
      timeout_next    = 1'b0;
      latch_peer      = 1'b0;
    end
  end

  // Restart the bring-up timer on every state change, on reaching TS2 and on its own expiry. A
  // training failure does not restart it, so a port that keeps failing also times out.
  assign train_clear = (state_next != state) || timeout_next ||
                       ((ts_phase == Ts1) && (ts_phase_next == Ts2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_count <= '0;
    end else if (train_clear) begin
      train_count <= '0;
    end else if (train_count != '1) begin
      train_count <= train_count + train_t'(1);
    end
  end

  // Space restarts by the hold. A port stays in TS1 for the hold after every restart, and a
  // failure confirmed in that time acts when the hold ends.
  assign restart_entry = restart_next && (state_next != LinkReset);
  assign settled = hold_left == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_left     <= '0;
      restart_count <= '0;
      fail_held     <= 1'b0;
    end else begin
      if (restart_entry) begin
        hold_left     <= hold_t'(RestartHoldCycles - 1);
        restart_count <= restart_count + count_t'(1);
      end else if (!settled) begin
        hold_left <= hold_left - hold_t'(1);
      end
      if (restart_next) begin
        fail_held <= 1'b0;
      end else if (phy_status.fail && !restart && !settled) begin
        fail_held <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state            <= LinkReset;
      ts_phase         <= Ts1;
      exit_count       <= '0;
      fresh            <= 1'b1;
      restart          <= 1'b1;
      training_failed  <= 1'b0;
      peer_engine_mode <= 1'b0;
      peer_sec         <= 1'b0;
      rewind           <= 1'b0;
      reinit           <= 1'b0;
      retrain_event    <= 1'b0;
      timeout_event    <= 1'b0;
    end else begin
      state           <= state_next;
      ts_phase        <= ts_phase_next;
      exit_count      <= exit_count_next;
      fresh           <= fresh_next;
      restart         <= restart_next;
      training_failed <= training_failed_next;
      rewind          <= rewind_next;
      reinit          <= reinit_next;
      retrain_event   <= retrain_next;
      timeout_event   <= timeout_next;
      if (latch_peer) begin
        peer_engine_mode <= phy_status.ts.engine_mode;
        peer_sec         <= phy_status.ts.sec;
      end
    end
  end

  // Delay the FEC verdict to the CRC result of the same flit. Arriving earlier, it would come
  // ahead of the good flit before it, which would then end the bad run and move window limits.
  if (UncorrectableLead == 0) begin : g_no_lead
    assign uncorrectable = fec_uncorrectable;
  end else begin : g_lead
    logic [UncorrectableLead-1:0] lead_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lead_q <= '0;
      end else begin
        lead_q <= UncorrectableLead'({lead_q, fec_uncorrectable});
      end
    end

    assign uncorrectable = lead_q[UncorrectableLead-1];
  end

  // Count flit events in flit order
  assign flit_events = 2'(rx_ctl.valid) + 2'(crc_error) + 2'(uncorrectable);
  assign error_events = 2'(crc_error) + 2'(uncorrectable);

  assign window_flits_next = window_flits + window_t'(flit_events);
  assign window_errors_next = (window_errors > errors_t'({ThresholdBits{1'b1}})) ?
                              window_errors : window_errors + errors_t'(error_events);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heartbeat_count <= '0;
      bad_run         <= '0;
      window_size     <= '0;
      window_flits    <= '0;
      window_errors   <= '0;
      window_exceeded <= 1'b0;
    end else begin
      window_size <= window_t'(1) << ctrl.error_window_log2;
      if (!flit_state || retrain_next) begin
        heartbeat_count <= '0;
        bad_run         <= '0;
        window_flits    <= '0;
        window_errors   <= '0;
        window_exceeded <= 1'b0;
      end else begin
        // Time since the last good flit
        if (rx_ctl.valid) begin
          heartbeat_count <= '0;
        end else if (heartbeat_count != '1) begin
          heartbeat_count <= heartbeat_count + heartbeat_t'(1);
        end

        // Run of bad flits
        if (rx_ctl.valid) begin
          bad_run <= run_t'(uncorrectable);
        end else if (bad_run < ~run_t'(1)) begin
          bad_run <= bad_run + run_t'(error_events);
        end else begin
          bad_run <= '1;
        end

        // Errors in the current window
        window_exceeded <= window_errors_next > errors_t'(ctrl.error_threshold);
        if (window_flits_next >= window_size) begin
          window_flits  <= '0;
          window_errors <= '0;
        end else begin
          window_flits  <= window_flits_next;
          window_errors <= window_errors_next;
        end
      end
    end
  end

  // Link control
  always_comb begin
    link                  = '0;
    link.state            = state;
    link.flit_enable      = flit_state;
    link.data_enable      = state == LinkActive;
    link.resync           = state == LinkResync;
    link.rewind           = rewind;
    link.reinit           = reinit;
    link.peer_engine_mode = peer_engine_mode;
    link.peer_sec         = peer_sec;
  end

  // Lane adapter control
  always_comb begin
    phy_ctl                  = '0;
    phy_ctl.tx_enable        = state != LinkReset;
    phy_ctl.tx_flits         = flit_state;
    phy_ctl.rx_restart       = restart;
    phy_ctl.rx_deliver       = flit_state;
    phy_ctl.ts.phase         = ts_phase;
    phy_ctl.ts.fresh_init    = fresh;
    phy_ctl.ts.reinit_ack    = phy_status.locked && phy_status.ts.fresh_init;
    phy_ctl.ts.sec           = local_sec;
    phy_ctl.ts.engine_mode   = ctrl.engine_mode;
    phy_ctl.ts.restart_count = restart_count;
    phy_ctl.ts.restart_ack   = phy_status.ts.restart_count;
  end

  // Status fields owned here
  always_comb begin
    status                  = '0;
    status.link_state       = state;
    status.lane_reversed    = phy_status.reversed;
    status.training_failed  = training_failed;
    status.lane_skew        = phy_status.skew;
    status.peer_engine_mode = peer_engine_mode;
    status.peer_sec         = peer_sec;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) rewind |-> (state == LinkActive) && ($past(
      state
  ) == LinkResync))
  else $error("rewind outside the resync exit");

  assert property (@(posedge clk) disable iff (!rst_n) reinit |-> (state == LinkResync) && ($past(
      state
  ) != LinkResync))
  else $error("reinit outside the training exit");

  assert property (@(posedge clk) disable iff (!rst_n)
                   retrain_event |-> (state == LinkRetrain) && ($past(
      state
  ) != LinkRetrain))
  else $error("retrain event without a retrain");

  assert property (@(posedge clk) disable iff (!rst_n) rewind |=> !rewind)
  else $error("rewind longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) reinit |=> !reinit)
  else $error("reinit longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   state inside {LinkReset, LinkTraining, LinkResync, LinkActive, LinkRetrain})
  else $error("illegal link state");

  assert property (@(posedge clk) disable iff (!rst_n) !ctrl.enable |=> state == LinkReset)
  else $error("link up while disabled");

  assert property (@(posedge clk) disable iff (!rst_n)
                   timeout_event |-> training_failed && (state inside {LinkTraining, LinkRetrain}))
  else $error("training time-out outside training");

  assert property (@(posedge clk) disable iff (!rst_n) timeout_event |=> !timeout_event)
  else $error("training time-out longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (state != LinkResync) && (state_next == LinkResync) |->
                   phy_status.ts.restart_ack == restart_count)
  else $error("training left on TS2 that predates the latest restart");

  assert property (@(posedge clk) disable iff (!rst_n) restart_entry |=> restart_count == $past(
      restart_count
  ) + count_t'(1))
  else $error("restart count not stepped by one on a restart");

  assert property (@(posedge clk) disable iff (!rst_n) !restart_entry |=> $stable(restart_count))
  else $error("restart count moved without a restart");

  // Restarts at least RestartHoldCycles apart, so a count comes back only after
  // 2^RestartCountBits restarts and never within the round trip of the echo
  assert property (@(posedge clk) disable iff (!rst_n) restart_entry |-> settled)
  else $error("restart inside the hold of the previous one");

  assert property (@(posedge clk) disable iff (!rst_n) (ts_phase == Ts2) || flit_state |-> settled)
  else $error("TS2 or flits inside the hold after a restart");

  assert property (@(posedge clk) disable iff (!rst_n) fail_held |-> !settled || restart_next)
  else $error("held training failure not acted on at the end of the hold");
`endif

endmodule
