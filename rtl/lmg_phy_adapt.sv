// Lamongan-LL lane adapter

module lmg_phy_adapt
  import lmg_pkg::*;
  import lmg_phy_pkg::*;
#(
    parameter int unsigned ConfirmWords = 8
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic            [NumLanes-1:0][LaneBits-1:0] rx_lane_data,
    input  logic            [NumLanes-1:0]               rx_lane_valid,
    output logic            [NumLanes-1:0][LaneBits-1:0] tx_lane_data,
    output logic            [NumLanes-1:0]               tx_lane_valid,
    input  lmg_half_t                                    tx_half,
    output lmg_half_t                                    rx_half,
    input  lmg_phy_ctl_t                                 phy_ctl,
    output lmg_phy_status_t                              phy_status
);

  typedef logic [TrainIndexBits-1:0] index_t;

  logic                                         tx_flit_mode;
  logic                                         tx_flits_now;
  index_t                                       tx_index;

  logic         [NumLanes-1:0]                  in_valid;
  logic         [NumLanes-1:0][   LaneBits-1:0] in_data;
  logic         [NumLanes-1:0]                  in_train;
  logic         [NumLanes-1:0]                  in_ok;
  logic         [NumLanes-1:0][LaneNumBits-1:0] in_lane;
  index_t       [NumLanes-1:0]                  in_index;
  lmg_ts_info_t [NumLanes-1:0]                  in_info;

  logic                                         rx_flit_mode;
  logic         [NumLanes-1:0][   SkewBits-1:0] align_skew;
  logic                                         align_reversed;
  logic                                         armed;

  // Switch to flits only on a first half
  assign tx_flits_now = phy_ctl.tx_enable && phy_ctl.tx_flits &&
                        (tx_flit_mode || (tx_half.valid && !tx_half.second));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_flit_mode  <= 1'b0;
      tx_index      <= '0;
      tx_lane_valid <= '0;
    end else begin
      tx_flit_mode <= tx_flits_now;
      if (phy_ctl.tx_enable && !tx_flits_now) begin
        tx_index <= tx_index + index_t'(1);
      end
      if (!phy_ctl.tx_enable) begin
        tx_lane_valid <= '0;
      end else if (tx_flits_now) begin
        tx_lane_valid <= {NumLanes{tx_half.valid}};
      end else begin
        tx_lane_valid <= '1;
      end
    end
  end

  // Stripe the half or send training words
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (!phy_ctl.tx_enable) begin
        tx_lane_data[lane] <= '0;
      end else if (tx_flits_now) begin
        tx_lane_data[lane] <= tx_half.data[lane*LaneBits+:LaneBits];
      end else begin
        tx_lane_data[lane] <= train_word(LaneNumBits'(lane), tx_index, phy_ctl.ts);
      end
    end
  end

  // Register the lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= '0;
    end else begin
      in_valid <= rx_lane_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_data <= rx_lane_data;
  end

  // Decode training words per lane
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lmg_train_word_t word;
      word = lmg_train_word_t'(in_data[lane]);
      in_train[lane] = in_valid[lane] && train_pattern(word.pattern);
      in_ok[lane]    = in_valid[lane] && train_word_ok(word);
      in_lane[lane]  = word.lane;
      in_index[lane] = word.index;
      in_info[lane]  = train_info(word);
    end
  end

  lmg_phy_lock #(
      .ConfirmWords(ConfirmWords)
  ) u_lock (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ok      (in_ok),
      .in_lane    (in_lane),
      .in_index   (in_index),
      .in_info    (in_info),
      .restart    (phy_ctl.rx_restart),
      .flit_mode  (rx_flit_mode),
      .locked     (phy_status.locked),
      .info       (phy_status.ts),
      .fail       (phy_status.fail),
      .status_skew(phy_status.skew),
      .align_skew (align_skew),
      .reversed   (align_reversed)
  );

  assign phy_status.reversed = align_reversed;
  // Take the flit phase only from TS2 that the peer sent after it saw our latest restart. Older
  // TS2 can still be in the channel, and flits may follow it at any point of our confirmation.
  assign armed = phy_status.locked && (phy_status.ts.phase == Ts2) &&
                 (phy_status.ts.restart_ack == phy_ctl.ts.restart_count);

  lmg_deskew u_deskew (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_train      (in_train),
      .in_ok         (in_ok),
      .in_data       (in_data),
      .align_skew    (align_skew),
      .align_reversed(align_reversed),
      .armed         (armed),
      .restart       (phy_ctl.rx_restart),
      .deliver       (phy_ctl.rx_deliver),
      .flit_mode     (rx_flit_mode),
      .rx_half       (rx_half)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
                   (tx_lane_valid == '0) || (tx_lane_valid == '1))
  else $error("lanes sent with different valids");

  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_flits_now && !tx_flit_mode |-> tx_half.valid && !tx_half.second)
  else $error("switched to flits outside a first half");

  assert property (@(posedge clk) disable iff (!rst_n) tx_flit_mode && tx_half.valid && $past(
      tx_half.valid
  ) |-> tx_half.second != $past(
      tx_half.second
  ))
  else $error("transmit halves not back to back");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !phy_ctl.rx_restart && !rx_flit_mode |=> !rx_flit_mode || $past(armed))
  else $error("flit phase taken from TS2 that predates the latest restart");
`endif

endmodule
