// Transmit beat queue

module lmg_tx_queue #(
  parameter int unsigned Depth = 5,
  parameter type entry_t = logic,
  localparam int unsigned LevelBits = $clog2(Depth + 1),
  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   push,
  input  entry_t                 push_entry,
  input  logic                   pop,
  output entry_t                 head,
  output logic                   head_valid,
  output logic   [LevelBits-1:0] level
);

  localparam logic [PtrBits-1:0] LastIndex = PtrBits'(Depth - 1);

  entry_t [Depth-1:0] entries_q;
  logic [PtrBits-1:0] write_q;
  logic [PtrBits-1:0] read_q;
  logic [LevelBits-1:0] level_q;

  // Keep entries in flops because the head is read in the same cycle as a write
  always_ff @(posedge clk) begin
    for (int i = 0; i < Depth; i++) begin
      if (push && write_q == PtrBits'(i)) begin
        entries_q[i] <= push_entry;
      end
    end
  end

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
      read_q  <= '0;
      level_q <= '0;
    end else begin
      if (push) begin
        write_q <= (write_q == LastIndex) ? '0 : write_q + 1'b1;
      end
      if (pop) begin
        read_q <= (read_q == LastIndex) ? '0 : read_q + 1'b1;
      end
      level_q <= level_q + LevelBits'(push) - LevelBits'(pop);
    end
  end

  assign head       = entries_q[read_q];
  assign head_valid = (level_q != '0);
  assign level      = level_q;

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) push |-> (level_q < LevelBits'(Depth));
  endproperty
  property p_no_underflow;
    @(posedge clk) disable iff (!rst_n) pop |-> head_valid;
  endproperty
  property p_level_bound;
    @(posedge clk) disable iff (!rst_n) level_q <= LevelBits'(Depth);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);
  a_no_underflow :
  assert property (p_no_underflow);
  a_level_bound :
  assert property (p_level_bound);
`endif

endmodule
