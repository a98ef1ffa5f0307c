// Transmit granule gearbox and flit assembly

module lmg_tx_gearbox
  import lmg_pkg::*;
  import lmg_tx_pkg::*;
#(
  parameter bit Sec = 1'b0,
  localparam int unsigned LostBits = 6
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  lmg_tx_beat_t                beat,
  input  logic                        beat_valid,
  output logic                        absorb,
  input  logic                        data_enable,
  input  logic                        reinit,
  input  logic         [ SeqBits-1:0] ack_point,
  output lmg_tx_flit_t                flit,
  input  logic                        flit_ready,
  output logic         [LostBits-1:0] lost_starts
);

  // Three beats of storage keep full flits coming at one flit per slot
  localparam int unsigned StoreGranules = 3 * BeatGranules;
  localparam int unsigned LevelBits = $clog2(StoreGranules + 1);
  localparam int unsigned DataSlots = Sec ? NumSlots - 1 : NumSlots;
  localparam int unsigned FillBits = $clog2(NumSlots + 1);
  localparam logic [SeqBits-1:0] WindowLimit = SeqBits'(WindowFlits);

  typedef struct packed {
    logic                   som;
    logic                   eom;
    lmg_vc_e                vc;
    logic [GranuleBits-1:0] data;
  } granule_t;

  granule_t  [StoreGranules-1:0]                  store_q;
  granule_t  [StoreGranules-1:0]                  store_d;
  logic      [    LevelBits-1:0]                  level_q;
  logic      [    LevelBits-1:0]                  remain;
  logic                                           flit_valid_q;
  logic      [      SeqBits-1:0]                  flit_seq_q;
  logic      [     FillBits-1:0]                  fill_q;
  lmg_desc_t [     NumSlots-1:0]                  desc_q;
  logic      [     NumSlots-1:0][GranuleBits-1:0] slot_q;
  logic                                           last_eom_q;
  logic      [      SeqBits-1:0]                  next_seq_q;
  logic                                           wire_open_q;
  logic                                           cut_q;
  lmg_vc_e                                        cut_vc_q;
  logic      [    LevelBits-1:0]                  cut_pos_q;
  lmg_cut_t                                       mark_q;

  logic                                           handshake;
  logic                                           window_open;
  logic                                           load;
  logic      [     FillBits-1:0]                  take;
  logic                                           cut_due;
  logic                                           mark;
  logic                                           marker;
  granule_t  [ BeatGranules-1:0]                  incoming;

  // Offer the flit only while data may flow
  assign flit.valid = flit_valid_q && data_enable && !reinit;
  assign flit.seq = flit_seq_q;
  assign flit.body.key_slot = 1'b0;
  assign flit.body.cut = mark_q;
  assign flit.body.desc = desc_q;
  assign flit.body.slots = slot_q;
  assign handshake = flit.valid && flit_ready;

  // Stall at 256 unacknowledged flits
  assign window_open = (next_seq_q - ack_point) != WindowLimit;

  // Fill the next flit up to a whole flit, or up to a cut and its mark. Load only an empty flit
  // register, so that flit_ready drives nothing but its valid flag.
  assign cut_due = cut_q && (cut_pos_q <= LevelBits'(DataSlots));
  assign load = ((level_q != '0) || cut_q) && !flit_valid_q && window_open && !reinit;
  assign mark = load && cut_due;
  always_comb begin
    take = '0;
    if (mark) begin
      take = FillBits'(cut_pos_q);
    end else if (load) begin
      take = (level_q > LevelBits'(DataSlots)) ? FillBits'(DataSlots) : FillBits'(level_q);
    end
  end
  assign remain = level_q - LevelBits'(take);

  // Take a beat only when all of it fits, and a cut beat only when no other cut waits
  assign marker = beat_valid && beat.cut;
  assign absorb = beat_valid && !reinit && (32'(remain) + 32'(beat.count) <= StoreGranules)
                  && !(beat.cut && cut_q);

  // Shift out the taken granules and append the beat
  always_comb begin
    for (int i = 0; i < StoreGranules; i++) begin
      store_d[i] = store_q[i];
      for (int t = 1; t <= int'(DataSlots); t++) begin
        if (int'(take) == t && i + t < StoreGranules) begin
          store_d[i] = store_q[i+t];
        end
      end
      if (absorb) begin
        for (int j = 0; j < BeatGranules; j++) begin
          if (i == int'(remain) + j) begin
            store_d[i] = incoming[j];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    store_q <= store_d;
  end

  // Count stored granules
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (reinit) begin
      level_q <= '0;
    end else begin
      level_q <= remain + (absorb ? LevelBits'(beat.count) : '0);
    end
  end

  // Assemble the flit and number it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid_q <= 1'b0;
      flit_seq_q   <= '0;
      fill_q       <= '0;
      desc_q       <= '0;
      mark_q       <= '0;
      last_eom_q   <= 1'b0;
      next_seq_q   <= '0;
      wire_open_q  <= 1'b0;
    end else if (reinit) begin
      flit_valid_q <= 1'b0;
      fill_q       <= '0;
      desc_q       <= '0;
      mark_q       <= '0;
      next_seq_q   <= '0;
      wire_open_q  <= 1'b0;
    end else begin
      if (handshake) begin
        wire_open_q <= !last_eom_q;
      end
      if (load) begin
        flit_valid_q <= 1'b1;
        flit_seq_q   <= next_seq_q;
        fill_q       <= take;
        next_seq_q   <= next_seq_q + 1'b1;
        mark_q.valid <= mark;
        mark_q.vc    <= cut_vc_q;
        if (mark) begin
          last_eom_q <= 1'b1;
        end
        for (int k = 0; k < NumSlots; k++) begin
          desc_q[k] <= '0;
          if (k < int'(take)) begin
            desc_q[k].valid <= 1'b1;
            desc_q[k].vc    <= store_q[k].vc;
            desc_q[k].som   <= store_q[k].som;
            desc_q[k].eom   <= store_q[k].eom;
          end
          if (k + 1 == int'(take) && !mark) begin
            last_eom_q <= store_q[k].eom;
          end
        end
      end else if (handshake) begin
        // Refill in the next cycle, which keeps the flit rate because a flit is taken at most
        // every other cycle
        flit_valid_q <= 1'b0;
      end
    end
  end

  // Hold the position of a cut behind the last granule of its message
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q     <= 1'b0;
      cut_vc_q  <= VcRequest;
      cut_pos_q <= '0;
    end else if (reinit) begin
      cut_q <= 1'b0;
    end else if (absorb && marker) begin
      cut_q     <= 1'b1;
      cut_vc_q  <= beat.vc;
      cut_pos_q <= remain + LevelBits'(beat.count);
    end else if (mark) begin
      cut_q <= 1'b0;
    end else if (cut_q) begin
      cut_pos_q <= cut_pos_q - LevelBits'(take);
    end
  end

  // Split the staged beat into granules
  always_comb begin
    for (int j = 0; j < BeatGranules; j++) begin
      incoming[j].som  = beat.som && (j == 0);
      incoming[j].eom  = beat.eom && (j + 1 == int'(beat.count));
      incoming[j].vc   = beat.vc;
      incoming[j].data = beat.data[j];
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int k = 0; k < NumSlots; k++) begin
        slot_q[k] <= (k < int'(take)) ? store_q[k].data : '0;
      end
    end
  end

  // Count message starts that a re-initialization would discard
  always_comb begin
    lost_starts = LostBits'(wire_open_q);
    for (int k = 0; k < NumSlots; k++) begin
      lost_starts += LostBits'(flit_valid_q && desc_q[k].valid && desc_q[k].som);
    end
    for (int i = 0; i < StoreGranules; i++) begin
      lost_starts += LostBits'((i < int'(level_q)) && store_q[i].som);
    end
    lost_starts += LostBits'(beat_valid && beat.som);
  end

`ifndef SYNTHESIS
  property p_flit_held;
    @(posedge clk) disable iff (!rst_n)
      (flit.valid && !flit_ready) |=> (reinit || (flit_valid_q && $stable(
      flit_seq_q
    ) && $stable(
      desc_q
    ) && $stable(
      mark_q
    )));
  endproperty
  property p_window;
    @(posedge clk) disable iff (!rst_n) flit.valid |-> ((flit.seq - ack_point) < WindowLimit);
  endproperty
  property p_level_bound;
    @(posedge clk) disable iff (!rst_n) level_q <= LevelBits'(StoreGranules);
  endproperty
  property p_flit_not_empty;
    @(posedge clk) disable iff (!rst_n) flit_valid_q |-> ((fill_q != '0) || mark_q.valid);
  endproperty
  property p_cut_in_store;
    @(posedge clk) disable iff (!rst_n) cut_q |-> (cut_pos_q <= level_q);
  endproperty
  property p_cut_ends_open_message;
    @(posedge clk) disable iff (!rst_n)
      (cut_q && cut_pos_q != '0) |-> (store_q[cut_pos_q-1'b1].vc == cut_vc_q
                                      && !store_q[cut_pos_q-1'b1].eom);
  endproperty
  property p_empty_after_take;
    @(posedge clk) disable iff (!rst_n) handshake |=> !flit_valid_q;
  endproperty
  property p_marker_waits;
    @(posedge clk) disable iff (!rst_n) (marker && cut_q) |-> !absorb;
  endproperty
  property p_cut_behind_granules;
    @(posedge clk) disable iff (!rst_n)
      (absorb && marker && beat.count != '0) |=> (cut_q && cut_pos_q != '0);
  endproperty
  a_flit_held :
  assert property (p_flit_held);
  a_window :
  assert property (p_window);
  a_level_bound :
  assert property (p_level_bound);
  a_flit_not_empty :
  assert property (p_flit_not_empty);
  a_cut_in_store :
  assert property (p_cut_in_store);
  a_cut_ends_open_message :
  assert property (p_cut_ends_open_message);
  a_marker_waits :
  assert property (p_marker_waits);
  a_cut_behind_granules :
  assert property (p_cut_behind_granules);
  a_empty_after_take :
  assert property (p_empty_after_take);
  if (Sec) begin : g_tag_check
    a_tag_slot_empty :
    assert property (
      @(posedge clk) disable iff (!rst_n) flit_valid_q |-> (desc_q[NumSlots-1] == '0));
  end
`endif

endmodule
