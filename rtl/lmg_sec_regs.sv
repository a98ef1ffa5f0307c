// Security register window

module lmg_sec_regs
  import lmg_pkg::*;
  import lmg_sec_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  lmg_reg_req_t                          reg_req,
  output lmg_reg_rsp_t                          reg_rsp,
  input  logic                                  reinit,
  input  logic [NumKeySlots-1:0]                key_valid,
  input  logic [NumKeySlots-1:0]                key_pending,
  input  logic                                  key_busy,
  input  logic                                  key_loaded,
  input  logic [1:0]                            tx_free,
  input  logic [NumKeySlots-1:0]                load_allowed,
  input  logic                                  tag_error,
  output logic                                  tx_slot,
  output logic [NumKeySlots-1:0]                commit,
  output logic [NumKeySlots-1:0][KeyBits-1:0]   key,
  output logic [NumKeySlots-1:0][SaltBits-1:0]  salt,
  output logic                                  irq
);

  // Offsets
  localparam logic [13:0] AddrCtrl = 14'h000;
  localparam logic [13:0] AddrStatus = 14'h004;
  localparam logic [13:0] AddrTagErrors = 14'h008;
  localparam logic [13:0] AddrIrqStatus = 14'h00C;
  localparam logic [13:0] AddrIrqEnable = 14'h010;
  localparam logic [13:0] AddrCounterClear = 14'h014;
  localparam logic [13:0] AddrSlotBase = 14'h100;
  localparam int unsigned SlotStride = 'h40;
  localparam int unsigned SaltOffset = 'h20;
  localparam int unsigned LoadOffset = 'h24;
  localparam int unsigned IrqBits = 3;

  logic                          tx_slot_q;
  logic [31:0]                   tag_errors_q;
  logic [IrqBits-1:0]            irq_status_q;
  logic [IrqBits-1:0]            irq_enable_q;
  logic [IrqBits-1:0]            irq_set;
  logic [NumKeySlots-1:0][KeyWords-1:0][31:0] key_q;
  logic [NumKeySlots-1:0][SaltBits-1:0] salt_q;
  logic [NumKeySlots-1:0]        commit_q;
  lmg_reg_rsp_t                  rsp_q;
  logic                          in_slots;
  logic [1:0]                    slot_index;
  logic [5:0]                    slot_offset;
  logic                          write;
  logic                          mapped;
  logic                          refused;
  logic [31:0]                   rdata;
  logic [31:0]                   write_mask;

  // Decode
  assign write       = reg_req.valid && reg_req.write;
  assign in_slots    = reg_req.addr >= AddrSlotBase
                    && reg_req.addr < AddrSlotBase + 14'(NumKeySlots * SlotStride);
  assign slot_index  = reg_req.addr[7:6];
  assign slot_offset = reg_req.addr[5:0];

  // Expand byte strobes
  assign write_mask = strobe_mask(reg_req.strb);

  always_comb begin
    mapped = 1'b1;
    rdata  = '0;
    if (in_slots) begin
      if (slot_offset == 6'(SaltOffset)) begin
        rdata = salt_q[slot_index];
      end else if (slot_offset == 6'(LoadOffset)) begin
        rdata = {30'b0, key_pending[slot_index], key_valid[slot_index]};
      end else if (slot_offset >= 6'(SaltOffset)) begin
        mapped = 1'b0;
      end
    end else begin
      case (reg_req.addr)
        AddrCtrl:         rdata = {31'b0, tx_slot_q};
        AddrStatus:       rdata = {23'b0, key_busy, 2'b0, tx_free, key_valid};
        AddrTagErrors:    rdata = tag_errors_q;
        AddrIrqStatus:    rdata = 32'(irq_status_q);
        AddrIrqEnable:    rdata = 32'(irq_enable_q);
        AddrCounterClear: rdata = '0;
        default:          mapped = 1'b0;
      endcase
    end
  end

  // Refuse a load of a slot that a flit still needs
  assign refused = write && in_slots && slot_offset == 6'(LoadOffset) && reg_req.strb[0]
                && reg_req.wdata[0] && !load_allowed[slot_index];

  assign irq_set = {reinit, key_loaded, tag_error};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_slot_q    <= 1'b0;
      tag_errors_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      key_q        <= '0;
      salt_q       <= '0;
      commit_q     <= '0;
      rsp_q        <= '0;
    end else begin
      commit_q     <= '0;
      rsp_q        <= '0;
      irq_status_q <= irq_status_q | irq_set;
      if (tag_error && tag_errors_q != '1) tag_errors_q <= tag_errors_q + 1'b1;

      // Register access
      if (reg_req.valid) begin
        rsp_q <= '{valid: 1'b1, error: !mapped || refused, rdata: mapped ? rdata : '0};
      end
      if (write && mapped) begin
        if (in_slots) begin
          if (slot_offset < 6'(SaltOffset)) begin
            key_q[slot_index][slot_offset[4:2]] <=
                (key_q[slot_index][slot_offset[4:2]] & ~write_mask) | (reg_req.wdata & write_mask);
          end else if (slot_offset == 6'(SaltOffset)) begin
            salt_q[slot_index] <= (salt_q[slot_index] & ~write_mask) | (reg_req.wdata & write_mask);
          end else if (slot_offset == 6'(LoadOffset)) begin
            commit_q[slot_index] <= reg_req.strb[0] && reg_req.wdata[0] && !refused;
          end
        end else if (reg_req.strb[0]) begin
          case (reg_req.addr)
            AddrCtrl:         tx_slot_q <= reg_req.wdata[0];
            AddrIrqStatus:    irq_status_q <= (irq_status_q & ~reg_req.wdata[IrqBits-1:0]) | irq_set;
            AddrIrqEnable:    irq_enable_q <= reg_req.wdata[IrqBits-1:0];
            AddrCounterClear: if (reg_req.wdata[0]) tag_errors_q <= '0;
            default:          ;
          endcase
        end
      end

      // Drop staged key material on re-initialization
      if (reinit) begin
        key_q    <= '0;
        salt_q   <= '0;
        commit_q <= '0;
      end
    end
  end

  // Key words are big-endian, byte 4i of the key in bits 31:24 of word i
  always_comb begin
    for (int s = 0; s < NumKeySlots; s++) begin
      for (int w = 0; w < KeyWords; w++) begin
        for (int b = 0; b < 4; b++) key[s][8*(4*w+b)+:8] = key_q[s][w][8*(3-b)+:8];
      end
    end
  end

  assign salt    = salt_q;
  assign commit  = commit_q;
  assign tx_slot = tx_slot_q;
  assign reg_rsp = rsp_q;
  assign irq     = |(irq_status_q & irq_enable_q);

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) commit_q != '0 |-> $past(write && !refused))
  else $error("lmg_sec_regs: refused load committed");
  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid |=> reg_rsp.valid)
  else $error("lmg_sec_regs: request without a response");
`endif

endmodule
