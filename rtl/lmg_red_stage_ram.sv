// Staging RAM of one port

module lmg_red_stage_ram
  import lmg_pkg::*;
#(
  parameter lmg_cfg_t Cfg = LmgCfgDefault,
  localparam int unsigned RowBits = BlockBits + 33,
  localparam int unsigned SlotBits = 8
) (
  input  logic                                clk,
  input  logic                                rst_n,

  // Contribution to stage
  input  logic                                wr_valid,
  input  logic [ContextBits-1:0]              wr_context,
  input  logic [SlotBits-1:0]                 wr_slot,
  input  logic [RowBits-1:0]                  wr_row,

  // Context cleared by software
  input  logic                                cancel_valid,
  input  logic [ContextBits-1:0]              cancel_context,

  // Operand read for an issued chunk
  input  logic                                rd_valid,
  input  logic [SlotBits-1:0]                 rd_slot,
  output logic [RowBits-1:0]                  rd_row,
  output logic [1:0]                          bank_busy,

  // Write buffer and completed writes
  output logic                                held_valid,
  output logic [ContextBits-1:0]              held_context,
  output logic [1:0]                          written_valid,
  output logic [1:0][ContextBits-1:0]         written_context
);

  localparam int unsigned BankDepth = Cfg.StagingSlots / 2;
  localparam int unsigned BankAddrBits = $clog2(BankDepth);

  logic                         buffer_valid_q;
  logic [ContextBits-1:0]       buffer_context_q;
  logic [SlotBits-1:0]          buffer_slot_q;
  logic [RowBits-1:0]           buffer_row_q;
  logic                         read_bank_q;

  logic                         new_valid;
  logic                         held_live;
  logic                         new_bank;
  logic                         buffer_bank;
  logic                         read_bank;
  logic                         held_write;
  logic                         new_direct;
  logic                         new_to_buffer;

  logic [1:0]                   bank_req;
  logic [1:0]                   bank_we;
  logic [1:0][BankAddrBits-1:0] bank_addr;
  logic [1:0][RowBits-1:0]      bank_wdata;
  logic [1:0][RowBits-1:0]      bank_rdata;

  // Drop writes of a cleared context
  assign new_valid = wr_valid && !(cancel_valid && (cancel_context == wr_context));
  assign held_live = buffer_valid_q && !(cancel_valid && (cancel_context == buffer_context_q));

  // Report the buffer straight from its flops. A held write of a context cleared in this
  // cycle still shows, which is harmless because a contribution to that context is refused.
  assign held_valid   = buffer_valid_q;
  assign held_context = buffer_context_q;

  assign new_bank    = wr_slot[0];
  assign buffer_bank = buffer_slot_q[0];
  assign read_bank   = rd_slot[0];

  // A read may not take the bank of a held write while a new one waits
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_busy[b] = held_live && new_valid && (buffer_bank == 1'(b));
    end
  end

  // Schedule the held write first, then the new one
  assign held_write = held_live && !(rd_valid && (read_bank == buffer_bank));
  assign new_direct = new_valid && (!held_live || held_write) &&
                      !(rd_valid && (read_bank == new_bank)) &&
                      !(held_write && (buffer_bank == new_bank));
  assign new_to_buffer = new_valid && !new_direct;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid_q <= 1'b0;
    end else begin
      buffer_valid_q <= new_to_buffer || (held_live && !held_write);
    end
  end

  always_ff @(posedge clk) begin
    if (new_to_buffer) begin
      buffer_context_q <= wr_context;
      buffer_slot_q    <= wr_slot;
      buffer_row_q     <= wr_row;
    end
  end

  assign written_valid[0]   = held_write;
  assign written_context[0] = buffer_context_q;
  assign written_valid[1]   = new_direct;
  assign written_context[1] = wr_context;

  // Bank ports
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_req[b]   = 1'b0;
      bank_we[b]    = 1'b0;
      bank_addr[b]  = '0;
      bank_wdata[b] = buffer_row_q;
      if (rd_valid && (read_bank == 1'(b))) begin
        bank_req[b]  = 1'b1;
        bank_addr[b] = BankAddrBits'(rd_slot[SlotBits-1:1]);
      end else if (held_write && (buffer_bank == 1'(b))) begin
        bank_req[b]  = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = BankAddrBits'(buffer_slot_q[SlotBits-1:1]);
      end else if (new_direct && (new_bank == 1'(b))) begin
        bank_req[b]   = 1'b1;
        bank_we[b]    = 1'b1;
        bank_addr[b]  = BankAddrBits'(wr_slot[SlotBits-1:1]);
        bank_wdata[b] = wr_row;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    lmg_ram_1p #(
      .Depth(BankDepth),
      .Width(RowBits)
    ) u_ram (
      .clk  (clk),
      .req  (bank_req[b]),
      .we   (bank_we[b]),
      .addr (bank_addr[b]),
      .wdata(bank_wdata[b]),
      .rdata(bank_rdata[b])
    );
  end

  // Select the bank read last cycle
  always_ff @(posedge clk) begin
    if (rd_valid) begin
      read_bank_q <= read_bank;
    end
  end

  assign rd_row = read_bank_q ? bank_rdata[1] : bank_rdata[0];

`ifndef SYNTHESIS
  // A write never waits on a full buffer
  assert property (@(posedge clk) disable iff (!rst_n)
    new_to_buffer |-> (!held_live || held_write))
  else $error("lmg_red_stage_ram: write lost on a full buffer");

  // Reads never take a busy bank
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid |-> !bank_busy[read_bank])
  else $error("lmg_red_stage_ram: read on a busy bank");

  // The slot lies inside the RAM
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> (32'(wr_slot) < Cfg.StagingSlots))
  else $error("lmg_red_stage_ram: write slot out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid |-> (32'(rd_slot) < Cfg.StagingSlots))
  else $error("lmg_red_stage_ram: read slot out of range");
`endif

endmodule
