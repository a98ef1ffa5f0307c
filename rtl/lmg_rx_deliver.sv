// Receive delivery to m_axis

module lmg_rx_deliver
  import lmg_pkg::*;
#(
  parameter  type         axis_req_t = lmg_pkg::lmg_axis_req_t,
  parameter  type         axis_rsp_t = lmg_pkg::lmg_axis_rsp_t,
  localparam int unsigned CountBits  = $clog2(BeatGranules + 1)
) (
  input  logic                                                      clk,
  input  logic                                                      rst_n,
  input  logic      [NumVcs-1:0]                                    beat_valid,
  input  logic      [NumVcs-1:0]                                    beat_start,
  input  logic      [NumVcs-1:0][BeatGranules-1:0][GranuleBits-1:0] beat_data,
  input  logic      [NumVcs-1:0][   CountBits-1:0]                  beat_count,
  input  logic      [NumVcs-1:0]                                    beat_last,
  input  logic      [NumVcs-1:0]                                    beat_error,
  output logic      [NumVcs-1:0]                                    beat_take,
  input  logic      [NumVcs-1:0]                                    vc_ready,
  output axis_req_t                                                 m_axis_req,
  input  axis_rsp_t                                                 m_axis_rsp
);

  localparam int unsigned VcBits = $clog2(NumVcs);

  logic                                     busy_q;
  logic [      VcBits-1:0]                  vc_q;
  logic [      VcBits-1:0]                  next_q;
  logic                                     out_valid_q;
  logic [    BeatBits-1:0]                  out_data_q;
  logic [   BeatBytes-1:0]                  out_keep_q;
  logic                                     out_last_q;
  logic [   TuserBits-1:0]                  out_user_q;

  logic [      NumVcs-1:0]                  eligible;
  logic                                     pick_valid;
  logic [      VcBits-1:0]                  pick;
  logic [      VcBits-1:0]                  select;
  logic                                     load;
  logic [BeatGranules-1:0]                  granule_keep;
  logic [BeatGranules-1:0][GranuleBits-1:0] masked_data;

  // Pick a VC round-robin at a message boundary
  assign eligible = beat_valid & beat_start & vc_ready;

  always_comb begin
    pick_valid = 1'b0;
    pick       = next_q;
    for (int n = NumVcs - 1; n >= 0; n--) begin
      if (eligible[VcBits'(32'(next_q)+n)]) begin
        pick_valid = 1'b1;
        pick       = VcBits'(32'(next_q) + n);
      end
    end
  end

  // Load the output register when it is empty or being taken
  assign select = busy_q ? vc_q : pick;
  assign load   = (!out_valid_q || m_axis_rsp.tready) && (busy_q ? beat_valid[vc_q] : pick_valid);

  always_comb begin
    beat_take         = '0;
    beat_take[select] = load;
  end

  // Clear granules past the end of the message
  always_comb begin
    for (int k = 0; k < BeatGranules; k++) begin
      granule_keep[k] = k < 32'(beat_count[select]);
      masked_data[k]  = granule_keep[k] ? beat_data[select][k] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      vc_q        <= '0;
      next_q      <= '0;
      out_valid_q <= 1'b0;
      out_keep_q  <= '0;
      out_last_q  <= 1'b0;
      out_user_q  <= '0;
    end else begin
      if (load) begin
        busy_q      <= !beat_last[select];
        vc_q        <= select;
        out_valid_q <= 1'b1;
        for (int k = 0; k < BeatGranules; k++) begin
          out_keep_q[k*GranuleBytes+:GranuleBytes] <= {GranuleBytes{granule_keep[k]}};
        end
        out_last_q                     <= beat_last[select];
        out_user_q                     <= '0;
        out_user_q[TuserVcLsb+:VcBits] <= select;
        out_user_q[TuserStart]         <= beat_start[select];
        out_user_q[TuserError]         <= beat_last[select] && beat_error[select];
        if (!busy_q) begin
          next_q <= pick + 1'b1;
        end
      end else if (m_axis_rsp.tready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_data_q <= masked_data;
    end
  end

  always_comb begin
    m_axis_req        = '0;
    m_axis_req.tvalid = out_valid_q;
    m_axis_req.tdata  = out_data_q;
    m_axis_req.tkeep  = out_keep_q;
    m_axis_req.tlast  = out_last_q;
    m_axis_req.tuser  = out_user_q;
  end

`ifndef SYNTHESIS
  // TVALID held and the beat stable until TREADY
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_req.tvalid && !m_axis_rsp.tready |=> m_axis_req.tvalid && $stable(
    m_axis_req.tdata
  ) && $stable(
    m_axis_req.tkeep
  ) && $stable(
    m_axis_req.tlast
  ) && $stable(
    m_axis_req.tuser
  ))
  else $error("lmg_rx_deliver: m_axis beat changed before TREADY");

  // A message starts only on a ready VC and continues on the same VC
  assert property (@(posedge clk) disable iff (!rst_n) load && !busy_q |-> vc_ready[select])
  else $error("lmg_rx_deliver: message started on a VC that is not ready");

  assert property (@(posedge clk) disable iff (!rst_n) load && busy_q |-> !beat_start[select])
  else $error("lmg_rx_deliver: message start inside a message");

  // At most one VC is read per cycle
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(beat_take))
  else $error("lmg_rx_deliver: several VCs read at once");
`endif

endmodule
