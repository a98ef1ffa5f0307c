// Lamongan-LL receive lane deskew and flit phase

module lmg_deskew
  import lmg_pkg::*;
  import lmg_phy_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic      [NumLanes-1:0]               in_valid,
    input  logic      [NumLanes-1:0]               in_train,
    input  logic      [NumLanes-1:0]               in_ok,
    input  logic      [NumLanes-1:0][LaneBits-1:0] in_data,
    input  logic      [NumLanes-1:0][SkewBits-1:0] align_skew,
    input  logic                                   align_reversed,
    input  logic                                   armed,
    input  logic                                   restart,
    input  logic                                   deliver,
    output logic                                   flit_mode,
    output lmg_half_t                              rx_half
);

  typedef logic [DeskewPtrBits-1:0] ptr_t;

  ptr_t                                               write_ptr;
  logic [NumLanes-1:0][DeskewDepth-1:0]               buffer_valid;
  logic [NumLanes-1:0][DeskewDepth-1:0]               buffer_train;
  logic [NumLanes-1:0][DeskewDepth-1:0]               buffer_ok;
  logic [NumLanes-1:0][DeskewDepth-1:0][LaneBits-1:0] buffer_data;

  logic [NumLanes-1:0]                                tap_valid;
  logic [NumLanes-1:0]                                tap_train;
  logic [NumLanes-1:0]                                tap_ok;
  logic [NumLanes-1:0][   LaneBits-1:0]               tap_data;

  logic [NumLanes-1:0]                                lane_valid;
  logic [NumLanes-1:0]                                lane_train;
  logic [NumLanes-1:0]                                lane_ok;
  logic [NumLanes-1:0][   LaneBits-1:0]               lane_data;

  logic                                               any_valid;
  logic                                               any_train;
  logic                                               all_train_ok;
  logic                                               after_train;
  logic                                               start;
  logic                                               half_now;
  logic                                               second_now;
  logic                                               deliver_now;
  logic                                               second;
  logic                                               delivering;
  logic                                               out_valid;
  logic                                               out_second;
  logic [HalfBits-1:0]                                out_data;

  // Write every lane word into its ring, one entry per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      buffer_valid <= '0;
      buffer_train <= '0;
      buffer_ok    <= '0;
    end else begin
      write_ptr <= write_ptr + ptr_t'(1);
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        buffer_valid[lane][write_ptr] <= in_valid[lane];
        buffer_train[lane][write_ptr] <= in_train[lane];
        buffer_ok[lane][write_ptr]    <= in_ok[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      buffer_data[lane][write_ptr] <= in_data[lane];
    end
  end

  // Read each lane its skew behind the input register
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      ptr_t read_ptr;
      read_ptr = write_ptr - align_skew[lane][DeskewPtrBits-1:0];
      if (align_skew[lane] == '0) begin
        tap_valid[lane] = in_valid[lane];
        tap_train[lane] = in_train[lane];
        tap_ok[lane]    = in_ok[lane];
        tap_data[lane]  = in_data[lane];
      end else begin
        tap_valid[lane] = buffer_valid[lane][read_ptr];
        tap_train[lane] = buffer_train[lane][read_ptr];
        tap_ok[lane]    = buffer_ok[lane][read_ptr];
        tap_data[lane]  = buffer_data[lane][read_ptr];
      end
    end
  end

  // Put the lanes in logical order
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      int unsigned physical;
      physical = align_reversed ? NumLanes - 1 - lane : lane;
      lane_valid[lane] = tap_valid[physical];
      lane_train[lane] = tap_train[physical];
      lane_ok[lane]    = tap_ok[physical];
      lane_data[lane]  = tap_data[physical];
    end
  end

  // Classify the aligned cycle
  assign any_valid = |lane_valid;
  assign any_train = |(lane_valid & lane_train);
  assign all_train_ok = any_valid && ((lane_valid & lane_ok) == lane_valid);

  // The first aligned word after confirmed TS2 that carries no pattern is half 0. It must follow
  // a training word directly, bubbles aside, because a lock confirmed after the peer's last TS2
  // would otherwise take a flit in mid-stream as half 0. Once in flit mode a cycle of good
  // training words on every valid lane is dropped like a bubble.
  assign start = armed && !flit_mode && any_valid && !any_train && after_train;
  assign half_now = start || (flit_mode && any_valid && !all_train_ok);
  assign second_now = start ? 1'b0 : second;
  assign deliver_now = deliver && (delivering || !second_now);

  // Track flit phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_mode   <= 1'b0;
      second      <= 1'b0;
      delivering  <= 1'b0;
      after_train <= 1'b0;
    end else if (restart) begin
      flit_mode   <= 1'b0;
      second      <= 1'b0;
      delivering  <= 1'b0;
      after_train <= 1'b0;
    end else begin
      if (any_valid) begin
        after_train <= any_train;
      end
      if (start) begin
        flit_mode <= 1'b1;
      end
      if (half_now) begin
        second <= !second_now;
      end
      delivering <= deliver && (delivering || (half_now && !second_now));
    end
  end

  // Register the half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_second <= 1'b0;
    end else begin
      out_valid  <= half_now && deliver_now && !restart;
      out_second <= second_now;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= lane_data;
  end

  assign rx_half = '{valid: out_valid, second: out_second, data: out_data};

`ifndef SYNTHESIS
  logic expect_second;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_second <= 1'b0;
    end else if (restart || !deliver) begin
      expect_second <= 1'b0;
    end else if (rx_half.valid) begin
      expect_second <= !rx_half.second;
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_skew_check
    assert property (@(posedge clk) disable iff (!rst_n) align_skew[lane] <= SkewBits'(MaxSkew))
    else $error("deskew tap beyond the ring on lane %0d", lane);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_half.valid && rx_half.second |-> expect_second)
  else $error("second half without its first half");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> !flit_mode)
  else $error("flit phase restarted inside flit mode");
`endif

endmodule
