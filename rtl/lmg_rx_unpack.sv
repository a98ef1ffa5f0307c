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

  typedef logic [NumSlots-1:0] slot_mask_t;
  typedef logic [NumSlots-1:0][PosBits-1:0] slot_count_t;

  // Whether an earlier slot is marked, and the value of the latest marked one
  typedef struct packed {
    slot_mask_t any;
    slot_mask_t value;
  } slot_scan_t;

  lmg_granule_t [SlotsPerHalf-1:0]                   red_high_q;
  logic         [      NumVcs-1:0]                   open_q;
  logic         [      NumVcs-1:0][  LengthBits-1:0] room_q;
  slot_mask_t   [      NumVcs-1:0]                   keep_q;
  slot_mask_t   [      NumVcs-1:0]                   drop_q;

  logic                                              flit_valid;
  lmg_desc_t    [    NumSlots-1:0]                   desc;
  logic         [    NumSlots-1:0][ GranuleBits-1:0] data;
  lmg_cut_t                                          cut;
  slot_mask_t                                        som;
  slot_mask_t                                        eom;

  slot_mask_t   [      NumVcs-1:0]                   present;
  slot_mask_t   [      NumVcs-1:0]                   keep;
  slot_mask_t   [      NumVcs-1:0]                   drop;
  logic         [    NumSlots-1:0]                   last;
  logic         [    NumSlots-1:0]                   error;
  logic         [      NumVcs-1:0]                   open;
  logic         [      NumVcs-1:0][  LengthBits-1:0] room;
  logic         [      NumVcs-1:0]                   fix_prev;
  logic         [      NumVcs-1:0][    DoneBits-1:0] done;
  lmg_granule_t [    NumSlots-1:0]                   red;

  // Count the marked slots below each slot
  function automatic slot_count_t count_below(input slot_mask_t mask);
    count_below[0] = '0;
    for (int i = 1; i < NumSlots; i++) begin
      count_below[i] = PosBits'(mask[i-1]);
    end
    for (int d = 1; d < NumSlots; d *= 2) begin
      for (int i = NumSlots - 1; i >= d; i--) begin
        count_below[i] = count_below[i] + count_below[i-d];
      end
    end
  endfunction

  // Scan the marked slots below each slot for the latest one
  function automatic slot_scan_t scan_below(input slot_mask_t mark, input slot_mask_t value);
    scan_below.any[0]   = 1'b0;
    scan_below.value[0] = 1'b0;
    for (int i = 1; i < NumSlots; i++) begin
      scan_below.any[i]   = mark[i-1];
      scan_below.value[i] = value[i-1];
    end
    for (int d = 1; d < NumSlots; d *= 2) begin
      for (int i = NumSlots - 1; i >= d; i--) begin
        scan_below.value[i] = scan_below.any[i] ? scan_below.value[i] : scan_below.value[i-d];
        scan_below.any[i]   = scan_below.any[i] || scan_below.any[i-d];
      end
    end
  endfunction

  // Mark the slots that have a marked slot below or above them
  function automatic slot_mask_t any_below(input slot_mask_t mark);
    any_below = mark << 1;
    for (int d = 1; d < NumSlots; d *= 2) begin
      any_below = any_below | (any_below << d);
    end
  endfunction

  function automatic slot_mask_t any_above(input slot_mask_t mark);
    any_above = mark >> 1;
    for (int d = 1; d < NumSlots; d *= 2) begin
      any_above = any_above | (any_above >> d);
    end
  endfunction

  function automatic slot_mask_t reverse(input slot_mask_t mask);
    for (int i = 0; i < NumSlots; i++) begin
      reverse[i] = mask[NumSlots-1-i];
    end
  endfunction

  // Scan the marked slots above each slot for the nearest one
  function automatic slot_scan_t scan_above(input slot_mask_t mark, input slot_mask_t value);
    slot_scan_t reversed;
    reversed         = scan_below(reverse(mark), reverse(value));
    scan_above.any   = reverse(reversed.any);
    scan_above.value = reverse(reversed.value);
  endfunction

  // Take the whole flit
  assign flit_valid = in_valid && !flush;
  assign desc       = in_body.desc;
  assign data       = in_body.slots;
  assign cut        = in_body.cut;

  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      som[i] = desc[i].som;
      eom[i] = desc[i].eom;
    end
  end

  // Pick out the granules of each VC and of the reduction engine
  always_comb begin
    red = '0;
    for (int v = 0; v < NumVcs; v++) begin
      for (int i = 0; i < NumSlots; i++) begin
        present[v][i] = desc[i].valid && (desc[i].vc == lmg_vc_e'(v))
                      && !(engine_mode && (v == int'(VcReduction)));
      end
    end
    for (int i = 0; i < NumSlots; i++) begin
      if (desc[i].valid && engine_mode && (desc[i].vc == VcReduction)) begin
        red[i].valid = 1'b1;
        red[i].som   = desc[i].som;
        red[i].eom   = desc[i].eom;
        red[i].vc    = desc[i].vc;
        red[i].data  = data[i];
      end
    end
  end

  // Frame every slot at once from the open state and the room left in the open message, so that
  // no slot waits for the slot below. A granule continues the state after the nearest start or
  // end below it on its VC. The open message can reach the maximum length only below the first
  // of them, and is closed there with an error bit, so a partial message never starts more than
  // two rows behind the write pointer.
  always_comb begin
    last  = '0;
    error = '0;
    for (int v = 0; v < NumVcs; v++) begin
      slot_mask_t                  bound;
      slot_scan_t                  state_below;
      slot_scan_t                  next_start;
      slot_count_t                 present_below;
      logic       [LengthBits-1:0] room_last;
      slot_mask_t                  cap;
      slot_mask_t                  open_after;
      slot_mask_t                  closed;
      slot_mask_t                  cut_by_start;
      slot_mask_t                  top;
      slot_mask_t                  tail;
      logic                        open_end;
      logic                        cut_here;
      logic                        cut_close;
      logic                        first_start;
      logic       [   PosBits-1:0] starts;

      // Find the state each slot continues
      bound         = present[v] & (som | eom);
      state_below   = scan_below(bound, som & ~eom);
      present_below = count_below(present[v]);
      room_last     = room_q[v] - 1'b1;
      for (int i = 0; i < NumSlots; i++) begin
        cap[i]     = present[v][i] && !som[i] && !state_below.any[i] && open_q[v]
                   && (LengthBits'(present_below[i]) == room_last);
        keep[v][i] = present[v][i] && (som[i] || (state_below.any[i] ? state_below.value[i] :
                     (open_q[v] && (LengthBits'(present_below[i]) < room_q[v]))));
      end
      drop[v]    = present[v] & ~keep[v];
      closed     = keep[v] & (eom | cap);
      open_after = keep[v] & ~eom & ~cap;

      // Cut an open message at the next start on its VC
      next_start   = scan_above(present[v], som);
      cut_by_start = open_after & next_start.any & next_start.value;

      // Close a message cut at the sender after the last slot of the flit
      top       = present[v] & ~next_start.any;
      open_end  = (present[v] == '0) ? open_q[v] : ((top & open_after) != '0);
      cut_here  = cut.valid && (cut.vc == lmg_vc_e'(v))
                && !(engine_mode && (v == int'(VcReduction)));
      cut_close = cut_here && open_end;
      open[v]   = open_end && !cut_close;

      last  = last | closed | cut_by_start | (cut_close ? top : '0);
      error = error | (closed & ~eom) | cut_by_start | (cut_close ? top : '0);

      // Mark the message end written earlier in place
      first_start = (present[v] & som & ~any_below(present[v])) != '0;
      fix_prev[v] = open_q[v] && (first_start || (cut_close && (present[v] == '0)));

      // Every message open before the flit or started in it is closed, or is still open after it
      starts  = count_slots(present[v] & som);
      done[v] = DoneBits'(starts) + DoneBits'(open_q[v]) - DoneBits'(open[v]);

      // Leave the room of the message still open, which holds the granules from its start on
      tail    = present[v] & ~any_above(present[v] & som);
      room[v] = (((present[v] & som) != '0) ? LengthBits'(MaxMsgGranules) : room_q[v])
              - LengthBits'(count_slots(tail));
    end
  end

  // Framing state and stage outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= '0;
      room_q       <= '0;
      keep_q       <= '0;
      drop_q       <= '0;
      out_last     <= '0;
      out_error    <= '0;
      out_fix_prev <= '0;
      out_done     <= '0;
      red_granules <= '0;
      red_high_q   <= '0;
    end else if (flush) begin
      open_q       <= '0;
      keep_q       <= '0;
      drop_q       <= '0;
      out_fix_prev <= '0;
      out_done     <= '0;
      red_granules <= '0;
      red_high_q   <= '0;
    end else begin
      if (flit_valid) begin
        open_q <= open;
        room_q <= room;
      end
      keep_q       <= flit_valid ? keep : '0;
      drop_q       <= flit_valid ? drop : '0;
      out_last     <= flit_valid ? last : '0;
      out_error    <= flit_valid ? error : '0;
      out_fix_prev <= flit_valid ? fix_prev : '0;
      out_done     <= flit_valid ? done : '0;
      red_granules <= flit_valid ? red[SlotsPerHalf-1:0] : red_high_q;
      red_high_q   <= flit_valid ? red[NumSlots-1:SlotsPerHalf] : '0;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= data;
  end

  // Count places from the registered framing, a cycle after the flit
  assign out_keep = keep_q;

  always_comb begin
    out_pos = '0;
    for (int v = 0; v < NumVcs; v++) begin
      slot_count_t kept_below;

      kept_below = count_below(keep_q[v]);
      for (int i = 0; i < NumSlots; i++) begin
        out_pos[i] = out_pos[i] | (keep_q[v][i] ? kept_below[i] : '0);
      end
      out_count[v] = count_slots(keep_q[v]);
      out_drop[v]  = count_slots(drop_q[v]);

      // Place the boundary after the last granule that ends a message
      out_tail_pos[v]   = count_slots(keep_q[v] & (any_above(keep_q[v] & out_last) | out_last));
      out_tail_valid[v] = out_done[v] != '0;
    end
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
      (flit_valid && cut.valid && cut.vc == lmg_vc_e'(v) && open_q[v] && (keep[v] == '0)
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
