// Reduction message assembly

module lmg_red_ctx_assemble
  import lmg_pkg::*;
#(
  localparam int unsigned CountBits = 4
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            engine_mode,
  input  lmg_granule_t [SlotsPerHalf-1:0] granules,
  output logic                            msg_valid,
  output lmg_red_msg_t                    msg,
  output logic [CountBits-1:0]            discard_count
);

  localparam int unsigned PosBits = 4;
  localparam logic [PosBits-1:0] LastPos = PosBits'(RedMsgGranules - 1);
  localparam logic [PosBits-1:0] PastEnd = PosBits'(RedMsgGranules);

  typedef logic [RedMsgGranules-1:0][GranuleBits-1:0] msg_granules_t;

  logic                 open_q;
  logic                 bad_q;
  logic [PosBits-1:0]   pos_q;
  msg_granules_t        buffer_q;

  logic                 open;
  logic                 bad;
  logic [PosBits-1:0]   pos;
  logic                 first_segment;
  logic                 complete;
  logic [CountBits-1:0] discards;
  msg_granules_t        complete_data;
  msg_granules_t        buffer_next;
  /* verilator lint_off UNUSEDSIGNAL */  // only the codes are checked here
  lmg_red_header_t      header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 header_ok;

  // Place granules by position in their message
  always_comb begin
    open          = open_q;
    bad           = bad_q;
    pos           = pos_q;
    first_segment = 1'b1;
    complete      = 1'b0;
    discards      = '0;
    complete_data = buffer_q;
    buffer_next   = buffer_q;
    for (int i = 0; i < SlotsPerHalf; i++) begin
      if (engine_mode && granules[i].valid) begin
        if (granules[i].som) begin
          if (open) begin
            discards = discards + 1'b1;
          end
          open          = 1'b1;
          bad           = 1'b0;
          pos           = '0;
          first_segment = 1'b0;
        end else if (!open) begin
          // A fragment without its start is collected to its end and dropped once
          open          = 1'b1;
          bad           = 1'b1;
          pos           = '0;
          first_segment = 1'b0;
        end

        if (pos <= LastPos) begin
          buffer_next[pos] = granules[i].data;
          if (first_segment) begin
            complete_data[pos] = granules[i].data;
          end
        end else begin
          bad = 1'b1;
        end

        if (granules[i].eom) begin
          if (!bad && first_segment && (pos == LastPos)) begin
            complete = 1'b1;
          end else begin
            discards = discards + 1'b1;
          end
          open = 1'b0;
        end

        if (pos != PastEnd) begin
          pos = pos + 1'b1;
        end
      end
    end
  end

  // Reject results and reserved codes
  assign header    = lmg_red_header_t'(complete_data[0]);
  assign header_ok = !header.result && (header.fmt != FmtRsvd) && (header.op != OpRsvd);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      bad_q         <= 1'b0;
      pos_q         <= '0;
      msg_valid     <= 1'b0;
      discard_count <= '0;
    end else begin
      open_q        <= open && engine_mode;
      bad_q         <= bad;
      pos_q         <= pos;
      msg_valid     <= complete && header_ok;
      discard_count <= discards + CountBits'(complete && !header_ok);
    end
  end

  always_ff @(posedge clk) begin
    buffer_q <= buffer_next;
    if (complete) begin
      msg <= lmg_red_msg_t'(complete_data);
    end
  end

`ifndef SYNTHESIS
  // At most eight messages end in one cycle
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(discard_count) + 32'(msg_valid) <= SlotsPerHalf + 1)
  else $error("lmg_red_ctx_assemble: too many message ends in one cycle");
`endif

endmodule
