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

  localparam int unsigned OffsetBits = $clog2(StreamBlocks);
  localparam int unsigned LaneIndexBits = $clog2(AesLanes);

  // Lanes from lane 0 to the end of the stream at the block offset carry that stream, and the
  // lanes after it carry the first blocks of the next one
  typedef struct packed {
    logic                 current;
    lmg_sec_req_t         current_req;
    logic [OffsetBits-1:0] offset;
    logic                 next;
  } meta_t;

  logic                                enable;
  logic                                current_q;
  lmg_sec_req_t                        current_req_q;
  logic           [OffsetBits-1:0]      offset_q;
  logic           [OffsetBits:0]        remaining;
  logic                                room;
  logic                                take;
  logic           [AesLanes-1:0]       lane_slot;
  lmg_sec_block_t [AesLanes-1:0]       lane_block;
  lmg_sec_block_t [AesLanes-1:0]       lane_out;
  meta_t          [AesRounds:0]        meta_q;
  lmg_sec_req_t                        next_req_q;
  meta_t                               meta_in;
  meta_t                               meta_out;
  logic           [OffsetBits:0]        out_remaining;
  logic                                out_ends;
  lmg_sec_block_t [StreamBlocks-1:0]   partial_q;
  logic                                out_valid_q;
  lmg_sec_req_t                        out_req_q;
  lmg_sec_stream_t                     out_stream_q;

  // Stall the whole array while a finished stream waits
  assign enable = !out_valid_q || out_ready;

  // Take the next request when lanes are left over after the current stream. Blocks then
  // issue back to back, four streams in seven cycles.
  assign remaining = (OffsetBits + 1)'(StreamBlocks) - (OffsetBits + 1)'(offset_q);
  assign room      = !current_q || remaining < (OffsetBits + 1)'(AesLanes);
  assign req_ready = enable && room;
  assign take      = req_valid && req_ready;

  always_comb begin
    meta_in = '0;
    if (current_q) begin
      meta_in.current     = 1'b1;
      meta_in.current_req = current_req_q;
      meta_in.offset      = offset_q;
      meta_in.next        = take;
    end else begin
      meta_in.current     = take;
      meta_in.current_req = req;
    end
  end

  // Register the lane assignment ahead of the pipelines. The request handshake decides in the
  // same cycle as the flush of the requesting side, so the counter blocks are formed from
  // registers and that decision never reaches the whitening and first rounds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_req_q <= '0;
    end else if (enable) begin
      next_req_q <= req;
    end
  end

  // Counter block of each lane, counters 1 to 14 of its stream
  always_comb begin
    for (int l = 0; l < AesLanes; l++) begin
      if (!meta_q[0].current || 32'(meta_q[0].offset) + 32'(l) < 32'(StreamBlocks)) begin
        lane_slot[l]  = meta_q[0].current_req.slot;
        lane_block[l] = counter_block(salt[meta_q[0].current_req.slot], meta_q[0].current_req.ext,
                                      32'(meta_q[0].offset) + 32'(l) + 32'd1);
      end else begin
        lane_slot[l]  = next_req_q.slot;
        lane_block[l] = counter_block(salt[next_req_q.slot], next_req_q.ext,
                                      32'(meta_q[0].offset) + 32'(l) + 32'd1 - 32'(StreamBlocks));
      end
    end
  end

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

  // Track the stream being issued and its next block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q     <= 1'b0;
      current_req_q <= '0;
      offset_q      <= '0;
    end else if (enable) begin
      if (!current_q) begin
        current_q     <= take;
        current_req_q <= req;
        offset_q      <= OffsetBits'(AesLanes);
      end else if (remaining > (OffsetBits + 1)'(AesLanes)) begin
        offset_q <= offset_q + OffsetBits'(AesLanes);
      end else begin
        current_q     <= take;
        current_req_q <= req;
        offset_q      <= OffsetBits'((OffsetBits + 1)'(AesLanes) - remaining);
      end
    end
  end

  // Carry request fields beside the lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
    end else if (enable) begin
      meta_q[0] <= meta_in;
      for (int s = 1; s <= AesRounds; s++) meta_q[s] <= meta_q[s-1];
    end
  end

  assign meta_out      = meta_q[AesRounds];
  assign out_remaining = (OffsetBits + 1)'(StreamBlocks) - (OffsetBits + 1)'(meta_out.offset);
  assign out_ends      = meta_out.current && out_remaining <= (OffsetBits + 1)'(AesLanes);

  // Collect the blocks of a stream, finishing one and starting the next in the same cycle
  always_ff @(posedge clk) begin
    if (enable && meta_out.current) begin
      if (out_ends) begin
        for (int b = 0; b < AesLanes; b++) begin
          if (32'(b) + 32'(out_remaining) < 32'(AesLanes)) begin
            partial_q[b] <= lane_out[b+int'(out_remaining)];
          end
        end
      end else begin
        for (int l = 0; l < AesLanes; l++) partial_q[int'(meta_out.offset)+l] <= lane_out[l];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_req_q   <= '0;
    end else if (enable) begin
      out_valid_q <= out_ends;
      if (out_ends) out_req_q <= meta_out.current_req;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && out_ends) begin
      for (int b = 0; b < StreamBlocks; b++) begin
        out_stream_q[b] <= (32'(b) < 32'(meta_out.offset)) ? partial_q[b]
                         : lane_out[LaneIndexBits'(b-int'(meta_out.offset))];
      end
    end
  end

  assign out_valid  = out_valid_q;
  assign out_req    = out_req_q;
  assign out_stream = out_stream_q;

`ifndef SYNTHESIS
  // A request is taken only with lanes left over after the current stream
  assert property (@(posedge clk) disable iff (!rst_n) req_ready |-> room)
  else $error("lmg_sec_keystream: request taken with no lane free for it");
  assert property (@(posedge clk) disable iff (!rst_n) current_q |-> 32'(offset_q) < 32'(StreamBlocks))
  else $error("lmg_sec_keystream: block offset past the stream");
  // The lane register holds its assignment while the array stalls, and a next stream in it
  // comes from a request that was taken
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> $stable(meta_q[0])
                   && $stable(next_req_q))
  else $error("lmg_sec_keystream: lane register changed during a stall");
  assert property (@(posedge clk) disable iff (!rst_n) enable && take |=> meta_q[0].current
                   && (meta_q[0].next || meta_q[0].current_req == next_req_q))
  else $error("lmg_sec_keystream: taken request missing from the lane register");
  assert property (@(posedge clk) disable iff (!rst_n) meta_out.next |-> out_ends)
  else $error("lmg_sec_keystream: next stream started before the current one ends");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_req
  ))
  else $error("lmg_sec_keystream: finished stream changed while held");
`endif

endmodule
