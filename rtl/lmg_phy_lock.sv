// Lamongan-LL training word lock

module lmg_phy_lock
  import lmg_pkg::*;
  import lmg_phy_pkg::*;
#(
    parameter int unsigned ConfirmWords = 8
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic         [NumLanes-1:0]                     in_valid,
    input  logic         [NumLanes-1:0]                     in_ok,
    input  logic         [NumLanes-1:0][   LaneNumBits-1:0] in_lane,
    input  logic         [NumLanes-1:0][TrainIndexBits-1:0] in_index,
    input  lmg_ts_info_t [NumLanes-1:0]                     in_info,
    input  logic                                            restart,
    input  logic                                            flit_mode,
    output logic                                            locked,
    output lmg_ts_info_t                                    info,
    output logic                                            fail,
    output logic         [NumLanes-1:0][      SkewBits-1:0] status_skew,
    output logic         [NumLanes-1:0][      SkewBits-1:0] align_skew,
    output logic                                            reversed
);

  localparam int unsigned RunBits = $clog2(ConfirmWords + 1);
  localparam int unsigned SearchAges = 2 ** SkewBits;

  typedef logic [TrainIndexBits-1:0] index_t;
  typedef logic [RunBits-1:0] run_t;
  typedef logic [SkewBits-1:0] skew_t;

  // One cycle of training words across the lanes
  typedef struct packed {
    lmg_ts_info_t         info;
    logic                 reversed;
    logic                 legal;
    skew_t [NumLanes-1:0] skew;
  } candidate_t;

  // Age 0 is the word decoded last cycle, age a the word a cycles older
  logic         [NumLanes-1:0][   SearchAges:0] history_ok;
  index_t       [NumLanes-1:0][   SearchAges:0] history_index;
  lmg_ts_info_t [NumLanes-1:0][   SearchAges:0] history_info;
  logic         [NumLanes-1:0]                  decode_valid;
  logic         [NumLanes-1:0][LaneNumBits-1:0] decode_lane;

  logic                                         order_word;
  logic                                         order_idle;
  logic                                         order_ok;
  logic                                         order_reversed;
  lmg_ts_info_t                                 order_info;
  index_t                                       order_target;
  logic                                         sort_word;
  logic                                         sort_idle;
  logic                                         sort_ok;
  logic                                         sort_reversed;
  lmg_ts_info_t                                 sort_info;
  index_t                                       sort_target;

  candidate_t                                   measure;
  logic                                         measure_same;
  candidate_t                                   cand;
  logic                                         cand_word;
  logic                                         cand_idle;
  candidate_t                                   previous;
  run_t                                         run;
  logic                                         confirm;

  // Keep a short history of word indices and flags per lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_ok   <= '0;
      decode_valid <= '0;
    end else begin
      decode_valid <= in_valid;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        history_ok[lane] <= {history_ok[lane][SearchAges-1:0], in_ok[lane]};
      end
    end
  end

  always_ff @(posedge clk) begin
    decode_lane <= in_lane;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      history_index[lane] <= {history_index[lane][SearchAges-1:0], in_index[lane]};
      history_info[lane]  <= {history_info[lane][SearchAges-1:0], in_info[lane]};
    end
  end

  // Check lane order and pick the latest lane, the one with the lowest index
  always_comb begin
    logic   all_ok;
    logic   straight;
    logic   reverse;
    index_t lowest;
    index_t diff;

    all_ok   = 1'b1;
    straight = 1'b1;
    reverse  = 1'b1;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      all_ok   = all_ok && history_ok[lane][0];
      straight = straight && (decode_lane[lane] == LaneNumBits'(lane));
      reverse   = reverse && (decode_lane[lane] == LaneNumBits'(NumLanes - 1 - lane));
    end

    lowest = '0;
    order_target = history_index[0][0];
    for (int unsigned lane = 1; lane < NumLanes; lane++) begin
      diff = history_index[lane][0] - history_index[0][0];
      if ($signed(diff) < $signed(lowest)) begin
        lowest = diff;
        order_target = history_index[lane][0];
      end
    end

    order_word     = all_ok;
    order_idle     = !(|decode_valid);
    order_ok       = straight || reverse;
    order_reversed = reverse;
    order_info     = history_info[0][0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_word <= 1'b0;
      sort_idle <= 1'b1;
    end else begin
      sort_word <= order_word;
      sort_idle <= order_idle;
    end
  end

  always_ff @(posedge clk) begin
    sort_ok       <= order_ok;
    sort_reversed <= order_reversed;
    sort_info     <= order_info;
    sort_target   <= order_target;
  end

  // Find the latest lane's word in every lane's history. The search runs one cycle later, so
  // age 1 holds what was age 0 when the target was picked. Flags are compared between the words
  // of that index, not within one receive cycle, because a peer that changes its flags shows
  // both flag sets across the lanes for as many cycles as the lanes are skewed.
  always_comb begin
    logic         skew_ok;
    logic         [NumLanes-1:0] found;
    lmg_ts_info_t [NumLanes-1:0] aligned_info;

    skew_ok = 1'b1;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      found[lane] = 1'b0;
      aligned_info[lane] = '0;
      measure.skew[lane] = '1;
      for (int unsigned age = 1; age <= SearchAges; age++) begin
        if (!found[lane] && history_ok[lane][age] &&
            (history_index[lane][age] == sort_target)) begin
          found[lane] = 1'b1;
          aligned_info[lane] = history_info[lane][age];
          measure.skew[lane] = skew_t'(age - 1);
        end
      end
      skew_ok = skew_ok && found[lane] && (measure.skew[lane] <= skew_t'(MaxSkew));
    end

    // Judge flags on the found words only, so an unmeasurable skew still confirms and fails
    measure.info = found[0] ? aligned_info[0] : sort_info;
    measure_same = 1'b1;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      measure_same = measure_same && (!found[lane] || (aligned_info[lane] == measure.info));
    end
    measure.reversed = sort_reversed;
    measure.legal    = sort_ok && skew_ok;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_word <= 1'b0;
      cand_idle <= 1'b1;
    end else begin
      cand_word <= sort_word && measure_same;
      cand_idle <= sort_idle;
    end
  end

  always_ff @(posedge clk) begin
    cand <= measure;
  end

  // Count identical candidates, idle cycles hold the run
  assign confirm = cand_word && (run == run_t'(ConfirmWords - 1)) && (cand == previous);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run      <= '0;
      previous <= '0;
    end else if (restart) begin
      run <= '0;
    end else if (!cand_idle) begin
      if (!cand_word) begin
        run <= '0;
      end else if ((run != '0) && (cand == previous)) begin
        if (run != run_t'(ConfirmWords)) begin
          run <= run + run_t'(1);
        end
      end else begin
        run      <= run_t'(1);
        previous <= cand;
      end
    end
  end

  // Apply a confirmed candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked      <= 1'b0;
      info        <= '0;
      fail        <= 1'b0;
      status_skew <= '0;
      align_skew  <= '0;
      reversed    <= 1'b0;
    end else if (restart) begin
      locked <= 1'b0;
      fail   <= 1'b0;
    end else begin
      fail <= confirm && !cand.legal;
      if (confirm && cand.legal) begin
        locked <= 1'b1;
        info   <= cand.info;
      end
      if (confirm && !flit_mode) begin
        status_skew <= cand.skew;
      end
      if (confirm && cand.legal && !flit_mode) begin
        align_skew <= cand.skew;
        reversed   <= cand.reversed;
      end
    end
  end

`ifndef SYNTHESIS
  if (ConfirmWords < 2) begin : gen_confirm_check
    $error("ConfirmWords must be at least 2");
  end

  assert property (@(posedge clk) disable iff (!rst_n) run <= run_t'(ConfirmWords))
  else $error("confirmation run out of range");

  assert property (@(posedge clk) disable iff (!rst_n) flit_mode |=> $stable(align_skew))
  else $error("alignment moved in flit mode");

  // Check the confirmed flags on every lane at its own skew, one cycle older than at the search
  logic confirm_flags_aligned;

  always_comb begin
    confirm_flags_aligned = 1'b1;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (cand.skew[lane] <= skew_t'(MaxSkew)) begin
        confirm_flags_aligned = confirm_flags_aligned &&
                                (history_info[lane][cand.skew[lane]+2] == cand.info);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   confirm && cand.legal |-> confirm_flags_aligned)
  else $error("confirmed flags differ between lanes of one index");
`endif

endmodule
