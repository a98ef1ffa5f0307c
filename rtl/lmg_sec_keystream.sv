// Keystream generator, eight AES-256 pipelines

module lmg_sec_keystream
  import lmg_pkg::*;
  import lmg_sec_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,
  input  lmg_sec_round_keys_t [1:0]           round_keys,
  input  logic                [1:0][SaltBits-1:0] salt,
  input  logic                                req_valid,
  output logic                                req_ready,
  input  lmg_sec_req_t                        req,
  output logic                                out_valid,
  output lmg_sec_req_t                        out_req,
  output lmg_sec_stream_t                     out_stream,
  input  logic                                out_ready
);

  localparam int unsigned SecondBlocks = StreamBlocks - AesLanes;

  typedef struct packed {
    logic         valid;
    logic         second;
    lmg_sec_req_t req;
  } meta_t;

  logic                                enable;
  logic                                second_q;
  lmg_sec_req_t                        held_q;
  lmg_sec_req_t                        issue_req;
  logic                                issue_valid;
  logic           [AesLanes-1:0]       lane_slot;
  lmg_sec_block_t [AesLanes-1:0]       lane_block;
  lmg_sec_block_t [AesLanes-1:0]       lane_out;
  meta_t          [AesRounds-1:0]      meta_q;
  meta_t                               meta_in;
  meta_t                               meta_out;
  lmg_sec_block_t [AesLanes-1:0]       first_q;
  logic                                out_valid_q;
  lmg_sec_req_t                        out_req_q;
  lmg_sec_stream_t                     out_stream_q;

  // Stall the whole array while a finished stream waits
  assign enable    = !out_valid_q || out_ready;
  assign req_ready = enable && !second_q;

  // Issue counters 1 to 8 in the first cycle and 9 to 14 in the second
  assign issue_valid = second_q || (req_valid && req_ready);
  assign issue_req   = second_q ? held_q : req;

  always_comb begin
    for (int l = 0; l < AesLanes; l++) begin
      lane_slot[l]  = issue_req.slot;
      lane_block[l] = counter_block(salt[issue_req.slot], issue_req.ext,
                                    32'(second_q ? AesLanes + l + 1 : l + 1));
    end
  end

  assign meta_in = '{valid: issue_valid && enable, second: second_q, req: issue_req};

  for (genvar l = 0; l < AesLanes; l++) begin : g_lane
    lmg_sec_aes_pipe u_pipe (
      .clk       (clk),
      .enable    (enable),
      .in_slot   (lane_slot[l]),
      .in_block  (lane_block[l]),
      .round_keys(round_keys),
      .out_block (lane_out[l])
    );
  end

  // Track issue phase and request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
      held_q   <= '0;
    end else if (enable) begin
      if (second_q) begin
        second_q <= 1'b0;
      end else if (req_valid) begin
        second_q <= 1'b1;
        held_q   <= req;
      end
    end
  end

  // Carry request fields beside the lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
    end else if (enable) begin
      meta_q[0] <= meta_in;
      for (int s = 1; s < AesRounds; s++) meta_q[s] <= meta_q[s-1];
    end
  end

  assign meta_out = meta_q[AesRounds-1];

  // Collect the two halves of a stream
  always_ff @(posedge clk) begin
    if (enable && meta_out.valid && !meta_out.second) first_q <= lane_out;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_req_q   <= '0;
    end else if (enable) begin
      out_valid_q <= meta_out.valid && meta_out.second;
      if (meta_out.valid && meta_out.second) out_req_q <= meta_out.req;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && meta_out.valid && meta_out.second) begin
      for (int b = 0; b < AesLanes; b++) out_stream_q[b] <= first_q[b];
      for (int b = 0; b < SecondBlocks; b++) out_stream_q[AesLanes+b] <= lane_out[b];
    end
  end

  assign out_valid  = out_valid_q;
  assign out_req    = out_req_q;
  assign out_stream = out_stream_q;

`ifndef SYNTHESIS
  // No request is taken while the second half issues
  assert property (@(posedge clk) disable iff (!rst_n) second_q |-> !req_ready)
  else $error("lmg_sec_keystream: request taken in the second issue cycle");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_req
  ))
  else $error("lmg_sec_keystream: finished stream changed while held");
`endif

endmodule
