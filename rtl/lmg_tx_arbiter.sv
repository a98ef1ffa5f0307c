// Transmit source arbiter

module lmg_tx_arbiter
  import lmg_pkg::*;
  import lmg_tx_pkg::*;
(
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  lmg_tx_beat_t [NumSources-1:0]                 head,
  input  logic         [NumSources-1:0]                 head_valid,
  output logic         [NumSources-1:0]                 pop,
  input  logic         [    NumVcs-1:0]                 start_ok,
  input  logic         [    NumVcs-1:0][WeightBits-1:0] weight,
  input  logic                                          reinit,
  input  logic                                          absorb,
  output lmg_tx_beat_t                                  beat,
  output logic                                          beat_valid,
  output logic                                          consume,
  output lmg_vc_e                                       consume_vc,
  output logic         [ CountBits-1:0]                 consume_count
);

  logic         [SourceBits-1:0] current_q;
  logic         [SourceBits-1:0] current_d;
  logic                          busy_q;
  logic                          busy_d;
  logic                          discard_q;
  logic                          discard_d;
  logic         [SourceBits-1:0] turn_q;
  logic         [SourceBits-1:0] turn_d;
  logic         [WeightBits-1:0] left_q;
  logic         [WeightBits-1:0] left_d;
  lmg_tx_beat_t                  beat_q;
  logic                          beat_valid_q;

  logic                          slot_free;
  logic         [NumSources-1:0] eligible;
  logic                          granted;
  logic         [SourceBits-1:0] grant;
  logic                          load;
  logic                          close;
  logic         [SourceBits-1:0] selected;
  lmg_tx_beat_t                  selected_beat;

  function automatic lmg_vc_e source_vc(input logic [SourceBits-1:0] source);
    return (source == SourceBits'(ResultSource)) ? VcReduction : lmg_vc_e'(source[1:0]);
  endfunction

  // Stage register is free at the next edge
  assign slot_free = !beat_valid_q || absorb;

  // Offer sources with a whole message start and credit for it
  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      eligible[s] = head_valid[s] && head[s].som && start_ok[source_vc(SourceBits'(s))];
    end
  end

  // Pick by weighted round robin: the source holding the turn keeps it for its weight in messages
  always_comb begin
    logic                  next_found;
    logic [SourceBits-1:0] next_source;
    logic [WeightBits-1:0] next_weight;

    // Find the first eligible source after the turn holder
    next_found  = 1'b0;
    next_source = turn_q;
    for (int k = NumSources; k >= 1; k--) begin
      int unsigned candidate;
      candidate = int'(turn_q) + k;
      if (candidate >= NumSources) begin
        candidate = candidate - NumSources;
      end
      if (eligible[candidate]) begin
        next_found  = 1'b1;
        next_source = SourceBits'(candidate);
      end
    end
    next_weight = weight[source_vc(next_source)];
    if (next_weight == '0) begin
      next_weight = WeightBits'(1);
    end

    // Keep the turn while its weight lasts
    if (eligible[turn_q] && left_q != '0) begin
      granted = 1'b1;
      grant   = turn_q;
      turn_d  = turn_q;
      left_d  = left_q - 1'b1;
    end else begin
      granted = next_found;
      grant   = next_source;
      turn_d  = next_source;
      left_d  = next_weight - 1'b1;
    end
  end

  // Read the current message or start the next one
  always_comb begin
    pop       = '0;
    load      = 1'b0;
    close     = 1'b0;
    busy_d    = busy_q;
    discard_d = discard_q;
    current_d = current_q;
    selected  = busy_q ? current_q : grant;

    if (reinit) begin
      busy_d    = 1'b0;
      discard_d = busy_q || discard_q;
    end else if (discard_q) begin
      // Drop the rest of a message cut off by a re-initialization
      if (head_valid[current_q]) begin
        if (head[current_q].som) begin
          discard_d = 1'b0;
        end else begin
          pop[current_q] = 1'b1;
          discard_d      = !(head[current_q].eom || head[current_q].cut);
        end
      end
    end else if (busy_q) begin
      if (head_valid[current_q]) begin
        if (head[current_q].som) begin
          // Close the message with a marker when the next one starts on its VC
          if (slot_free) begin
            load   = 1'b1;
            close  = 1'b1;
            busy_d = 1'b0;
          end
        end else if (slot_free) begin
          pop[current_q] = 1'b1;
          load           = 1'b1;
          busy_d         = !(head[current_q].eom || head[current_q].cut);
        end
      end
    end else if (slot_free && granted) begin
      pop[grant] = 1'b1;
      load       = 1'b1;
      busy_d     = !(head[grant].eom || head[grant].cut);
      current_d  = grant;
    end
  end

  always_comb begin
    selected_beat = head[selected];
    if (close) begin
      selected_beat.som   = 1'b0;
      selected_beat.eom   = 1'b0;
      selected_beat.cut   = 1'b1;
      selected_beat.count = '0;
    end
  end

  // Hold the arbiter state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q    <= '0;
      busy_q       <= 1'b0;
      discard_q    <= 1'b0;
      turn_q       <= '0;
      left_q       <= '0;
      beat_valid_q <= 1'b0;
    end else begin
      current_q <= current_d;
      busy_q    <= busy_d;
      discard_q <= discard_d;
      if (load && !busy_q) begin
        turn_q <= turn_d;
        left_q <= left_d;
      end
      if (reinit) begin
        beat_valid_q <= 1'b0;
      end else if (load) begin
        beat_valid_q <= 1'b1;
      end else if (absorb) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  // Stage the chosen beat
  always_ff @(posedge clk) begin
    if (load) begin
      beat_q <= selected_beat;
    end
  end

  assign beat          = beat_q;
  assign beat_valid    = beat_valid_q;
  assign consume       = load && !close;
  assign consume_vc    = selected_beat.vc;
  assign consume_count = selected_beat.count;

`ifndef SYNTHESIS
  property p_pop_onehot;
    @(posedge clk) disable iff (!rst_n) $onehot0(
      pop
    );
  endproperty
  property p_load_into_free;
    @(posedge clk) disable iff (!rst_n) load |-> slot_free;
  endproperty
  property p_start_with_credit;
    @(posedge clk) disable iff (!rst_n) (load && !busy_q) |-> start_ok[selected_beat.vc];
  endproperty
  a_pop_onehot :
  assert property (p_pop_onehot);
  a_load_into_free :
  assert property (p_load_into_free);
  property p_close_only_busy;
    @(posedge clk) disable iff (!rst_n) close |-> (busy_q && !discard_q && !reinit);
  endproperty
  property p_marker_empty;
    @(posedge clk) disable iff (!rst_n) (beat_valid && beat.cut) |-> (!beat.som && !beat.eom);
  endproperty
  property p_cut_whole_or_empty;
    @(posedge clk) disable iff (!rst_n)
      (beat_valid && beat.cut) |-> (beat.count == '0 || beat.count == CountBits'(BeatGranules));
  endproperty
  property p_cut_ends_message;
    @(posedge clk) disable iff (!rst_n) (load && selected_beat.cut && !reinit) |=> !busy_q;
  endproperty
  a_start_with_credit :
  assert property (p_start_with_credit);
  a_close_only_busy :
  assert property (p_close_only_busy);
  a_marker_empty :
  assert property (p_marker_empty);
  a_cut_whole_or_empty :
  assert property (p_cut_whole_or_empty);
  a_cut_ends_message :
  assert property (p_cut_ends_message);
  for (genvar s = 0; s < NumSources; s++) begin : g_assert
    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n) pop[s] |-> head_valid[s]);
    a_boundary_heads :
    assert property (
      @(posedge clk) disable iff (!rst_n) (!busy_q && !discard_q && head_valid[s]) |-> head[s].som);
  end
`endif

endmodule
