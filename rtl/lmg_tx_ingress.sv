// Transmit stream ingress

module lmg_tx_ingress
  import lmg_pkg::*;
  import lmg_tx_pkg::*;
#(
  parameter type axis_req_t = lmg_pkg::lmg_axis_req_t,
  parameter type axis_rsp_t = lmg_pkg::lmg_axis_rsp_t
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  axis_req_t                 s_axis_req,
  output axis_rsp_t                 s_axis_rsp,
  output logic         [NumVcs-1:0] s_vc_ready,
  input  logic         [NumVcs-1:0] pop,
  output lmg_tx_beat_t [NumVcs-1:0] head,
  output logic         [NumVcs-1:0] head_valid,
  output logic                      tkeep_error,
  output logic                      overlength,
  output logic                      framing_error
);

  localparam int unsigned LevelBits = $clog2(QueueBeats + 1);
  localparam int unsigned BeatIndexBits = $clog2(MsgBeats);
  localparam logic [LevelBits-1:0] StartLevel = LevelBits'(QueueBeats - MsgBeats);
  localparam logic [BeatIndexBits-1:0] LastBeat = BeatIndexBits'(MsgBeats - 1);

  // Open: a message is being written. Full: its 32nd granule came without TLAST and it was cut.
  // Excess: the beats after a cut at 32 granules are dropped up to TLAST.
  typedef enum logic [1:0] {
    StreamIdle,
    StreamOpen,
    StreamFull,
    StreamExcess
  } stream_e;

  logic                                            active_q;
  stream_e                                         stream_q;
  stream_e                                         stream_d;
  lmg_vc_e                                         open_vc_q;
  logic         [BeatIndexBits-1:0]                beats_q;
  logic         [       NumVcs-1:0][LevelBits-1:0] level;

  logic                                            take;
  logic                                            start;
  lmg_vc_e                                         beat_vc;
  logic         [    CountBits-1:0]                beat_count;
  logic                                            keep_bad;
  lmg_tx_beat_t                                    data_beat;
  lmg_tx_beat_t                                    cut_beat;
  logic                                            push_data;
  logic                                            push_cut;
  logic         [       NumVcs-1:0]                push;
  lmg_tx_beat_t [       NumVcs-1:0]                push_entry;
  logic                                            keep_event;
  logic                                            over_event;
  logic                                            framing_event;

  // Leave reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Round TKEEP up to whole granules
  always_comb begin
    logic [BeatGranules-1:0] any_kept;
    logic [BeatBytes-1:0]    aligned;
    for (int g = 0; g < BeatGranules; g++) begin
      any_kept[g] = |s_axis_req.tkeep[g*GranuleBytes+:GranuleBytes];
    end
    beat_count = CountBits'(1);
    for (int g = 0; g < BeatGranules; g++) begin
      if (any_kept[g]) begin
        beat_count = CountBits'(g + 1);
      end
    end
    if (!s_axis_req.tlast) begin
      beat_count = CountBits'(BeatGranules);
    end
    for (int g = 0; g < BeatGranules; g++) begin
      aligned[g*GranuleBytes+:GranuleBytes] = (g < int'(beat_count)) ? '1 : '0;
    end
    keep_bad = (s_axis_req.tkeep != aligned);
  end

  // Accept a start only when its queue has room for a whole message
  assign start = s_axis_req.tuser[TuserStart];
  assign beat_vc = lmg_vc_e'(s_axis_req.tuser[TuserVcLsb+:2]);
  assign s_axis_rsp.tready = active_q && (!start || (level[beat_vc] <= StartLevel));
  assign take = s_axis_req.tvalid && s_axis_rsp.tready;

  // Promise room to sources
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic [LevelBits-1:0] reserved;
      reserved = '0;
      if (stream_q == StreamOpen && open_vc_q == lmg_vc_e'(v)) begin
        reserved = LevelBits'(MsgBeats) - LevelBits'(beats_q);
      end
      s_vc_ready[v] = active_q && (level[v] + reserved <= StartLevel);
    end
  end

  // Frame the stream
  always_comb begin
    stream_d        = stream_q;
    push_data       = 1'b0;
    push_cut        = 1'b0;
    keep_event      = 1'b0;
    over_event      = 1'b0;
    framing_event   = 1'b0;

    data_beat.vc    = start ? beat_vc : open_vc_q;
    data_beat.som   = start;
    data_beat.eom   = s_axis_req.tlast;
    data_beat.cut   = !start && !s_axis_req.tlast && (beats_q == LastBeat);
    data_beat.count = beat_count;
    data_beat.data  = s_axis_req.tdata;

    cut_beat        = '0;
    cut_beat.vc     = open_vc_q;
    cut_beat.cut    = 1'b1;

    // A start beat ends the open message as soon as it is offered. Waiting for TREADY instead
    // could deadlock, because its queue may drain only once the open message is closed. A
    // message cut at 32 granules is already closed, so the start beat is only counted.
    if (s_axis_req.tvalid && start && (stream_q == StreamOpen || stream_q == StreamFull)) begin
      framing_event = 1'b1;
      push_cut      = (stream_q == StreamOpen) && (open_vc_q != beat_vc);
      stream_d      = StreamIdle;
    end

    if (take) begin
      if (start) begin
        push_data  = 1'b1;
        keep_event = keep_bad;
        stream_d   = s_axis_req.tlast ? StreamIdle : StreamOpen;
      end else begin
        case (stream_q)
          StreamOpen: begin
            push_data  = 1'b1;
            keep_event = keep_bad;
            if (s_axis_req.tlast) begin
              stream_d = StreamIdle;
            end else if (beats_q == LastBeat) begin
              stream_d = StreamFull;
            end
          end
          StreamFull: begin
            over_event = 1'b1;
            stream_d   = s_axis_req.tlast ? StreamIdle : StreamExcess;
          end
          StreamExcess: begin
            stream_d = s_axis_req.tlast ? StreamIdle : StreamExcess;
          end
          default: begin
            framing_event = 1'b1;
          end
        endcase
      end
    end
  end

  // Steer beats to the VC queues
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      push[v]       = (push_data && data_beat.vc == lmg_vc_e'(v))
                    || (push_cut && open_vc_q == lmg_vc_e'(v));
      push_entry[v] = (push_cut && open_vc_q == lmg_vc_e'(v)) ? cut_beat : data_beat;
    end
  end

  // Track the open message
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q      <= StreamIdle;
      open_vc_q     <= VcRequest;
      beats_q       <= '0;
      tkeep_error   <= 1'b0;
      overlength    <= 1'b0;
      framing_error <= 1'b0;
    end else begin
      stream_q      <= stream_d;
      tkeep_error   <= keep_event;
      overlength    <= over_event;
      framing_error <= framing_event;
      if (take && start) begin
        open_vc_q <= beat_vc;
        beats_q   <= BeatIndexBits'(1);
      end else if (push_data) begin
        beats_q <= beats_q + 1'b1;
      end
    end
  end

  // Queue per VC
  for (genvar v = 0; v < NumVcs; v++) begin : g_queue
    lmg_tx_queue #(
      .Depth  (QueueBeats),
      .entry_t(lmg_tx_beat_t)
    ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push[v]),
      .push_entry(push_entry[v]),
      .pop       (pop[v]),
      .head      (head[v]),
      .head_valid(head_valid[v]),
      .level     (level[v])
    );
  end

`ifndef SYNTHESIS
  logic promised_q;

  // Remember whether the open message was promised room
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promised_q <= 1'b0;
    end else if (take && start) begin
      promised_q <= s_vc_ready[beat_vc];
    end
  end

  property p_promise_kept;
    @(posedge clk) disable iff (!rst_n)
      (s_axis_req.tvalid && !start && stream_q != StreamIdle && promised_q) |-> s_axis_rsp.tready;
  endproperty
  property p_reservation_fits;
    @(posedge clk) disable iff (!rst_n)
      (stream_q == StreamOpen)
      |-> (level[open_vc_q] + LevelBits'(MsgBeats) - LevelBits'(beats_q) <= LevelBits'(QueueBeats));
  endproperty
  property p_no_ready_in_reset;
    @(posedge clk) !active_q |-> (!s_axis_rsp.tready && s_vc_ready == '0);
  endproperty
  property p_cut_at_limit;
    @(posedge clk) disable iff (!rst_n)
      (push_data && !start && beats_q == LastBeat) |-> (data_beat.eom != data_beat.cut);
  endproperty
  property p_cut_only_at_limit;
    @(posedge clk) disable iff (!rst_n)
      (push_data && data_beat.cut) |-> (!start && !data_beat.eom && beats_q == LastBeat
                                        && data_beat.count == CountBits'(BeatGranules));
  endproperty
  property p_data_only_open;
    @(posedge clk) disable iff (!rst_n) (push_data && !start) |-> (stream_q == StreamOpen);
  endproperty
  a_promise_kept :
  assert property (p_promise_kept);
  a_reservation_fits :
  assert property (p_reservation_fits);
  a_no_ready_in_reset :
  assert property (p_no_ready_in_reset);
  a_cut_at_limit :
  assert property (p_cut_at_limit);
  a_cut_only_at_limit :
  assert property (p_cut_only_at_limit);
  a_data_only_open :
  assert property (p_data_only_open);
  for (genvar v = 0; v < NumVcs; v++) begin : g_assert
    a_ready_means_room :
    assert property (
      @(posedge clk) disable iff (!rst_n) s_vc_ready[v] |-> (level[v] <= StartLevel));
  end
`endif

endmodule
