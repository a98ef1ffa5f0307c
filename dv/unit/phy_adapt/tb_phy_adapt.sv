// Lane adapter and link state machine testbench

module tb_phy_adapt;
  import lmg_pkg::*;
  import lmg_phy_pkg::*;

  localparam int unsigned Sides = 2;
  localparam int unsigned ConfirmWords = 8;
  localparam int unsigned Ts2Words = 32;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned HistoryDepth = 16;
  localparam int unsigned FlagBits = 16;
  localparam int unsigned CrcBases = 4 * 256;
  localparam int unsigned CrcTerms = CrcBases + FlagBits;
  localparam int unsigned CrcSamples = 256;
  localparam int unsigned CountBits = 4;
  localparam int unsigned HoldCycles = 32;
  localparam logic [63:0] SpecPattern = 64'hD3A5_6C1E_2B97_F048;
  localparam logic [31:0] FlitMagic = 32'h4C4D_4700;
  localparam int unsigned FreshBit = 18 * 8 + 1;
  localparam int unsigned EngineBit = 18 * 8 + 4;

  typedef struct packed {
    logic [NumLanes-1:0]               valid;
    logic [NumLanes-1:0][LaneBits-1:0] data;
  } lanes_t;

  typedef enum int {
    CorruptNone,
    CorruptFreshRaw,
    CorruptEngineRaw,
    CorruptFreshCrc,
    CorruptEngineCrc
  } corrupt_e;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // DUT signals, index is the side
  logic             [   Sides-1:0]               rst_n;
  logic             [NumLanes-1:0][LaneBits-1:0] rx_lane_data      [Sides];
  logic             [NumLanes-1:0]               rx_lane_valid     [Sides];
  logic             [NumLanes-1:0][LaneBits-1:0] tx_lane_data      [Sides];
  logic             [NumLanes-1:0]               tx_lane_valid     [Sides];
  lmg_half_t                                     tx_half           [Sides];
  lmg_half_t                                     rx_half           [Sides];
  lmg_phy_ctl_t                                  phy_ctl           [Sides];
  lmg_phy_status_t                               phy_status        [Sides];
  lmg_port_ctrl_t                                ctrl              [Sides];
  lmg_rx_ctl_t                                   rx_ctl            [Sides];
  logic             [   Sides-1:0]               crc_error;
  logic             [   Sides-1:0]               fec_uncorrectable;
  logic             [   Sides-1:0]               replay_retrain;
  logic             [   Sides-1:0]               local_sec;
  lmg_link_ctl_t                                 link              [Sides];
  logic             [   Sides-1:0]               retrain_event;
  logic             [   Sides-1:0]               timeout_event;
  lmg_port_status_t                              status            [Sides];

  for (genvar s = 0; s < Sides; s++) begin : gen_side
    lmg_phy_adapt #(
        .ConfirmWords(ConfirmWords)
    ) u_phy (
        .clk          (clk),
        .rst_n        (rst_n[s]),
        .rx_lane_data (rx_lane_data[s]),
        .rx_lane_valid(rx_lane_valid[s]),
        .tx_lane_data (tx_lane_data[s]),
        .tx_lane_valid(tx_lane_valid[s]),
        .tx_half      (tx_half[s]),
        .rx_half      (rx_half[s]),
        .phy_ctl      (phy_ctl[s]),
        .phy_status   (phy_status[s])
    );

    lmg_lsm #(
        .Ts2Words(Ts2Words)
    ) u_lsm (
        .clk              (clk),
        .rst_n            (rst_n[s]),
        .ctrl             (ctrl[s]),
        .rx_ctl           (rx_ctl[s]),
        .crc_error        (crc_error[s]),
        .fec_uncorrectable(fec_uncorrectable[s]),
        .replay_retrain   (replay_retrain[s]),
        .local_sec        (local_sec[s]),
        .link             (link[s]),
        .retrain_event    (retrain_event[s]),
        .timeout_event    (timeout_event[s]),
        .status           (status[s]),
        .phy_ctl          (phy_ctl[s]),
        .phy_status       (phy_status[s])
    );
  end

  // Reference CRC table from zlib
  logic        [31:0] crc_terms       [  CrcTerms];
  logic        [63:0] crc_samples     [CrcSamples];

  // Channel configuration, index is the direction (source side)
  int unsigned        skew_cfg        [     Sides] [    NumLanes];
  int unsigned        perm_cfg        [     Sides] [    NumLanes];
  int unsigned        bubble_pct      [     Sides];
  corrupt_e           corrupt_kind    [     Sides];
  int unsigned        corrupt_left    [     Sides];
  bit                 corrupt_ts2     [     Sides];
  bit                 cut             [     Sides];
  lanes_t             channel_queue   [     Sides] [           $];
  lanes_t             channel_history [     Sides] [HistoryDepth];

  // Flit source and sink state
  int unsigned        drive_k         [     Sides];
  bit                 drive_second    [     Sides];
  lmg_half_t          prev_tx_half    [     Sides];
  bit                 pending         [     Sides];
  bit                 pending_legit   [     Sides];
  int unsigned        pending_k       [     Sides];
  bit                 have_last       [     Sides];
  int unsigned        last_k          [     Sides];
  bit                 gap             [     Sides];
  int unsigned        good_flits      [     Sides];
  int unsigned        foreign_halves  [     Sides];
  bit                 suppress_ctl    [     Sides];
  int unsigned        bad_every       [     Sides];
  int unsigned        good_seen       [     Sides];
  int unsigned        bad_reported    [     Sides];

  // Event and word counters
  int unsigned        cycle;
  int unsigned        reinit_count    [     Sides];
  int unsigned        rewind_count    [     Sides];
  int unsigned        retrain_count   [     Sides];
  int unsigned        timeout_count   [     Sides];
  int unsigned        timeout_gap     [     Sides];
  int unsigned        step_cycle      [     Sides];
  lmg_link_e          step_state      [     Sides];
  lmg_ts_phase_e      step_phase      [     Sides];
  int unsigned        ts_words        [     Sides] [           2];
  int unsigned        ack_words       [     Sides];
  logic        [ 3:0] sent_count      [     Sides];
  bit                 have_count      [     Sides];
  int unsigned        restart_cycles  [     Sides] [           $];
  int unsigned        stale_ts2       [     Sides];
  int unsigned        alias_ts2       [     Sides];
  lmg_ts_info_t       exit_info       [     Sides];
  bit                 echo_pending    [     Sides];
  int unsigned        echo_delay_max  [     Sides];
  bit                 have_index      [     Sides];
  lmg_link_e          prev_state      [     Sides];
  logic        [ 7:0] last_index      [     Sides];
  bit                 expect_fresh    [     Sides];
  bit                 strict_fresh;
  bit                 measure_latency;
  bit                 options_settled = 1'b1;
  int unsigned        restart_gap;
  int unsigned        restarts;
  int unsigned        restart_delay   [     Sides];
  int unsigned        arrival         [     Sides] [int unsigned];
  int                 latency_min;
  int                 latency_max;
  int unsigned        latency_samples;

  // Report a failure and stop
  task automatic fail(input string msg);
    $fatal(1, "tb_phy_adapt: cycle %0d: %s", cycle, msg);
  endtask

  // Flit half contents, a fixed function of source, flit number and half
  function automatic logic [HalfBits-1:0] flit_half(input int unsigned src, input int unsigned k,
                                                    input bit second);
    logic [HalfBits-1:0] data;
    logic [31:0] x;
    for (int unsigned i = 0; i < HalfBits / 32; i++) begin
      x = (k * 32'h9E37_79B1) ^ (i * 32'h85EB_CA6B) ^ (32'(second) << 30) ^ (32'(src) << 29);
      x = x ^ (x >> 15);
      x = x * 32'h2C1B_3C6D;
      x = x ^ (x >> 12);
      x = x * 32'h297A_2D39;
      x = x ^ (x >> 15);
      data[32*i+:32] = x;
    end
    data[31:0]  = FlitMagic ^ 32'(src);
    data[63:32] = k;
    data[95:64] = 32'(second);
    return data;
  endfunction

  function automatic bit lane_is_pattern(input logic [LaneBits-1:0] word);
    return word[127:0] == {SpecPattern, SpecPattern};
  endfunction

  function automatic bit half_has_pattern(input logic [HalfBits-1:0] data);
    bit found;
    found = 1'b0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      found |= lane_is_pattern(data[lane*LaneBits+:LaneBits]);
    end
    return found;
  endfunction

  // Training word CRC from the zlib terms: the zero-flag word of the lane and index, then the
  // change of every flag bit that is set
  function automatic logic [31:0] expected_crc(input logic [1:0] lane, input logic [7:0] index,
                                               input logic [FlagBits-1:0] flags);
    logic [31:0] crc;
    crc = crc_terms[int'({lane, index})];
    for (int unsigned bit_index = 0; bit_index < FlagBits; bit_index++) begin
      if (flags[bit_index]) crc ^= crc_terms[CrcBases+bit_index];
    end
    return crc;
  endfunction

  // Expected training word, built from the specified layout and the zlib CRC. Byte 18 bits 7:5
  // are sent as zero.
  function automatic logic [LaneBits-1:0] expected_word(
      input int unsigned lane, input logic [7:0] index, input logic [FlagBits-1:0] flags);
    logic [LaneBits-1:0] word;
    logic [FlagBits-1:0] sent;
    sent = flags & 16'hFF1F;
    word = '0;
    word[127:0] = {SpecPattern, SpecPattern};
    word[135:128] = 8'(lane);
    word[143:136] = index;
    word[159:144] = sent;
    word[255:224] = expected_crc(2'(lane), index, sent);
    return word;
  endfunction

  // Damage one training word as the channel does
  function automatic logic [LaneBits-1:0] corrupt_word(input logic [LaneBits-1:0] word,
                                                       input corrupt_e kind);
    logic [LaneBits-1:0] out;
    out = word;
    unique case (kind)
      CorruptFreshRaw, CorruptFreshCrc: out[FreshBit] = !out[FreshBit];
      CorruptEngineRaw, CorruptEngineCrc: out[EngineBit] = !out[EngineBit];
      default: ;
    endcase
    if ((kind == CorruptFreshCrc) || (kind == CorruptEngineCrc)) begin
      out[255:224] = expected_crc(out[129:128], out[143:136], out[159:144]);
    end
    return out;
  endfunction

  // Lane model: optional bubbles and damage at the source, then skew and lane order per lane
  always @(posedge clk) begin
    for (int unsigned d = 0; d < Sides; d++) begin
      lanes_t current;
      int unsigned dst;
      dst = 1 - d;
      channel_queue[d].push_back('{valid: tx_lane_valid[d], data: tx_lane_data[d]});
      if (cut[d]) begin
        void'(channel_queue[d].pop_front());
        current = '0;
      end else if ((bubble_pct[d] != 0) && ($urandom_range(99) < bubble_pct[d])) begin
        current = '0;
      end else begin
        current = channel_queue[d].pop_front();
      end
      if ((corrupt_left[d] != 0) && current.valid[0] && lane_is_pattern(
              current.data[0]
          ) && (!corrupt_ts2[d] || current.data[0][144])) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          current.data[lane] = corrupt_word(current.data[lane], corrupt_kind[d]);
        end
        corrupt_left[d]--;
      end
      for (int unsigned i = HistoryDepth - 1; i > 0; i--) begin
        channel_history[d][i] = channel_history[d][i-1];
      end
      channel_history[d][0] = current;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        rx_lane_valid[dst][lane] <= channel_history[d][skew_cfg[d][lane]].valid[perm_cfg[d][lane]];
        rx_lane_data[dst][lane]  <= channel_history[d][skew_cfg[d][lane]].data[perm_cfg[d][lane]];
      end
    end
  end

  // Flit source: back-to-back halves while the link sends flits
  always @(posedge clk) begin
    for (int unsigned s = 0; s < Sides; s++) begin
      prev_tx_half[s] <= tx_half[s];
      if (!rst_n[s] || !link[s].flit_enable) begin
        tx_half[s] <= '0;
        if (drive_second[s]) begin
          drive_k[s]++;
        end
        drive_second[s] = 1'b0;
      end else begin
        tx_half[s] <= '{
            valid: 1'b1,
            second: drive_second[s],
            data: flit_half(s, drive_k[s], drive_second[s])
        };
        if (drive_second[s]) begin
          drive_k[s]++;
        end
        drive_second[s] = !drive_second[s];
      end
    end
  end

  // Transmit checker: training word format and striping
  always @(posedge clk) begin
    for (int unsigned s = 0; s < Sides; s++) begin
      prev_state[s] <= link[s].state;
      if (!rst_n[s]) begin
        have_index[s] = 1'b0;
        have_count[s] = 1'b0;
      end else if (link[s].state == LinkReset && prev_state[s] == LinkReset &&
                   tx_lane_valid[s] != '0) begin
        fail($sformatf("side %0d sends while disabled", s));
      end else if (tx_lane_valid[s] != '0 && lane_is_pattern(tx_lane_data[s][0])) begin
        logic [7:0] index;
        logic [FlagBits-1:0] flags;
        index = tx_lane_data[s][0][143:136];
        flags = tx_lane_data[s][0][159:144];
        if (tx_lane_valid[s] != '1) begin
          fail($sformatf("side %0d training word not on every lane", s));
        end
        if (have_index[s] && index != last_index[s] + 8'd1) begin
          fail($sformatf("side %0d training index %0d after %0d", s, index, last_index[s]));
        end
        have_index[s] = 1'b1;
        last_index[s] = index;
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (tx_lane_data[s][lane] !== expected_word(lane, index, flags)) begin
            fail($sformatf(
                 "side %0d lane %0d training word %h, expected %h",
                 s,
                 lane,
                 tx_lane_data[s][lane],
                 expected_word(
                     lane, index, flags
                 )
                 ));
          end
        end
        if (flags[3] != local_sec[s] || flags[4] != ctrl[s].engine_mode) begin
          fail($sformatf("side %0d training flags %b carry wrong options", s, flags));
        end
        if (flags[1] != expect_fresh[s]) begin
          fail($sformatf("side %0d fresh-init flag %0d, expected %0d", s, flags[1], expect_fresh[s]
               ));
        end
        ts_words[s][flags[0]]++;

        // Every restart steps the count by one, and restarts are at least the hold apart
        if (!have_count[s] || flags[11:8] != sent_count[s]) begin
          if (have_count[s] && flags[11:8] != sent_count[s] + 4'd1) begin
            fail($sformatf("side %0d restart count %0d after %0d", s, flags[11:8], sent_count[s]));
          end
          if (restart_cycles[s].size() != 0 && have_count[s] &&
              cycle - restart_cycles[s][$] < HoldCycles) begin
            fail($sformatf("side %0d restarted %0d cycles after its last restart", s,
                           cycle - restart_cycles[s][$]));
          end
          restart_cycles[s].push_back(cycle);
          echo_pending[s] = 1'b1;
        end
        have_count[s] = 1'b1;
        sent_count[s] = flags[11:8];
        if (flags[2]) begin
          ack_words[s]++;
        end
      end else if (tx_lane_valid[s] != '0) begin
        if (!prev_tx_half[s].valid || tx_lane_valid[s] != '1) begin
          fail($sformatf("side %0d lane valid without a half", s));
        end
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (tx_lane_data[s][lane] !== prev_tx_half[s].data[lane*LaneBits+:LaneBits]) begin
            fail($sformatf("side %0d lane %0d striping mismatch", s, lane));
          end
        end
      end
    end
  end

  // Receive checker and CRC-good stand-in
  always @(posedge clk) begin
    for (int unsigned r = 0; r < Sides; r++) begin
      int unsigned src;
      bit good;
      bit bad;
      src  = 1 - r;
      good = 1'b0;
      bad  = 1'b0;
      if (!rst_n[r] || !(link[r].state inside {LinkResync, LinkActive})) begin
        gap[r] = 1'b1;
      end
      if (!rst_n[r]) begin
        pending[r] = 1'b0;
      end else if (rx_half[r].valid) begin
        logic [HalfBits-1:0] data;
        data = rx_half[r].data;
        if (!rx_half[r].second) begin
          if (pending[r] && !gap[r]) begin
            fail($sformatf("side %0d first half after first half", r));
          end
          pending[r] = 1'b1;
          if (data[31:0] == (FlitMagic ^ 32'(src)) && data[95:64] == 0) begin
            int unsigned k;
            k = data[63:32];
            if (data !== flit_half(src, k, 1'b0)) begin
              logic [HalfBits-1:0] expect_data;
              expect_data = flit_half(src, k, 1'b0);
              for (int unsigned lane = 0; lane < NumLanes; lane++) begin
                $display("tb_phy_adapt: lane %0d got %h expected %h", lane,
                         data[lane*LaneBits+:32], expect_data[lane*LaneBits+:32]);
              end
              $display("tb_phy_adapt: skew %h reversed %0d align %h state %0d", status[r].lane_skew,
                       status[r].lane_reversed, gen_side[1].u_phy.align_skew, link[r].state);
              fail($sformatf("side %0d flit %0d first half corrupted", r, k));
            end
            if (have_last[r] && !gap[r] && k != last_k[r] + 1) begin
              fail($sformatf("side %0d flit %0d after %0d", r, k, last_k[r]));
            end
            if (have_last[r] && k <= last_k[r]) begin
              fail($sformatf("side %0d flit %0d repeats, last %0d", r, k, last_k[r]));
            end
            pending_legit[r] = 1'b1;
            pending_k[r] = k;
            if (measure_latency && arrival[r].exists(k)) begin
              int latency;
              latency = int'(cycle - arrival[r][k]);
              if (latency_samples == 0 || latency < latency_min) latency_min = latency;
              if (latency_samples == 0 || latency > latency_max) latency_max = latency;
              latency_samples++;
            end
          end else if (half_has_pattern(data)) begin
            pending_legit[r] = 1'b0;
            foreign_halves[r]++;
          end else begin
            fail($sformatf("side %0d received an unknown first half", r));
          end
        end else begin
          if (!pending[r]) begin
            fail($sformatf("side %0d second half without a first half", r));
          end
          if (pending_legit[r] && data === flit_half(src, pending_k[r], 1'b1)) begin
            good = 1'b1;
            have_last[r] = 1'b1;
            last_k[r] = pending_k[r];
            gap[r] = 1'b0;
            good_flits[r]++;
          end else if (half_has_pattern(data)) begin
            bad = 1'b1;
            foreign_halves[r]++;
          end else begin
            fail($sformatf("side %0d received a corrupted second half", r));
          end
          pending[r] = 1'b0;
        end
      end

      // Mark chosen good flits bad to drive the error counters
      if (good) begin
        good_seen[r]++;
        if (bad_every[r] != 0 && (good_seen[r] % bad_every[r]) == 0) begin
          good = 1'b0;
          bad  = 1'b1;
        end
      end
      if (suppress_ctl[r]) begin
        good = 1'b0;
        bad  = 1'b0;
      end
      if (bad) begin
        bad_reported[r]++;
      end
      rx_ctl[r] <= '{valid: good, header: '0};
      crc_error[r] <= bad;
    end
  end

  // Arrival of first halves on the lanes, for the latency figure
  always @(posedge clk) begin
    for (int unsigned r = 0; r < Sides; r++) begin
      if (measure_latency && rx_lane_valid[r][0] &&
          rx_lane_data[r][0][31:0] == (FlitMagic ^ 32'(1 - r)) &&
          rx_lane_data[r][0][95:64] == 0) begin
        arrival[r][rx_lane_data[r][0][63:32]] = cycle;
      end
    end
  end

  // Link event monitor and invariants
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int unsigned s = 0; s < Sides; s++) begin
      int unsigned peer;
      peer = 1 - s;
      if (rst_n[s]) begin
        if (link[s].reinit) reinit_count[s]++;
        if (link[s].rewind) rewind_count[s]++;
        if (retrain_event[s]) retrain_count[s]++;

        // Time from the last bring-up step (state change, TS2 reached, time-out) to a time-out
        if (timeout_event[s]) begin
          if (ctrl[s].training_timeout == '0) fail($sformatf("side %0d timed out while disabled", s));
          if (!status[s].training_failed) fail($sformatf("side %0d timed out without training failed", s));
          timeout_count[s]++;
          timeout_gap[s] = cycle - step_cycle[s];
        end
        // Time from a restart on the lanes to confirmed peer words that acknowledge it
        if (echo_pending[s] && phy_status[s].locked &&
            phy_status[s].ts.restart_ack == sent_count[s]) begin
          echo_pending[s] = 1'b0;
          if (cycle - restart_cycles[s][$] > echo_delay_max[s]) begin
            echo_delay_max[s] = cycle - restart_cycles[s][$];
          end
        end

        // Keep the peer flags confirmed when training ends, which must acknowledge the count
        // this side sends
        if (link[s].state == LinkResync && step_state[s] != LinkResync) begin
          exit_info[s] = phy_status[s].ts;
          if (exit_info[s].restart_ack != sent_count[s]) begin
            fail($sformatf("side %0d left training on TS2 that acknowledges count %0d, sends %0d",
                           s, exit_info[s].restart_ack, sent_count[s]));
          end
        end
        if (timeout_event[s] || link[s].state != step_state[s] ||
            (phy_ctl[s].ts.phase == Ts2 && step_phase[s] == Ts1)) begin
          step_cycle[s] = cycle;
        end
        step_state[s] = link[s].state;
        step_phase[s] = phy_ctl[s].ts.phase;
        if (link[s].state == LinkActive) expect_fresh[s] = 1'b0;
        unique case (link[s].state)
          LinkResync: begin
            if (!link[s].flit_enable || link[s].data_enable || !link[s].resync) begin
              fail($sformatf("side %0d resync controls wrong", s));
            end
          end
          LinkActive: begin
            if (!link[s].flit_enable || !link[s].data_enable || link[s].resync) begin
              fail($sformatf("side %0d active controls wrong", s));
            end
            if (options_settled && (link[s].peer_engine_mode != ctrl[peer].engine_mode ||
                                    link[s].peer_sec != local_sec[peer])) begin
              fail($sformatf("side %0d peer options wrong", s));
            end
          end
          default: begin
            if (link[s].flit_enable || link[s].data_enable || link[s].resync) begin
              fail($sformatf("side %0d flit controls while down", s));
            end
          end
        endcase
        // Count cycles locked on TS2 that acknowledges an older restart than the one sent, and
        // among them those that a one-bit restart parity would have taken as current
        if (phy_status[s].locked && phy_status[s].ts.phase == Ts2 && phy_ctl[s].ts.phase == Ts2 &&
            phy_status[s].ts.restart_ack != sent_count[s]) begin
          stale_ts2[s]++;
          if (phy_status[s].ts.restart_ack[0] == sent_count[s][0]) alias_ts2[s]++;
        end
        if (phy_status[s].locked && options_settled) begin
          if (phy_status[s].ts.engine_mode != ctrl[peer].engine_mode ||
              phy_status[s].ts.sec != local_sec[peer]) begin
            fail($sformatf("side %0d confirmed wrong peer options", s));
          end
          if (strict_fresh && phy_status[s].ts.fresh_init) begin
            fail($sformatf("side %0d confirmed a fresh-init flag never sent", s));
          end
        end
        if (status[s].tx_ack_point != '0 || status[s].rx_release != '0) begin
          fail($sformatf("side %0d drives status fields it does not own", s));
        end
      end
    end
  end

  // Watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    fail("watchdog expired");
  end

  // Sequencing helpers
  // Stimulus changes on the falling edge, away from the sampling edge
  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic set_default_ctrl();
    for (int unsigned s = 0; s < Sides; s++) begin
      ctrl[s] = '0;
      ctrl[s].enable = 1'b1;
      ctrl[s].engine_mode = (s == 0);
      ctrl[s].vc_weight = '{default: 4'd1};
      ctrl[s].replay_period = 16'd256;
      ctrl[s].replay_limit = 8'd8;
      ctrl[s].heartbeat_period = 20'd600;
      ctrl[s].error_window_log2 = 5'd6;
      ctrl[s].error_threshold = 16'd1000;
      ctrl[s].lock_loss_run = 8'd16;
    end
  endtask

  task automatic set_channel(input int unsigned d, input int unsigned s0, input int unsigned s1,
                             input int unsigned s2, input int unsigned s3, input bit reversed);
    skew_cfg[d][0] = s0;
    skew_cfg[d][1] = s1;
    skew_cfg[d][2] = s2;
    skew_cfg[d][3] = s3;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      perm_cfg[d][lane] = reversed ? NumLanes - 1 - lane : lane;
    end
  endtask

  task automatic reset_sides(input bit side0, input bit side1);
    if (side0) rst_n[0] = 1'b0;
    if (side1) rst_n[1] = 1'b0;
    if (side0) expect_fresh[0] = 1'b1;
    if (side1) expect_fresh[1] = 1'b1;
    wait_cycles(4);
    @(negedge clk);
    rst_n = '1;
  endtask

  task automatic reset_all();
    for (int unsigned d = 0; d < Sides; d++) begin
      channel_queue[d].delete();
      corrupt_left[d] = 0;
      have_last[d] = 1'b0;
      gap[d] = 1'b1;
    end
    reset_sides(1'b1, 1'b1);
  endtask

  task automatic wait_active(input int unsigned timeout, input string what);
    int unsigned waited;
    waited = 0;
    while (!(link[0].state == LinkActive && link[1].state == LinkActive)) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) begin
        fail($sformatf(
             "%s: link not active after %0d cycles (states %0d %0d)",
             what,
             timeout,
             link[0].state,
             link[1].state
             ));
      end
    end
    // Let the monitor count the pulses that came with the state change
    wait_cycles(2);
  endtask

  task automatic run_flits(input int unsigned cycles, input string what);
    int unsigned start_count[Sides];
    for (int unsigned s = 0; s < Sides; s++) start_count[s] = good_flits[s];
    wait_cycles(cycles);
    for (int unsigned s = 0; s < Sides; s++) begin
      if (good_flits[s] - start_count[s] < cycles / 4) begin
        fail($sformatf(
             "%s: side %0d received only %0d flits in %0d cycles",
             what,
             s,
             good_flits[s] - start_count[s],
             cycles
             ));
      end
    end
  endtask

  // Compare measured skew and order with the lane model
  task automatic check_alignment(input string what);
    for (int unsigned d = 0; d < Sides; d++) begin
      int unsigned dst;
      int unsigned latest;
      bit reversed;
      dst = 1 - d;
      latest = 0;
      reversed = perm_cfg[d][0] != 0;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (skew_cfg[d][lane] > latest) latest = skew_cfg[d][lane];
      end
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (status[dst].lane_skew[lane] != 4'(latest - skew_cfg[d][lane])) begin
          fail($sformatf(
               "%s: side %0d lane %0d skew %0d, expected %0d",
               what,
               dst,
               lane,
               status[dst].lane_skew[lane],
               latest - skew_cfg[d][lane]
               ));
        end
      end
      if (status[dst].lane_reversed != reversed) begin
        fail($sformatf(
             "%s: side %0d lane reversal %0d, expected %0d",
             what,
             dst,
             status[dst].lane_reversed,
             reversed
             ));
      end
      if (status[dst].training_failed) begin
        fail($sformatf("%s: side %0d reports a training failure", what, dst));
      end
    end
  endtask

  // Bring both sides up from reset with the current lane model
  task automatic bring_up(input string what, input int unsigned flit_cycles);
    int unsigned reinit_before[Sides];
    for (int unsigned s = 0; s < Sides; s++) reinit_before[s] = reinit_count[s];
    reset_all();
    wait_active(2000, what);
    check_alignment(what);
    for (int unsigned s = 0; s < Sides; s++) begin
      if (reinit_count[s] - reinit_before[s] != 1) begin
        fail($sformatf(
             "%s: side %0d pulsed reinit %0d times on first bring-up",
             what,
             s,
             reinit_count[s] - reinit_before[s]
             ));
      end
    end
    run_flits(flit_cycles, what);
  endtask

  task automatic snapshot(output int unsigned counts[Sides][3]);
    for (int unsigned s = 0; s < Sides; s++) begin
      counts[s][0] = reinit_count[s];
      counts[s][1] = rewind_count[s];
      counts[s][2] = retrain_count[s];
    end
  endtask

  // Check reinit, rewind and retrain counts since a snapshot
  task automatic check_events(input int unsigned counts[Sides][3], input int unsigned reinit,
                              input int unsigned rewind, input int unsigned retrain,
                              input string what);
    for (int unsigned s = 0; s < Sides; s++) begin
      if (reinit_count[s] - counts[s][0] != reinit || rewind_count[s] - counts[s][1] != rewind ||
          retrain_count[s] - counts[s][2] != retrain) begin
        fail($sformatf(
             "%s: side %0d reinit %0d rewind %0d retrain %0d, expected %0d %0d %0d",
             what,
             s,
             reinit_count[s] - counts[s][0],
             rewind_count[s] - counts[s][1],
             retrain_count[s] - counts[s][2],
             reinit,
             rewind,
             retrain
             ));
      end
    end
  endtask

  task automatic wait_retrain(input int unsigned s, input int unsigned timeout, input string what,
                              output int unsigned waited);
    int unsigned start;
    start  = retrain_count[s];
    waited = 0;
    while (retrain_count[s] == start) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) fail($sformatf("%s: side %0d did not retrain", what, s));
    end
    @(negedge clk);
  endtask

  // Retrain from software while the channel damages training words
  task automatic corrupted_retrain(input corrupt_e kind, input int unsigned words, input bit ts2,
                                   input string what);
    int unsigned counts[Sides][3];
    snapshot(counts);
    for (int unsigned d = 0; d < Sides; d++) begin
      corrupt_kind[d] = kind;
      corrupt_left[d] = words;
      corrupt_ts2[d]  = ts2;
    end
    strict_fresh = 1'b1;
    ctrl[0].retrain = 1'b1;
    @(negedge clk);
    ctrl[0].retrain = 1'b0;
    wait_active(3000, what);
    for (int unsigned d = 0; d < Sides; d++) begin
      if (corrupt_left[d] != 0) fail($sformatf("%s: damage not applied", what));
    end
    check_events(counts, 0, 1, 1, what);
    run_flits(100, what);
    strict_fresh = 1'b0;
    $display("tb_phy_adapt: %s ignored, retrain and rewind on both sides", what);
  endtask

  initial begin
    string vectors;
    int unsigned counts[Sides][3];
    int unsigned waited;
    int unsigned configs;
    int unsigned stale_before;
    int unsigned alias_before;
    int unsigned first_restart;
    int unsigned restart_span;
    int unsigned round_trip;

    rst_n = '0;
    local_sec = 2'b01;
    replay_retrain = '0;
    fec_uncorrectable = '0;
    for (int unsigned s = 0; s < Sides; s++) begin
      tx_half[s] = '0;
      rx_ctl[s] = '0;
      rx_lane_valid[s] = '0;
      rx_lane_data[s] = '0;
      bubble_pct[s] = 0;
      corrupt_kind[s] = CorruptNone;
      corrupt_left[s] = 0;
      suppress_ctl[s] = 1'b0;
      cut[s] = 1'b0;
      timeout_count[s] = 0;
      stale_ts2[s] = 0;
      alias_ts2[s] = 0;
      sent_count[s] = '0;
      have_count[s] = 1'b0;
      echo_pending[s] = 1'b0;
      step_cycle[s] = 0;
      step_state[s] = LinkReset;
      step_phase[s] = Ts1;
      bad_every[s] = 0;
      set_channel(s, 0, 0, 0, 0, 1'b0);
      for (int unsigned i = 0; i < HistoryDepth; i++) channel_history[s][i] = '0;
    end
    crc_error = '0;
    set_default_ctrl();

    if (!$value$plusargs("vectors=%s", vectors)) fail("missing +vectors=DIR");
    $readmemh({vectors, "/train_crc.hex"}, crc_terms);
    $readmemh({vectors, "/train_crc_samples.hex"}, crc_samples);
    if ($isunknown(crc_terms[CrcTerms-1])) fail("training CRC terms not loaded");
    if ($isunknown(crc_samples[CrcSamples-1])) fail("training CRC samples not loaded");

    // Check the sums of terms against whole words from zlib
    for (int unsigned i = 0; i < CrcSamples; i++) begin
      logic [63:0] sample;
      sample = crc_samples[i];
      if (expected_crc(sample[57:56], sample[55:48], sample[47:32]) != sample[31:0]) begin
        fail($sformatf("training CRC terms disagree with zlib sample %0d", i));
      end
    end
    $display("tb_phy_adapt: loaded %0d training word CRC terms, %0d zlib samples agree", CrcTerms,
             CrcSamples);

    // Zero skew, straight, with the latency figure
    measure_latency = 1'b1;
    bring_up("zero skew", 400);
    measure_latency = 1'b0;
    if (latency_samples == 0) fail("no latency samples");
    $display("tb_phy_adapt: receive latency %0d to %0d cycles over %0d flits", latency_min,
             latency_max, latency_samples);
    if (latency_max > 2) fail("receive latency above 2 cycles");

    // Every skew on every lane, both orders, with bubbles
    configs = 0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      for (int unsigned skew = 0; skew <= MaxSkew; skew++) begin
        for (int unsigned d = 0; d < Sides; d++) begin
          bit reversed;
          int unsigned skews[NumLanes];
          reversed = ((skew + d) % 2) == 1;
          skews = '{default: 0};
          skews[d==0?lane : NumLanes-1-lane] = d == 0 ? skew : MaxSkew - skew;
          set_channel(d, skews[0], skews[1], skews[2], skews[3], reversed);
          bubble_pct[d] = 3;
        end
        bring_up($sformatf("lane %0d skew %0d", lane, skew), 80);
        configs++;
      end
      $display("tb_phy_adapt: lane %0d skews 0 to %0d passed in both orders", lane, MaxSkew);
    end

    // Random skews and orders
    for (int unsigned i = 0; i < 16; i++) begin
      for (int unsigned d = 0; d < Sides; d++) begin
        set_channel(d, $urandom_range(MaxSkew), $urandom_range(MaxSkew), $urandom_range(MaxSkew),
                    $urandom_range(MaxSkew), 1'($urandom_range(1)));
        bubble_pct[d] = 5;
      end
      bring_up($sformatf("random skew %0d", i), 120);
      configs++;
    end
    $display("tb_phy_adapt: %0d skew and order configurations passed, %0d good flits", configs,
             good_flits[0] + good_flits[1]);

    for (int unsigned d = 0; d < Sides; d++) begin
      set_channel(d, 2, 0, 5, 1, d == 1);
      bubble_pct[d] = 2;
    end
    bring_up("retrain base", 100);

    // Software retrain: resync and rewind on both sides
    snapshot(counts);
    ctrl[0].retrain = 1'b1;
    @(negedge clk);
    ctrl[0].retrain = 1'b0;
    wait_retrain(0, 10, "software retrain", waited);
    wait_active(3000, "software retrain");
    check_events(counts, 0, 1, 1, "software retrain");
    run_flits(200, "software retrain");
    $display("tb_phy_adapt: software retrain passed");

    // Damaged training words are ignored
    corrupted_retrain(CorruptFreshRaw, 6, 1'b0, "flipped fresh-init bit in TS1");
    corrupted_retrain(CorruptEngineRaw, 6, 1'b1, "flipped engine-mode bit in TS2");
    corrupted_retrain(CorruptFreshCrc, ConfirmWords - 1, 1'b1,
                      "fresh-init flip with good CRC in TS2");
    corrupted_retrain(CorruptEngineCrc, ConfirmWords - 1, 1'b1,
                      "engine-mode flip with good CRC in TS2");

    // Heartbeat timeout
    snapshot(counts);
    suppress_ctl[0] = 1'b1;
    wait_retrain(0, 2000, "heartbeat", waited);
    suppress_ctl[0] = 1'b0;
    if (waited < ctrl[0].heartbeat_period || waited > ctrl[0].heartbeat_period + 4) begin
      fail($sformatf(
           "heartbeat retrain after %0d cycles, period %0d", waited, ctrl[0].heartbeat_period));
    end
    wait_active(3000, "heartbeat");
    check_events(counts, 0, 1, 1, "heartbeat");
    run_flits(100, "heartbeat");
    $display("tb_phy_adapt: heartbeat retrain after %0d cycles passed", waited);

    // Loss of flit lock
    snapshot(counts);
    ctrl[1].lock_loss_run = 8'd8;
    begin
      int unsigned bad_before;
      bad_before   = bad_reported[1];
      bad_every[1] = 1;
      wait_retrain(1, 500, "lock loss", waited);
      bad_every[1] = 0;
      if (bad_reported[1] - bad_before < 8 || bad_reported[1] - bad_before > 9) begin
        fail($sformatf("lock loss after %0d bad flits, run 8", bad_reported[1] - bad_before));
      end
      $display("tb_phy_adapt: lock loss after %0d bad flits passed", bad_reported[1] - bad_before);
    end
    wait_active(3000, "lock loss");
    check_events(counts, 0, 1, 1, "lock loss");

    // Error rate above the threshold retrains, starting in a fresh window
    snapshot(counts);
    ctrl[0].error_threshold = 16'd5;
    begin
      int unsigned bad_before;
      bad_before   = bad_reported[0];
      bad_every[0] = 2;
      wait_retrain(0, 500, "error window", waited);
      bad_every[0] = 0;
      if (bad_reported[0] - bad_before < 6 || bad_reported[0] - bad_before > 7) begin
        fail($sformatf(
             "error window retrain after %0d errors, threshold 5", bad_reported[0] - bad_before));
      end
      $display("tb_phy_adapt: error window retrain after %0d errors passed",
               bad_reported[0] - bad_before);
    end
    ctrl[0].error_threshold = 16'd1000;
    wait_active(3000, "error window");
    check_events(counts, 0, 1, 1, "error window");
    run_flits(100, "error window");

    // Error rate below the threshold keeps the link up
    snapshot(counts);
    ctrl[0].error_threshold = 16'd5;
    bad_every[0] = 16;
    run_flits(1200, "error rate below threshold");
    bad_every[0] = 0;
    ctrl[0].error_threshold = 16'd1000;
    check_events(counts, 0, 0, 0, "error rate below threshold");
    $display("tb_phy_adapt: one error in 16 flits with threshold 5 in 64 kept the link up");

    // Replay progress limit
    snapshot(counts);
    replay_retrain[1] = 1'b1;
    @(negedge clk);
    replay_retrain[1] = 1'b0;
    wait_active(3000, "replay retrain");
    check_events(counts, 0, 1, 1, "replay retrain");
    run_flits(100, "replay retrain");
    $display("tb_phy_adapt: replay retrain passed");

    // Disable holds the lanes idle and keeps sequence state
    snapshot(counts);
    ctrl[1].enable = 1'b0;
    wait_cycles(800);
    if (link[1].state != LinkReset) fail("disabled side not in reset state");
    if (link[0].state inside {LinkResync, LinkActive}) fail("peer of a disabled side still up");
    ctrl[1].enable = 1'b1;
    wait_active(3000, "disable");
    for (int unsigned s = 0; s < Sides; s++) begin
      if (reinit_count[s] != counts[s][0] || rewind_count[s] - counts[s][1] != 1) begin
        fail($sformatf("disable: side %0d reinit or rewind wrong", s));
      end
    end
    run_flits(100, "disable");
    $display("tb_phy_adapt: disable and enable passed without re-initialization");

    // Reset of one side in mid-traffic
    snapshot(counts);
    begin
      int unsigned ack_before;
      ack_before = ack_words[0];
      reset_sides(1'b0, 1'b1);
      wait_active(4000, "one-sided reset");
      if (ack_words[0] == ack_before) fail("one-sided reset: survivor never acknowledged");
    end
    for (int unsigned s = 0; s < Sides; s++) begin
      if (reinit_count[s] - counts[s][0] != 1) begin
        fail($sformatf(
             "one-sided reset: side %0d pulsed reinit %0d times", s, reinit_count[s] - counts[s][0]
             ));
      end
    end
    run_flits(200, "one-sided reset");
    $display("tb_phy_adapt: one-sided reset re-initialized both sides");

    // Training time-out: side 1 goes silent, side 0 times out in TS1 and side 1 in TS2
    begin
      int unsigned timeout_before[Sides];
      int unsigned period;
      period = 700;
      for (int unsigned s = 0; s < Sides; s++) begin
        ctrl[s].training_timeout = 20'(period);
        timeout_before[s] = timeout_count[s];
      end
      snapshot(counts);
      cut[1] = 1'b1;
      wait_retrain(0, 1000, "silent peer", waited);
      waited = 0;
      while (timeout_count[0] - timeout_before[0] < 3 || timeout_count[1] == timeout_before[1]) begin
        wait_cycles(1);
        waited++;
        if (waited > 6 * period) fail("silent peer: no training time-out");
        if (timeout_event[0] && timeout_count[0] > timeout_before[0] &&
            (timeout_gap[0] < period || timeout_gap[0] > period + 2)) begin
          fail($sformatf("TS1 time-out after %0d cycles, period %0d", timeout_gap[0], period));
        end
      end
      if (timeout_gap[1] < period || timeout_gap[1] > period + 2) begin
        fail($sformatf("TS2 time-out after %0d cycles, period %0d", timeout_gap[1], period));
      end
      if (!status[0].training_failed || !status[1].training_failed) begin
        fail("training failed not set by the time-out");
      end
      if (retrain_count[0] - counts[0][2] != 1) fail("silent peer: time-out counted as a retrain");
      $display("tb_phy_adapt: TS1 time-out every %0d cycles, TS2 time-out after %0d, period %0d",
               timeout_gap[0], timeout_gap[1], period);
      cut[1] = 1'b0;
      wait_active(3000, "silent peer returns");
      if (status[0].training_failed || status[1].training_failed) fail("training failed not cleared");

      // Resync without a good flit and with the heartbeat off ends in a time-out and a retrain
      ctrl[0].heartbeat_period = '0;
      suppress_ctl[0] = 1'b1;
      timeout_before[0] = timeout_count[0];
      snapshot(counts);
      ctrl[0].retrain = 1'b1;
      @(negedge clk);
      ctrl[0].retrain = 1'b0;
      waited = 0;
      while (timeout_count[0] == timeout_before[0]) begin
        wait_cycles(1);
        waited++;
        if (waited > 3 * period) fail("resync: no time-out without the heartbeat");
      end
      if (step_state[0] != LinkRetrain || timeout_gap[0] < period || timeout_gap[0] > period + 2) begin
        fail($sformatf("resync time-out after %0d cycles into state %0d", timeout_gap[0], step_state[0]));
      end
      if (retrain_count[0] - counts[0][2] != 2) begin
        fail($sformatf("resync time-out: %0d retrains, expected 2", retrain_count[0] - counts[0][2]));
      end
      $display("tb_phy_adapt: resync time-out after %0d cycles retrains", timeout_gap[0]);
      suppress_ctl[0] = 1'b0;
      ctrl[0].heartbeat_period = 20'd600;
      wait_active(3000, "resync time-out");
      for (int unsigned s = 0; s < Sides; s++) ctrl[s].training_timeout = '0;
      run_flits(100, "training time-outs");
    end

    // Illegal lane order fails training and is reported
    set_channel(0, 0, 0, 0, 0, 1'b0);
    set_channel(1, 0, 0, 0, 0, 1'b0);
    bubble_pct  = '{default: 0};
    perm_cfg[0] = '{1, 0, 2, 3};
    reset_all();
    wait_cycles(1000);
    if (!status[1].training_failed) fail("illegal lane order not reported");
    if (status[0].training_failed) fail("legal side reports a failure");
    if (link[0].state inside {LinkResync, LinkActive} || link[1].state inside {LinkResync, LinkActive}) begin
      fail("link up with an illegal lane order");
    end
    $display("tb_phy_adapt: illegal lane order reported");
    perm_cfg[0] = '{0, 1, 2, 3};
    wait_active(2000, "order repaired");
    if (status[1].training_failed) fail("training failure not cleared");

    // Peer restarts with new flags right after this side leaves training, over a long channel,
    // +restarts times within one round trip. With +restart_expect_stale the run must also
    // confirm TS2 that predates a restart, and with +restart_expect_alias TS2 whose acknowledge
    // has the parity of the latest restart but is older.
    snapshot(counts);
    set_channel(0, 0, 3, 5, 8, 1'b0);
    set_channel(1, 8, 0, 6, 2, 1'b0);
    reset_all();
    stale_before = stale_ts2[0] + stale_ts2[1];
    alias_before = alias_ts2[0] + alias_ts2[1];
    if (!$value$plusargs("restart_delay0=%d", restart_delay[0])) restart_delay[0] = 29;
    if (!$value$plusargs("restart_delay1=%d", restart_delay[1])) restart_delay[1] = 38;
    if (!$value$plusargs("restarts=%d", restarts)) restarts = 1;
    if (restarts == 0) fail("+restarts must be at least 1");
    for (int unsigned d = 0; d < Sides; d++) begin
      repeat (restart_delay[d]) channel_queue[d].push_back('0);
    end
    while (link[0].state != LinkResync) wait_cycles(1);
    if (status[0].peer_engine_mode) fail("late restart: side 1 sent engine mode before its restart");
    // Skip the option checks while the old flags are in flight
    options_settled = 1'b0;
    if (!$value$plusargs("restart_gap=%d", restart_gap)) restart_gap = 22;
    echo_delay_max = '{default: 0};
    first_restart = restart_cycles[1].size();
    for (int unsigned i = 0; i < restarts; i++) begin
      ctrl[1].enable = 1'b0;
      wait_cycles(restart_gap);
      ctrl[1].engine_mode = !ctrl[1].engine_mode;
      ctrl[1].enable = 1'b1;
      waited = 0;
      while (link[1].state == LinkReset) begin
        wait_cycles(1);
        waited++;
        if (waited > 1000) fail($sformatf("late restart: enable %0d not taken", i + 1));
      end
    end
    wait_cycles(1500);
    wait_active(3000, "late restart");
    options_settled = 1'b1;

    // Check that the restarts happened within one round trip of the channel
    round_trip = restart_delay[0] + restart_delay[1];
    if (restart_cycles[1].size() - first_restart < restarts) begin
      fail($sformatf("late restart: %0d restarts seen on the lanes, %0d driven",
                     restart_cycles[1].size() - first_restart, restarts));
    end
    restart_span = restart_cycles[1][first_restart+restarts-1] - restart_cycles[1][first_restart];
    if (restarts > 1 && restart_span >= round_trip) begin
      fail($sformatf("late restart: %0d restarts took %0d cycles, round trip %0d", restarts,
                     restart_span, round_trip));
    end
    $display("tb_phy_adapt: late restart, %0d restarts of side 1 within %0d cycles, round trip %0d, echo delay up to %0d and %0d cycles",
             restarts, restart_span, round_trip, echo_delay_max[0], echo_delay_max[1]);

    // Check that both ends left training on each other's latest flags
    if (retrain_count[0] == counts[0][2]) fail("late restart: side 0 never retrained");
    if (status[0].peer_engine_mode != ctrl[1].engine_mode) begin
      fail("late restart: side 0 kept old peer flags");
    end
    if (status[1].peer_engine_mode != ctrl[0].engine_mode) fail("late restart: side 1 flags wrong");
    for (int unsigned s = 0; s < Sides; s++) begin
      if (exit_info[s].restart_ack != sent_count[s] ||
          exit_info[s].restart_count != sent_count[1-s] ||
          exit_info[s].engine_mode != ctrl[1-s].engine_mode) begin
        fail($sformatf(
             "late restart: side %0d left training on count %0d, acknowledge %0d, engine mode %0d; peer sends %0d, own count %0d",
             s, exit_info[s].restart_count, exit_info[s].restart_ack, exit_info[s].engine_mode,
             sent_count[1-s], sent_count[s]));
      end
    end
    snapshot(counts);
    run_flits(400, "late restart");
    if (retrain_count[0] != counts[0][2] || retrain_count[1] != counts[1][2]) begin
      fail("late restart: link kept retraining");
    end
    ctrl[1].engine_mode = 1'b0;
    $display("tb_phy_adapt: late restart, delays %0d and %0d, gap %0d, %0d cycles locked on stale TS2, %0d of them with the latest parity",
             restart_delay[0], restart_delay[1], restart_gap, stale_ts2[0] + stale_ts2[1] - stale_before,
             alias_ts2[0] + alias_ts2[1] - alias_before);
    if ($test$plusargs("restart_expect_stale") && stale_ts2[0] + stale_ts2[1] == stale_before) begin
      fail("late restart: no TS2 older than a restart was confirmed");
    end
    if ($test$plusargs("restart_expect_alias") && alias_ts2[0] + alias_ts2[1] == alias_before) begin
      fail("late restart: no older TS2 with the parity of the latest restart was confirmed");
    end
    $display("tb_phy_adapt: peer restart after training exit relearned the peer flags");

    // Skew of nine fails training and is reported
    set_channel(1, 0, 0, 9, 0, 1'b0);
    reset_all();
    wait_cycles(1000);
    if (!status[0].training_failed) fail("skew of nine not reported");
    if (status[0].lane_skew != {4'd9, 4'd0, 4'd9, 4'd9}) begin
      fail($sformatf("skew of nine reported as %h", status[0].lane_skew));
    end
    if (link[0].state inside {LinkResync, LinkActive} || link[1].state inside {LinkResync, LinkActive}) begin
      fail("link up with a skew of nine");
    end
    $display("tb_phy_adapt: skew of nine reported");
    set_channel(1, 0, 0, 8, 0, 1'b0);
    wait_active(2000, "skew repaired");
    check_alignment("skew repaired");
    run_flits(100, "skew repaired");

    $display("tb_phy_adapt: %0d and %0d good flits, %0d and %0d training halves dropped",
             good_flits[0], good_flits[1], foreign_halves[0], foreign_halves[1]);
    $display("PASS tb_phy_adapt");
    $finish;
  end

endmodule
