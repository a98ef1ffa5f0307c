// Result verification and multicast

module lmg_red_out
  import lmg_pkg::*;
#(
  parameter lmg_cfg_t Cfg = LmgCfgDefault,
  localparam int unsigned NumCtx = Cfg.NumContexts
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  lmg_alu_rsp_t                     alu_rsp,
  output logic [NumPorts-1:0]              result_valid,
  output lmg_red_msg_t                     result,
  input  logic [NumPorts-1:0]              result_ready,

  // Context side
  input  logic                             issue_valid,
  input  logic [NumPorts-1:0]              port_mask,
  input  logic [NumCtx-1:0]                ctx_enable,
  input  logic [NumCtx-1:0][ChunkBits-1:0] free_chunk,
  output logic                             free_valid,
  output logic [ContextBits-1:0]           free_context,
  output logic                             rewind,
  output logic                             stall,
  output logic                             residue_event,
  output logic                             poisoned_event,
  output logic                             result_event
);

  localparam int unsigned CtxIdxBits = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned EpochDepth = 32;
  localparam int unsigned EpochBits = $clog2(EpochDepth);

  // Epoch of every beat in the ALU, in issue order
  logic [EpochDepth-1:0] epoch_fifo_q;
  logic [EpochBits-1:0]  epoch_write_q;
  logic [EpochBits-1:0]  epoch_read_q;
  logic [EpochBits:0]    epoch_level_q;
  logic                  epoch_q;
  logic                  beat_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_fifo_q  <= '0;
      epoch_write_q <= '0;
      epoch_read_q  <= '0;
      epoch_level_q <= '0;
      epoch_q       <= 1'b0;
    end else begin
      if (issue_valid) begin
        epoch_fifo_q[epoch_write_q] <= epoch_q;
        epoch_write_q <= epoch_write_q + 1'b1;
      end
      if (alu_rsp.valid) begin
        epoch_read_q <= epoch_read_q + 1'b1;
      end
      epoch_level_q <= epoch_level_q + (EpochBits + 1)'(issue_valid) -
                       (EpochBits + 1)'(alu_rsp.valid);
      if (rewind) begin
        epoch_q <= !epoch_q;
      end
    end
  end

  assign beat_epoch = epoch_fifo_q[epoch_read_q];

  // Result checksum, carry-save first
  logic                 sum_valid_q;
  lmg_red_tag_t         sum_tag_q;
  logic                 sum_error_q;
  logic                 sum_epoch_q;
  logic [BlockBits-1:0] sum_block_q;
  logic [31:0]          csum_sum;
  logic [31:0]          csum_carry;

  lmg_red_ctx_checksum u_checksum (
    .clk    (clk),
    .words  (alu_rsp.result),
    .sum_q  (csum_sum),
    .carry_q(csum_carry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= alu_rsp.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (alu_rsp.valid) begin
      sum_tag_q   <= alu_rsp.tag;
      sum_error_q <= alu_rsp.check_error;
      sum_epoch_q <= beat_epoch;
      sum_block_q <= alu_rsp.result;
    end
  end

  // Checksum complete
  logic                 check_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the rank count matters only to the ALU
  lmg_red_tag_t         check_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 check_error_q;
  logic                 check_epoch_q;
  logic [BlockBits-1:0] check_block_q;
  logic [31:0]          check_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q) begin
      check_tag_q   <= sum_tag_q;
      check_error_q <= sum_error_q;
      check_epoch_q <= sum_epoch_q;
      check_block_q <= sum_block_q;
      check_sum_q   <= csum_sum + csum_carry;
    end
  end

  // Decide: drop, rewind or accept
  logic                  failed_once_q [NumCtx];
  logic                  hold_valid_q;
  lmg_red_msg_t          hold_q;
  logic                  push;
  logic                  hold_free;
  logic [CtxIdxBits-1:0] index;
  logic                  current;
  logic                  checksum_error;
  logic                  error;
  logic                  retry;
  logic                  accept;
  logic                  do_rewind;

  assign index          = CtxIdxBits'(check_tag_q.context_id);
  assign push           = hold_valid_q && (&(result_ready | ~port_mask));
  assign hold_free      = !hold_valid_q || push;
  assign current        = check_valid_q && (check_epoch_q == epoch_q) && !rewind &&
                          ctx_enable[index];
  // A poisoned operand carries a bad checksum, so its sum is not compared
  assign checksum_error = (check_tag_q.fmt == FmtInt32) && (check_tag_q.op == OpSum) &&
                          !check_tag_q.poison && (check_sum_q != check_tag_q.checksum_sum);
  assign error          = check_error_q || checksum_error;

  // A first error re-executes the chunk, a second one sends it poisoned
  assign retry     = error && !failed_once_q[index];
  assign accept    = current && !retry && hold_free;
  assign do_rewind = current && (retry || !hold_free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        failed_once_q[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (!ctx_enable[c]) begin
          failed_once_q[c] <= 1'b0;
        end
      end
      if (current && retry) begin
        failed_once_q[index] <= 1'b1;
      end else if (accept) begin
        failed_once_q[index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewind       <= 1'b0;
      free_valid   <= 1'b0;
      free_context <= '0;
      hold_valid_q <= 1'b0;
    end else begin
      rewind       <= do_rewind;
      free_valid   <= accept;
      if (accept) begin
        free_context <= check_tag_q.context_id;
      end
      hold_valid_q <= accept || (hold_valid_q && !push);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      hold_q.block             <= check_block_q;
      hold_q.header            <= '0;
      hold_q.header.checksum   <= check_sum_q;
      hold_q.header.context_id <= check_tag_q.context_id;
      hold_q.header.chunk      <= check_tag_q.chunk;
      hold_q.header.fmt        <= check_tag_q.fmt;
      hold_q.header.op         <= check_tag_q.op;
      hold_q.header.result     <= 1'b1;
      hold_q.header.poison     <= check_tag_q.poison || error;
    end
  end

  // Multicast to every enabled port at once
  assign result_valid = push ? port_mask : '0;
  assign result       = hold_q;
  assign stall        = hold_valid_q && !push;

  // Count the residue check and the result checksum of every beat, also one that a rewind has
  // made stale or whose context was cleared. An injected beat is often stale under
  // back-pressure, and its error would otherwise be lost although the arm was consumed.
  logic counted_error;

  assign counted_error = check_valid_q && error;

  // Register the events, so that the counters see them one cycle late and the verdict logic
  // stays inside this unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residue_event  <= 1'b0;
      poisoned_event <= 1'b0;
      result_event   <= 1'b0;
    end else begin
      residue_event  <= counted_error;
      poisoned_event <= push && hold_q.header.poison;
      result_event   <= push;
    end
  end

`ifndef SYNTHESIS
  // Epoch queue bounds
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(epoch_level_q) < EpochDepth || !issue_valid)
  else $error("lmg_red_out: more beats in flight than the epoch queue holds");

  assert property (@(posedge clk) disable iff (!rst_n) alu_rsp.valid |-> epoch_level_q != '0)
  else $error("lmg_red_out: ALU result without an issued beat");

  // Results per context in chunk order
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> check_tag_q.chunk == free_chunk[index] +
      ChunkBits'(free_valid && (free_context == check_tag_q.context_id)))
  else $error("lmg_red_out: context %0d result chunk %0d out of order",
              check_tag_q.context_id, check_tag_q.chunk);

  // Every beat flagged by the ALU is counted, current or not
  a_residue_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_rsp.valid && alu_rsp.check_error |-> ##3 residue_event)
  else $error("lmg_red_out: residue error of an ALU beat not counted");

  // Every beat whose result checksum differs is counted, current or not
  function automatic logic [31:0] block_sum(input logic [BlockBits-1:0] block);
    logic [31:0] sum;
    sum = '0;
    for (int w = 0; w < BlockBits / 32; w++) begin
      sum = sum + block[32*w+:32];
    end
    return sum;
  endfunction

  logic alu_checksum_error;

  assign alu_checksum_error = alu_rsp.valid && (alu_rsp.tag.fmt == FmtInt32) &&
                              (alu_rsp.tag.op == OpSum) && !alu_rsp.tag.poison &&
                              (block_sum(alu_rsp.result) != alu_rsp.tag.checksum_sum);

  a_checksum_counted :
  assert property (@(posedge clk) disable iff (!rst_n) alu_checksum_error |-> ##3 residue_event)
  else $error("lmg_red_out: result checksum mismatch of an ALU beat not counted");

  // A held result is never overwritten
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> hold_free)
  else $error("lmg_red_out: result lost");

  assert property (@(posedge clk) disable iff (!rst_n)
    hold_valid_q && !push |=> hold_valid_q && $stable(hold_q))
  else $error("lmg_red_out: waiting result changed");
`endif

endmodule
