// Context ring pointers and chunk counters

module lmg_red_ctx_table
  import lmg_pkg::*;
#(
  parameter lmg_cfg_t Cfg = LmgCfgDefault,
  localparam int unsigned NumCtx = Cfg.NumContexts,
  localparam int unsigned SlotBits = 8,
  localparam int unsigned CountBits = SlotBits + 1
) (
  input  logic                                             clk,
  input  logic                                             rst_n,

  // Configuration
  input  logic                                             red_enable,
  input  logic [NumCtx-1:0]                                ctx_enable,
  input  logic [NumCtx-1:0][2:0]                           ctx_ranks,
  input  logic [NumCtx-1:0][MaxRanks-1:0][RankBits-1:0]    ctx_port,
  input  logic [NumCtx-1:0][NumPorts-1:0][CountBits-1:0]   slot_count,
  input  logic                                             clear_valid,
  input  logic [ContextBits-1:0]                           clear_context,

  // Arrivals and completed writes
  input  logic [NumPorts-1:0]                              accept_valid,
  input  logic [NumPorts-1:0][ContextBits-1:0]             accept_context,
  input  logic [NumPorts-1:0][1:0]                         written_valid,
  input  logic [NumPorts-1:0][1:0][ContextBits-1:0]        written_context,

  // Issue, release and rewind
  input  logic                                             commit_valid,
  input  logic [ContextBits-1:0]                           commit_context,
  input  logic                                             free_valid,
  input  logic [ContextBits-1:0]                           free_context,
  input  logic                                             rewind,

  // State
  output logic [NumCtx-1:0][NumPorts-1:0]                  member,
  output logic [NumCtx-1:0][NumPorts-1:0][SlotBits-1:0]    tail,
  output logic [NumCtx-1:0][NumPorts-1:0][SlotBits-1:0]    issue_offset,
  output logic [NumCtx-1:0][NumPorts-1:0][CountBits-1:0]   occupied,
  output logic [NumCtx-1:0][ChunkBits-1:0]                 free_chunk,
  output logic [NumCtx-1:0][ChunkBits-1:0]                 issue_chunk,
  output logic [NumCtx-1:0]                                ready
);

  localparam int unsigned CtxIdxBits = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  logic [NumCtx-1:0][NumPorts-1:0][SlotBits-1:0] head;
  logic [NumCtx-1:0][CountBits-1:0]              inflight;

  function automatic logic [SlotBits-1:0] advance(input logic [SlotBits-1:0] offset,
                                                  input logic [CountBits-1:0] count);
    logic [CountBits-1:0] next;
    next = {1'b0, offset} + 1'b1;
    return (next >= count) ? '0 : next[SlotBits-1:0];
  endfunction

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic                   cleared;
    logic                   committed;
    logic                   freed;
    logic [NumPorts-1:0]    port_ready;

    assign cleared   = clear_valid && (clear_context[CtxIdxBits-1:0] == CtxIdxBits'(c));
    assign committed = commit_valid && !rewind &&
                       (commit_context[CtxIdxBits-1:0] == CtxIdxBits'(c));
    assign freed     = free_valid && (free_context[CtxIdxBits-1:0] == CtxIdxBits'(c));

    // Ports that hold a rank of this context
    always_comb begin
      member[c] = '0;
      for (int r = 0; r < MaxRanks; r++) begin
        if (3'(r) < ctx_ranks[c]) begin
          member[c][ctx_port[c][r]] = 1'b1;
        end
      end
    end

    // Chunks in flight and chunk counters
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight[c]    <= '0;
        free_chunk[c]  <= '0;
        issue_chunk[c] <= '0;
      end else if (cleared) begin
        inflight[c]    <= '0;
        free_chunk[c]  <= '0;
        issue_chunk[c] <= '0;
      end else begin
        if (freed) begin
          free_chunk[c] <= free_chunk[c] + 1'b1;
        end
        if (rewind) begin
          inflight[c]    <= '0;
          issue_chunk[c] <= freed ? free_chunk[c] + 1'b1 : free_chunk[c];
        end else begin
          inflight[c] <= inflight[c] + CountBits'(committed) - CountBits'(freed);
          if (committed) begin
            issue_chunk[c] <= issue_chunk[c] + 1'b1;
          end
        end
      end
    end

    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      logic                 accepted;
      logic [1:0]           written;
      logic                 released;

      assign accepted = accept_valid[p] &&
                        (accept_context[p][CtxIdxBits-1:0] == CtxIdxBits'(c));
      assign written[0] = written_valid[p][0] &&
                          (written_context[p][0][CtxIdxBits-1:0] == CtxIdxBits'(c));
      assign written[1] = written_valid[p][1] &&
                          (written_context[p][1][CtxIdxBits-1:0] == CtxIdxBits'(c));
      assign released = freed && member[c][p];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tail[c][p]         <= '0;
          head[c][p]         <= '0;
          issue_offset[c][p] <= '0;
          occupied[c][p]     <= '0;
        end else if (cleared) begin
          tail[c][p]         <= '0;
          head[c][p]         <= '0;
          issue_offset[c][p] <= '0;
          occupied[c][p]     <= '0;
        end else begin
          if (accepted) begin
            tail[c][p] <= advance(tail[c][p], slot_count[c][p]);
          end
          if (released) begin
            head[c][p] <= advance(head[c][p], slot_count[c][p]);
          end
          if (rewind) begin
            issue_offset[c][p] <= released ? advance(head[c][p], slot_count[c][p]) : head[c][p];
          end else if (committed && member[c][p]) begin
            issue_offset[c][p] <= advance(issue_offset[c][p], slot_count[c][p]);
          end
          occupied[c][p] <= occupied[c][p] + CountBits'(written[0]) + CountBits'(written[1]) -
                            CountBits'(released);
        end
      end

      assign port_ready[p] = !member[c][p] || (occupied[c][p] != inflight[c]);
    end

    // Every rank holds its next chunk
    assign ready[c] = red_enable && ctx_enable[c] && (ctx_ranks[c] >= 3'd2) &&
                      (ctx_ranks[c] <= 3'd4) && (&port_ready);

`ifndef SYNTHESIS
    // Nothing is released that is not in flight
    assert property (@(posedge clk) disable iff (!rst_n) freed && !cleared |-> inflight[c] != '0)
    else $error("lmg_red_ctx_table: context %0d released with nothing in flight", c);

    // Issue stays within the staged chunks
    assert property (@(posedge clk) disable iff (!rst_n)
      committed && !cleared |-> ready[c])
    else $error("lmg_red_ctx_table: context %0d issued while not ready", c);

    for (genvar p = 0; p < NumPorts; p++) begin : g_check
      // Slots freed once and rings in range
      assert property (@(posedge clk) disable iff (!rst_n)
        freed && member[c][p] && !cleared |-> occupied[c][p] != '0)
      else $error("lmg_red_ctx_table: context %0d port %0d slot freed twice", c, p);

      assert property (@(posedge clk) disable iff (!rst_n)
        occupied[c][p] <= slot_count[c][p])
      else $error("lmg_red_ctx_table: context %0d port %0d ring overfull", c, p);

      assert property (@(posedge clk) disable iff (!rst_n)
        (slot_count[c][p] != '0) && ctx_enable[c] |->
          (CountBits'(tail[c][p]) < slot_count[c][p]) &&
          (CountBits'(head[c][p]) < slot_count[c][p]) &&
          (CountBits'(issue_offset[c][p]) < slot_count[c][p]))
      else $error("lmg_red_ctx_table: context %0d port %0d pointer out of range", c, p);

      assert property (@(posedge clk) disable iff (!rst_n)
        member[c][p] |-> inflight[c] <= occupied[c][p])
      else $error("lmg_red_ctx_table: context %0d port %0d in flight past staged", c, p);
    end
`endif
  end

endmodule
