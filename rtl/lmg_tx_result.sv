// Transmit result queue

module lmg_tx_result
  import lmg_pkg::*;
  import lmg_tx_pkg::*;
(
  input  logic         clk,
  input  logic         rst_n,
  input  logic         result_valid,
  input  lmg_red_msg_t result,
  output logic         result_ready,
  input  logic         pop,
  output lmg_tx_beat_t head,
  output logic         head_valid
);

  localparam int unsigned LevelBits = $clog2(ResultDepth + 1);
  localparam int unsigned PtrBits = (ResultDepth > 1) ? $clog2(ResultDepth) : 1;
  localparam logic [PtrBits-1:0] LastIndex = PtrBits'(ResultDepth - 1);
  localparam int unsigned TailGranules = RedMsgGranules - BeatGranules;

  lmg_red_msg_t [ResultDepth-1:0] entries_q;
  logic         [    PtrBits-1:0] write_q;
  logic         [    PtrBits-1:0] read_q;
  logic         [  LevelBits-1:0] level_q;
  logic                           second_q;
  logic                           active_q;
  logic                           push;
  logic                           retire;
  lmg_red_msg_t                   front;

  assign result_ready = active_q && (level_q < LevelBits'(ResultDepth));
  assign push         = result_valid && result_ready;
  assign retire       = pop && second_q;

  // Store results
  always_ff @(posedge clk) begin
    for (int i = 0; i < ResultDepth; i++) begin
      if (push && write_q == PtrBits'(i)) begin
        entries_q[i] <= result;
      end
    end
  end

  // Advance pointers and the beat within a result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      write_q  <= '0;
      read_q   <= '0;
      level_q  <= '0;
      second_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (push) begin
        write_q <= (write_q == LastIndex) ? '0 : write_q + 1'b1;
      end
      if (retire) begin
        read_q <= (read_q == LastIndex) ? '0 : read_q + 1'b1;
      end
      if (pop) begin
        second_q <= !second_q;
      end
      level_q <= level_q + LevelBits'(push) - LevelBits'(retire);
    end
  end

  // Present a result as two beats: header and seven block granules, then the last granule
  assign front = entries_q[read_q];
  always_comb begin
    head.vc  = VcReduction;
    head.cut = 1'b0;
    if (!second_q) begin
      head.som   = 1'b1;
      head.eom   = 1'b0;
      head.count = CountBits'(BeatGranules);
      head.data  = front[BeatBits-1:0];
    end else begin
      head.som = 1'b0;
      head.eom = 1'b1;
      head.count = CountBits'(TailGranules);
      head.data = '0;
      head.data[TailGranules-1:0] = front[BeatBits+:TailGranules*GranuleBits];
    end
  end
  assign head_valid = (level_q != '0);

`ifndef SYNTHESIS
  property p_push_when_ready;
    @(posedge clk) disable iff (!rst_n) result_valid |-> result_ready;
  endproperty
  property p_no_underflow;
    @(posedge clk) disable iff (!rst_n) pop |-> head_valid;
  endproperty
  property p_level_bound;
    @(posedge clk) disable iff (!rst_n) level_q <= LevelBits'(ResultDepth);
  endproperty
  a_push_when_ready :
  assert property (p_push_when_ready);
  a_no_underflow :
  assert property (p_no_underflow);
  a_level_bound :
  assert property (p_level_bound);
`endif

endmodule
