// Receive buffer of one VC

module lmg_rx_buffer
  import lmg_pkg::*;
#(
  parameter  int unsigned BufferGranules = 2048,
  localparam int unsigned PosBits        = $clog2(NumSlots + 1),
  localparam int unsigned DoneBits       = $clog2(NumSlots + 2),
  localparam int unsigned CountBits      = $clog2(BeatGranules + 1)
) (
  input  logic                                     clk,
  input  logic                                     rst_n,
  input  logic                                     reinit,
  input  logic [    NumSlots-1:0][GranuleBits-1:0] wr_data,
  input  logic [    NumSlots-1:0]                  wr_keep,
  input  logic [    NumSlots-1:0][    PosBits-1:0] wr_pos,
  input  logic [    NumSlots-1:0]                  wr_last,
  input  logic [    NumSlots-1:0]                  wr_error,
  input  logic [     PosBits-1:0]                  wr_count,
  input  logic                                     wr_fix_prev,
  input  logic [     PosBits-1:0]                  wr_drop,
  input  logic [    DoneBits-1:0]                  wr_done,
  input  logic                                     wr_tail_valid,
  input  logic [     PosBits-1:0]                  wr_tail_pos,
  output logic                                     beat_valid,
  output logic                                     beat_start,
  output logic [BeatGranules-1:0][GranuleBits-1:0] beat_data,
  output logic [   CountBits-1:0]                  beat_count,
  output logic                                     beat_last,
  output logic                                     beat_error,
  input  logic                                     beat_take,
  output logic [  CreditBits-1:0]                  freed,
  output logic                                     lost_message
);

  localparam int unsigned RowGranules = 16;
  localparam int unsigned RowOffsetBits = $clog2(RowGranules);
  localparam int unsigned NumRows = BufferGranules / RowGranules;
  localparam int unsigned RowAddrBits = $clog2(NumRows);
  localparam int unsigned BankRows = NumRows / 2;
  localparam int unsigned PtrBits = $clog2(BufferGranules) + 1;
  localparam int unsigned RowBits = PtrBits - RowOffsetBits;
  localparam int unsigned CombGranules = 2 * RowGranules;
  localparam int unsigned CombBits = RowOffsetBits + 1;

  typedef struct packed {
    logic                   last;
    logic                   error;
    logic [GranuleBits-1:0] data;
  } entry_t;

  typedef entry_t [RowGranules-1:0] row_t;
  typedef entry_t [CombGranules-1:0] comb_t;

  // Write side state
  logic  [      PtrBits-1:0]              wp_q;
  logic  [      PtrBits-1:0]              tail_q;
  comb_t                                  comb_q;
  logic  [              1:0][RowBits-1:0] comb_tag_q;
  logic                                   commit_q;
  logic  [  RowAddrBits-1:0]              commit_row_q;
  logic                                   restore_q;
  logic  [      RowBits-1:0]              restore_row_q;

  // Read side state
  logic  [      PtrBits-1:0]              rp_q;
  logic  [      PtrBits-1:0]              msg_count_q;
  logic                                   in_msg_q;
  row_t  [              1:0]              rbuf_q;
  logic  [              1:0][RowBits-1:0] rbuf_tag_q;
  logic  [              1:0]              rbuf_valid_q;
  logic  [              1:0]              read_q;
  logic  [              1:0][RowBits-1:0] read_row_q;
  logic  [   CreditBits-1:0]              freed_q;
  logic                                   lost_q;

  logic                                   write_enable;
  logic  [      RowBits-1:0]              wp_row;
  logic  [RowOffsetBits-1:0]              wp_offset;
  logic  [  RowOffsetBits:0]              wp_offset_end;
  logic  [      PtrBits-1:0]              wp_next;
  comb_t                                  comb_written;
  comb_t                                  comb_next;
  logic  [              1:0][RowBits-1:0] comb_tag_next;
  logic                                   row_complete;
  logic                                   recommit;
  logic  [     CombBits-1:0]              fix_index;

  logic                                   rewind;
  logic  [      RowBits-1:0]              tail_row;
  logic                                   restore_issue;
  logic                                   commit_write;

  logic  [      RowBits-1:0]              rp_row;
  logic  [RowOffsetBits-1:0]              rp_offset;
  logic  [              1:0][RowBits-1:0] need_row;
  logic  [              1:0]              in_comb;
  logic  [              1:0]              in_rdata;
  logic  [              1:0]              in_rbuf;
  logic  [              1:0]              avail;
  logic  [              1:0]              readable;
  logic  [              1:0][RowBits-1:0] need_distance;
  logic  [              1:0]              read_issue;
  comb_t                                  view;
  row_t                                   ram_wdata;
  row_t  [              1:0]              bank_rdata;
  logic  [              1:0]              bank_req;
  logic  [              1:0]              bank_we;
  logic  [              1:0][RowAddrBits-1:0] bank_row;

  logic  [              1:0]              evict;
  logic  [              1:0]              evict_copy;
  logic  [              1:0]              read_load;

  logic  [ BeatGranules-1:0]              granule_row1;
  logic  [ BeatGranules-1:0]              granule_last;
  logic  [ BeatGranules-1:0]              granule_error;
  logic                                   message_ready;
  logic                                   last_found;
  logic  [    CountBits-1:0]              last_count;
  logic                                   last_error;
  logic                                   spans_row1;
  logic  [      PtrBits-1:0]              rp_next;
  logic  [      PtrBits-1:0]              occupancy_kept;

  // Place granules of this half at the write pointer
  assign write_enable  = !reinit;
  assign wp_row        = wp_q[PtrBits-1:RowOffsetBits];
  assign wp_offset     = wp_q[RowOffsetBits-1:0];
  assign wp_offset_end = {1'b0, wp_offset} + (RowOffsetBits + 1)'(wr_count);
  assign wp_next       = wp_q + PtrBits'(wr_count);
  assign fix_index     = wp_q[CombBits-1:0] - 1'b1;

  always_comb begin
    comb_written = comb_q;
    for (int j = 0; j < CombGranules; j++) begin
      for (int i = 0; i < NumSlots; i++) begin
        if (wr_keep[i] && (CombBits'(wr_pos[i]) == CombBits'(j - int'(wp_q[CombBits-1:0])))) begin
          comb_written[j].data  = wr_data[i];
          comb_written[j].last  = wr_last[i];
          comb_written[j].error = wr_error[i];
        end
      end
    end
    if (wr_fix_prev) begin
      comb_written[fix_index].last  = 1'b1;
      comb_written[fix_index].error = 1'b1;
    end
  end

  // Commit a completed row, or a committed row whose last granule was just cut
  assign row_complete = write_enable && (wp_offset_end >= (RowOffsetBits + 1)'(RowGranules));
  assign recommit     = write_enable && wr_fix_prev && (wp_offset == '0);

  // Track which row each combining half holds
  always_comb begin
    comb_tag_next = comb_tag_q;
    if (write_enable && (wr_count != '0)) begin
      comb_tag_next[wp_row[0]] = wp_row;
    end
    if (write_enable && (wp_offset_end > (RowOffsetBits + 1)'(RowGranules))) begin
      comb_tag_next[!wp_row[0]] = wp_row + 1'b1;
    end
    if (restore_q) begin
      comb_tag_next[restore_row_q[0]] = restore_row_q;
    end
  end

  always_comb begin
    comb_next = write_enable ? comb_written : comb_q;
    if (restore_q) begin
      comb_next[restore_row_q[0]*RowGranules+:RowGranules] = bank_rdata[restore_row_q[0]];
    end
  end

  // Rewind to the last message boundary on re-initialization
  assign rewind = reinit && (tail_q != wp_q);
  assign tail_row = tail_q[PtrBits-1:RowOffsetBits];
  assign restore_issue = rewind && (tail_q[RowOffsetBits-1:0] != '0) &&
                         (comb_tag_q[tail_row[0]] != tail_row);

  // The rows between the rewind point and the old write pointer hold only the dropped message,
  // so a commit that would compete with the restore read is dropped.
  assign commit_write = commit_q && !restore_issue;

  // Locate the rows the reader needs
  assign rp_row = rp_q[PtrBits-1:RowOffsetBits];
  assign rp_offset = rp_q[RowOffsetBits-1:0];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      need_row[p]      = (rp_row[0] == p[0]) ? rp_row : rp_row + 1'b1;
      in_comb[p]       = comb_tag_q[p] == need_row[p];
      in_rdata[p]      = read_q[p] && (read_row_q[p] == need_row[p]);
      in_rbuf[p]       = rbuf_valid_q[p] && (rbuf_tag_q[p] == need_row[p]);
      avail[p]         = in_comb[p] || in_rdata[p] || in_rbuf[p];
      need_distance[p] = wp_row - need_row[p];
      readable[p]      = !avail[p] && (need_distance[p] != '0) && !need_distance[p][RowBits-1];
    end
  end

  // Buffer RAM, two banks by row parity with one row of sixteen granules per word. The two
  // rows the reader needs lie in different banks, so each bank reads its own missing row in any
  // cycle in which that bank is not written.
  always_comb begin
    ram_wdata = comb_q[commit_row_q[0]*RowGranules+:RowGranules];
    for (int p = 0; p < 2; p++) begin
      bank_we[p]    = commit_write && (commit_row_q[0] == p[0]);
      read_issue[p] = !restore_issue && !bank_we[p] && readable[p];
      bank_req[p]   = bank_we[p] || read_issue[p] || (restore_issue && (tail_row[0] == p[0]));
      bank_row[p]   = bank_we[p] ? commit_row_q : need_row[p][RowAddrBits-1:0];
      if (restore_issue) begin
        bank_row[p] = tail_row[RowAddrBits-1:0];
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_bank
    lmg_ram_1p #(
      .Depth(BankRows),
      .Width($bits(row_t))
    ) u_ram (
      .clk  (clk),
      .req  (bank_req[p]),
      .we   (bank_we[p]),
      .addr (bank_row[p][RowAddrBits-1:1]),
      .wdata(ram_wdata),
      .rdata(bank_rdata[p])
    );
  end

  // Keep an evicted row the reader still needs, and refresh a stale copy of it
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      read_load[p] = read_q[p];
      evict[p] = comb_tag_next[p] != comb_tag_q[p];
      evict_copy[p] = evict[p] && ((comb_tag_q[p] == need_row[p]) ||
                      (rbuf_valid_q[p] && (rbuf_tag_q[p] == comb_tag_q[p]) && !read_load[p]));
    end
  end

  // Assemble the head beat from the two needed rows
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      if (in_comb[p]) begin
        view[p*RowGranules+:RowGranules] = comb_q[p*RowGranules+:RowGranules];
      end else if (in_rdata[p]) begin
        view[p*RowGranules+:RowGranules] = bank_rdata[p];
      end else begin
        view[p*RowGranules+:RowGranules] = rbuf_q[p];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < BeatGranules; k++) begin
      beat_data[k]     = view[CombBits'(rp_q[CombBits-1:0]+CombBits'(k))].data;
      granule_last[k]  = view[CombBits'(rp_q[CombBits-1:0]+CombBits'(k))].last;
      granule_error[k] = view[CombBits'(rp_q[CombBits-1:0]+CombBits'(k))].error;
      granule_row1[k]  = (32'(rp_offset) + 32'(k)) >= RowGranules;
    end
  end

  // Find the end of the message inside the beat
  always_comb begin
    last_found = 1'b0;
    last_count = CountBits'(BeatGranules);
    last_error = 1'b0;
    for (int k = BeatGranules - 1; k >= 0; k--) begin
      if (granule_last[k] && (!granule_row1[k] || avail[!rp_row[0]])) begin
        last_found = 1'b1;
        last_count = CountBits'(k + 1);
        last_error = granule_error[k];
      end
    end
  end

  assign spans_row1 = granule_row1[BeatGranules-1];
  assign message_ready = in_msg_q || (msg_count_q != '0);
  assign beat_valid    = message_ready && avail[rp_row[0]] &&
                         (!spans_row1 || avail[!rp_row[0]] || last_found);
  assign beat_start = !in_msg_q;
  assign beat_count = last_count;
  assign beat_last = last_found;
  assign beat_error = last_error;

  // Advance the reader
  assign rp_next = beat_take ? rp_q + PtrBits'(beat_count) : rp_q;
  assign occupancy_kept = tail_q - rp_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_q          <= '0;
      tail_q        <= '0;
      comb_tag_q[0] <= '0;
      comb_tag_q[1] <= '1;
      commit_q      <= 1'b0;
      commit_row_q  <= '0;
      restore_q     <= 1'b0;
      restore_row_q <= '0;
      rp_q          <= '0;
      msg_count_q   <= '0;
      in_msg_q      <= 1'b0;
      rbuf_tag_q    <= '0;
      rbuf_valid_q  <= '0;
      read_q        <= '0;
      read_row_q    <= '0;
      freed_q       <= '0;
      lost_q        <= 1'b0;
    end else begin
      // Write pointer, message boundary and row commits
      if (reinit) begin
        wp_q <= tail_q;
      end else begin
        wp_q <= wp_next;
        if (wr_tail_valid) begin
          tail_q <= wp_q + PtrBits'(wr_tail_pos);
        end
      end
      comb_tag_q <= comb_tag_next;
      if (row_complete) begin
        commit_q     <= 1'b1;
        commit_row_q <= wp_row[RowAddrBits-1:0];
      end else if (recommit) begin
        commit_q     <= 1'b1;
        commit_row_q <= RowAddrBits'(wp_row - 1'b1);
      end else begin
        commit_q <= 1'b0;
      end
      restore_q     <= restore_issue;
      restore_row_q <= tail_row;
      lost_q        <= rewind;

      // Reader rows
      read_q        <= read_issue;
      read_row_q    <= need_row;
      for (int p = 0; p < 2; p++) begin
        if (evict_copy[p]) begin
          rbuf_tag_q[p]   <= comb_tag_q[p];
          rbuf_valid_q[p] <= 1'b1;
        end else if (read_load[p]) begin
          rbuf_tag_q[p]   <= read_row_q[p];
          rbuf_valid_q[p] <= 1'b1;
        end
      end

      // Reader position and message count
      rp_q <= rp_next;
      if (beat_take) begin
        in_msg_q <= !beat_last;
      end
      msg_count_q <= msg_count_q + PtrBits'(write_enable ? wr_done : '0) -
                     PtrBits'(beat_take && !in_msg_q);

      // Freed granules, set on re-initialization so that the limit equals the free space
      if (reinit) begin
        freed_q <= CreditBits'(0) - CreditBits'(occupancy_kept);
      end else begin
        freed_q <= freed_q + CreditBits'(beat_take ? beat_count : '0) + CreditBits'(wr_drop);
      end
    end
  end

  // Data registers
  always_ff @(posedge clk) begin
    comb_q <= comb_next;
    for (int p = 0; p < 2; p++) begin
      if (evict_copy[p]) begin
        rbuf_q[p] <= comb_q[p*RowGranules+:RowGranules];
      end else if (read_load[p]) begin
        rbuf_q[p] <= bank_rdata[p];
      end
    end
  end

  assign freed        = freed_q;
  assign lost_message = lost_q;

`ifndef SYNTHESIS
  logic [PtrBits-1:0] occupancy;
  assign occupancy = wp_q - rp_q;

  // Credits keep the buffer from overflowing
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= PtrBits'(BufferGranules))
  else $error("lmg_rx_buffer: overflow, %0d granules held", occupancy);

  assert property (@(posedge clk) disable iff (!rst_n)
    write_enable |-> (occupancy + PtrBits'(wr_count)) <= PtrBits'(BufferGranules))
  else $error("lmg_rx_buffer: write beyond the advertised credit");

  // Reader stays behind the last complete message
  assert property (@(posedge clk) disable iff (!rst_n) (tail_q - rp_q) <= occupancy)
  else $error("lmg_rx_buffer: reader passed the last message boundary");

  // Beats are taken only when offered, and messages only when complete
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> beat_valid)
  else $error("lmg_rx_buffer: beat taken while not valid");

  assert property (@(posedge clk) disable iff (!rst_n) beat_take && !in_msg_q |-> msg_count_q != '0)
  else $error("lmg_rx_buffer: message started before it was complete");

  // One RAM write per cycle, and no read of a bank being written
  assert property (@(posedge clk) disable iff (!rst_n) (read_issue & bank_we) == '0)
  else $error("lmg_rx_buffer: read and write in one bank");

  assert property (@(posedge clk) disable iff (!rst_n) !(row_complete && recommit))
  else $error("lmg_rx_buffer: two row commits in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) restore_q |-> wr_count == '0)
  else $error("lmg_rx_buffer: write during a row restore");

  // A cut granule belongs to the open message
  assert property (@(posedge clk) disable iff (!rst_n) write_enable && wr_fix_prev |-> tail_q != wp_q)
  else $error("lmg_rx_buffer: cut with no open message");

  // The row under a cut granule is still combining
  assert property (@(posedge clk) disable iff (!rst_n)
    write_enable && wr_fix_prev |-> comb_tag_q[fix_index[CombBits-1]] ==
                                     RowBits'((wp_q - 1'b1) >> RowOffsetBits))
  else $error("lmg_rx_buffer: cut granule no longer combining");
`endif

endmodule
