// Receive unpacker, one flit per cycle

module lmg_rx_unpack
  import lmg_pkg::*;
#(
  localparam int unsigned PosBits  = $clog2(NumSlots + 1),
  localparam int unsigned DoneBits = $clog2(NumSlots + 2)
) (
  input  logic                                              clk,
  input  logic                                              rst_n,
  input  logic                                              flush,
  input  logic                                              engine_mode,
  input  logic                                              in_valid,
  /* verilator lint_off UNUSEDSIGNAL */  // the key slot is used by lmg_sec only
  input  lmg_body_t                                         in_body,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic         [    NumSlots-1:0][ GranuleBits-1:0] out_data,
  output logic         [      NumVcs-1:0][    NumSlots-1:0] out_keep,
  output logic         [    NumSlots-1:0][     PosBits-1:0] out_pos,
  output logic         [    NumSlots-1:0]                   out_last,
  output logic         [    NumSlots-1:0]                   out_error,
  output logic         [      NumVcs-1:0][     PosBits-1:0] out_count,
  output logic         [      NumVcs-1:0]                   out_fix_prev,
  output logic         [      NumVcs-1:0][     PosBits-1:0] out_drop,
  output logic         [      NumVcs-1:0][    DoneBits-1:0] out_done,
  output logic         [      NumVcs-1:0]                   out_tail_valid,
  output logic         [      NumVcs-1:0][     PosBits-1:0] out_tail_pos,
  output lmg_granule_t [SlotsPerHalf-1:0]                   red_granules
);

  localparam int unsigned LengthBits = $clog2(MaxMsgGranules + 1);

  lmg_granule_t [SlotsPerHalf-1:0]                   red_high_q;
  logic         [      NumVcs-1:0]                   open_q;
  logic         [      NumVcs-1:0][  LengthBits-1:0] length_q;

  logic                                              flit_valid;
  lmg_desc_t    [    NumSlots-1:0]                   desc;
  logic         [    NumSlots-1:0][ GranuleBits-1:0] data;
  lmg_cut_t                                          cut;

  logic         [      NumVcs-1:0]                   open;
  logic         [      NumVcs-1:0][  LengthBits-1:0] length;
  logic         [      NumVcs-1:0][    NumSlots-1:0] keep;
  logic         [    NumSlots-1:0][     PosBits-1:0] pos;
  logic         [    NumSlots-1:0]                   last;
  logic         [    NumSlots-1:0]                   error;
  logic         [      NumVcs-1:0][     PosBits-1:0] count;
  logic         [      NumVcs-1:0]                   fix_prev;
  logic         [      NumVcs-1:0][     PosBits-1:0] drop;
  logic         [      NumVcs-1:0][    DoneBits-1:0] done;
  logic         [      NumVcs-1:0]                   tail_valid;
  logic         [      NumVcs-1:0][     PosBits-1:0] tail_pos;
  logic         [      NumVcs-1:0]                   has_prev;
  logic         [      NumVcs-1:0][     PosBits-1:0] prev_slot;
  lmg_granule_t [    NumSlots-1:0]                   red;

  // Take the whole flit
  assign flit_valid = in_valid && !flush;
  assign desc       = in_body.desc;
  assign data       = in_body.slots;
  assign cut        = in_body.cut;

  // Frame the granules of each VC in slot order
  always_comb begin
    open       = open_q;
    length     = length_q;
    keep       = '0;
    pos        = '0;
    last       = '0;
    error      = '0;
    count      = '0;
    fix_prev   = '0;
    drop       = '0;
    done       = '0;
    tail_valid = '0;
    tail_pos   = '0;
    has_prev   = '0;
    prev_slot  = '0;
    red        = '0;
    for (int i = 0; i < NumSlots; i++) begin
      if (flit_valid && desc[i].valid) begin
        if (engine_mode && (desc[i].vc == VcReduction)) begin
          red[i].valid = 1'b1;
          red[i].som   = desc[i].som;
          red[i].eom   = desc[i].eom;
          red[i].vc    = desc[i].vc;
          red[i].data  = data[i];
        end else if (!desc[i].som && !open[desc[i].vc]) begin
          drop[desc[i].vc] = drop[desc[i].vc] + 1'b1;
        end else begin
          // Cut an open message at a new start
          if (desc[i].som && open[desc[i].vc]) begin
            if (has_prev[desc[i].vc]) begin
              last[prev_slot[desc[i].vc]]  = 1'b1;
              error[prev_slot[desc[i].vc]] = 1'b1;
            end else begin
              fix_prev[desc[i].vc] = 1'b1;
            end
            done[desc[i].vc]       = done[desc[i].vc] + 1'b1;
            tail_valid[desc[i].vc] = 1'b1;
            tail_pos[desc[i].vc]   = count[desc[i].vc];
          end

          // Place the granule
          keep[desc[i].vc][i] = 1'b1;
          pos[i]              = count[desc[i].vc];
          count[desc[i].vc]   = count[desc[i].vc] + 1'b1;
          length[desc[i].vc]  = desc[i].som ? LengthBits'(1) : length[desc[i].vc] + 1'b1;
          open[desc[i].vc]    = 1'b1;

          // A message that reaches the maximum length without an end is closed with an error
          // bit, so a partial message never starts more than two rows behind the write pointer.
          if (desc[i].eom || (length[desc[i].vc] == LengthBits'(MaxMsgGranules))) begin
            last[i]                = 1'b1;
            error[i]               = !desc[i].eom;
            open[desc[i].vc]       = 1'b0;
            done[desc[i].vc]       = done[desc[i].vc] + 1'b1;
            tail_valid[desc[i].vc] = 1'b1;
            tail_pos[desc[i].vc]   = count[desc[i].vc];
          end
          has_prev[desc[i].vc]  = 1'b1;
          prev_slot[desc[i].vc] = PosBits'(i);
        end
      end
    end

    // Close a message cut at the sender after the last slot of the flit
    if (flit_valid && cut.valid && open[cut.vc] && !(engine_mode && cut.vc == VcReduction)) begin
      if (has_prev[cut.vc]) begin
        last[prev_slot[cut.vc]]  = 1'b1;
        error[prev_slot[cut.vc]] = 1'b1;
      end else begin
        fix_prev[cut.vc] = 1'b1;
      end
      open[cut.vc]       = 1'b0;
      done[cut.vc]       = done[cut.vc] + 1'b1;
      tail_valid[cut.vc] = 1'b1;
      tail_pos[cut.vc]   = count[cut.vc];
    end
  end

  // Framing state and stage outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= '0;
      length_q       <= '0;
      out_keep       <= '0;
      out_pos        <= '0;
      out_last       <= '0;
      out_error      <= '0;
      out_count      <= '0;
      out_fix_prev   <= '0;
      out_drop       <= '0;
      out_done       <= '0;
      out_tail_valid <= '0;
      out_tail_pos   <= '0;
      red_granules   <= '0;
      red_high_q     <= '0;
    end else if (flush) begin
      open_q         <= '0;
      length_q       <= '0;
      out_keep       <= '0;
      out_count      <= '0;
      out_fix_prev   <= '0;
      out_drop       <= '0;
      out_done       <= '0;
      out_tail_valid <= '0;
      red_granules   <= '0;
      red_high_q     <= '0;
    end else begin
      open_q         <= open;
      length_q       <= length;
      out_keep       <= keep;
      out_pos        <= pos;
      out_last       <= last;
      out_error      <= error;
      out_count      <= count;
      out_fix_prev   <= fix_prev;
      out_drop       <= drop;
      out_done       <= done;
      out_tail_valid <= tail_valid;
      out_tail_pos   <= tail_pos;
      red_granules   <= flit_valid ? red[SlotsPerHalf-1:0] : red_high_q;
      red_high_q     <= flit_valid ? red[NumSlots-1:SlotsPerHalf] : '0;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= data;
  end

`ifndef SYNTHESIS
  // Engine-mode flits come at most every other cycle, so the second half has left
  assert property (@(posedge clk) disable iff (!rst_n) flit_valid && engine_mode |->
    red_high_q == '0)
  else $error("lmg_rx_unpack: engine-mode flit while a second half waits");

  // A cut mark leaves no message open on its VC
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (flit_valid && cut.valid && !(engine_mode && cut.vc == VcReduction)) |-> !open[cut.vc])
  else $error("lmg_rx_unpack: message still open after its cut mark");

  // A cut mark ends a message written earlier in place
  for (genvar v = 0; v < NumVcs; v++) begin : g_cut_assert
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      (flit_valid && cut.valid && cut.vc == lmg_vc_e'(v) && open_q[v] && !has_prev[v]
       && !(engine_mode && v == int'(VcReduction))) |=> out_fix_prev[v] && out_tail_valid[v])
    else $error("lmg_rx_unpack: cut mark did not close its message");
  end

  // Granules of one VC are counted once
  assert property (@(posedge clk) disable iff (!rst_n)
    !flush |-> (32'(out_count[0]) + 32'(out_count[1]) + 32'(out_count[2]) + 32'(out_count[3])) <=
      NumSlots)
  else $error("lmg_rx_unpack: more granules placed than slots");
`endif

endmodule
