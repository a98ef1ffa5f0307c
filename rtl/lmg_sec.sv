// Per-port AES-256-GCM

module lmg_sec
  import lmg_pkg::*;
  import lmg_sec_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  // Only the re-initialization bit of the link control is used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  lmg_link_ctl_t      link,
  /* verilator lint_on UNUSEDSIGNAL */
  input  lmg_tx_flit_t       tx_in,
  output logic               tx_in_ready,
  output lmg_tx_flit_t       tx_out,
  input  logic               tx_out_ready,
  input  lmg_half_t          rx_half,
  input  lmg_rx_flit_t       rx_in,
  output lmg_rx_flit_t       rx_out,
  input  logic               stage_valid,
  input  lmg_body_t          stage_body,
  output logic [1:0]         stage_ready,
  output logic               verdict_pass,
  output logic               plain_valid,
  output lmg_body_t          plain_body,
  input  logic               next_valid,
  input  logic               next_slot,
  output logic [WindowBits-1:0] peek_seq,
  input  logic               peek_held,
  input  logic               peek_slot,
  input  logic [1:0]         held_slots,
  input  logic [SeqBits-1:0] release_seq,
  input  lmg_reg_req_t       reg_req,
  output lmg_reg_rsp_t       reg_rsp,
  output logic               irq,
  output logic               tag_error
);

  // Key slot index: 2 * direction + slot, transmit is direction 0
  localparam int unsigned TxBase = 0;
  localparam int unsigned RxBase = 2;

  logic                                          tx_slot;
  logic                [NumKeySlots-1:0]         commit;
  logic                [NumKeySlots-1:0][KeyBits-1:0] key;
  logic                [NumKeySlots-1:0][SaltBits-1:0] salt_stage;
  logic                [NumKeySlots-1:0]         key_valid;
  logic                [NumKeySlots-1:0]         key_pending;
  logic                                          key_busy;
  logic                                          key_loaded;
  lmg_sec_round_keys_t [NumKeySlots-1:0]         round_keys;
  lmg_sec_powers_t     [NumKeySlots-1:0]         powers;
  logic                [NumKeySlots-1:0][SaltBits-1:0] salt;
  logic                [1:0]                     tx_free;
  // Only the ACK fields of the received header are used here
  /* verilator lint_off UNUSEDSIGNAL */
  lmg_header_t                                   rx_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          ack_valid;
  logic                [ExtSeqBits-1:0]          release_ext;
  logic                                          reject;
  logic                                          check_fail;
  logic                [1:0]                     hash_busy;
  logic                [1:0]                     order_busy;
  logic                [NumKeySlots-1:0]         load_allowed;
  logic                [1:0]                     tag_pending_q;

  lmg_sec_regs u_regs (
    .clk        (clk),
    .rst_n      (rst_n),
    .reg_req    (reg_req),
    .reg_rsp    (reg_rsp),
    .reinit     (link.reinit),
    .key_valid  (key_valid),
    .key_pending(key_pending),
    .key_busy   (key_busy),
    .key_loaded (key_loaded),
    .tx_free    (tx_free),
    .load_allowed(load_allowed),
    .tag_error  (tag_error),
    .tx_slot    (tx_slot),
    .commit     (commit),
    .key        (key),
    .salt       (salt_stage),
    .irq        (irq)
  );

  lmg_sec_keys u_keys (
    .clk       (clk),
    .rst_n     (rst_n),
    .reinit    (link.reinit),
    .commit    (commit),
    .key_in    (key),
    .salt_in   (salt_stage),
    .valid     (key_valid),
    .pending   (key_pending),
    .busy      (key_busy),
    .loaded    (key_loaded),
    .round_keys(round_keys),
    .powers    (powers),
    .salt      (salt)
  );

  // Cumulative ACKs from the peer free transmit key slots
  assign rx_header = flit_header(rx_in.data);
  assign ack_valid = rx_in.valid && rx_in.good && rx_header.ack_type == AckAck;

  lmg_sec_tx u_tx (
    .clk         (clk),
    .rst_n       (rst_n),
    .reinit      (link.reinit),
    .tx_in       (tx_in),
    .tx_in_ready (tx_in_ready),
    .tx_out      (tx_out),
    .tx_out_ready(tx_out_ready),
    .tx_slot     (tx_slot),
    .slot_valid  (key_valid[TxBase+:2]),
    .key_change  (|commit[TxBase+:2]),
    .round_keys  (round_keys[TxBase+:2]),
    .salt        (salt[TxBase+:2]),
    .powers      (powers[TxBase+:2]),
    .ack_valid   (ack_valid),
    .ack_seq     (rx_header.ack_seq),
    .slot_free   (tx_free)
  );

  // Hash each received flit beside the CRC check
  lmg_sec_rx_hash u_rx_hash (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_half    (rx_half),
    .flit_in    (rx_in),
    .flit_out   (rx_out),
    .release_ext(release_ext),
    .slot_valid (key_valid[RxBase+:2]),
    .powers     (powers[RxBase+:2]),
    .reject     (reject),
    .busy_slots (hash_busy)
  );

  // Decrypt and check the tag at the in-order point
  lmg_sec_rx u_rx (
    .clk          (clk),
    .rst_n        (rst_n),
    .reinit       (link.reinit),
    .key_change   (|commit[RxBase+:2]),
    .slot_valid   (key_valid[RxBase+:2]),
    .round_keys   (round_keys[RxBase+:2]),
    .salt         (salt[RxBase+:2]),
    .in_valid     (stage_valid),
    .in_body      (stage_body),
    .in_ready     (stage_ready),
    .verdict_pass (verdict_pass),
    .out_valid    (plain_valid),
    .out_body     (plain_body),
    .next_valid   (next_valid),
    .next_slot    (next_slot),
    .peek_seq     (peek_seq),
    .peek_held    (peek_held),
    .peek_slot    (peek_slot),
    .arrival_valid(rx_out.valid && rx_out.good && flit_header(rx_out.data).data),
    .arrival_slot (flit_header(rx_out.data).key_slot),
    .release_seq  (release_seq),
    .release_ext  (release_ext),
    .busy_slots   (order_busy),
    .tag_error    (check_fail)
  );

  // A transmit slot loads only while free and not selected with a valid key, so the first key
  // can go into the selected slot; a receive slot only while no flit under it is hashed, held,
  // under check or the last one released
  assign load_allowed[TxBase+0] = !(tx_slot == 1'b0 && key_valid[TxBase+0]) && tx_free[0];
  assign load_allowed[TxBase+1] = !(tx_slot == 1'b1 && key_valid[TxBase+1]) && tx_free[1];
  assign load_allowed[RxBase+0] = !(hash_busy[0] || held_slots[0] || order_busy[0]);
  assign load_allowed[RxBase+1] = !(hash_busy[1] || held_slots[1] || order_busy[1]);

  // Count a rejected arrival and a failed check in the same cycle as two tag errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_pending_q <= '0;
    end else begin
      tag_pending_q <= tag_pending_q + 2'(reject) + 2'(check_fail) - 2'(tag_pending_q != '0);
    end
  end

  assign tag_error = tag_pending_q != '0;

`ifndef SYNTHESIS
  // No data flit leaves without a valid transmit key
  assert property (@(posedge clk) disable iff (!rst_n) tx_in.valid && tx_in_ready |-> key_valid[TxBase+
                   32'(tx_slot)])
  else $error("lmg_sec: data flit taken without a valid transmit key");
  assert property (@(posedge clk) disable iff (!rst_n) tag_pending_q != 2'd3)
  else $error("lmg_sec: tag error pulses pile up");
`endif

endmodule
