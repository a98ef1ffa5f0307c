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
  input  lmg_rx_flit_t       rx_in,
  output lmg_rx_flit_t       rx_out,
  input  logic [SeqBits-1:0] release_seq,
  input  logic [SeqBits-1:0] top_seq,
  input  logic [SeqBits-1:0] hole_seq,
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

  lmg_sec_rx u_rx (
    .clk        (clk),
    .rst_n      (rst_n),
    .reinit     (link.reinit),
    .rx_in      (rx_in),
    .rx_out     (rx_out),
    .release_seq(release_seq),
    .top_seq    (top_seq),
    .hole_seq   (hole_seq),
    .slot_valid (key_valid[RxBase+:2]),
    .key_change (|commit[RxBase+:2]),
    .round_keys (round_keys[RxBase+:2]),
    .salt       (salt[RxBase+:2]),
    .powers     (powers[RxBase+:2]),
    .tag_error  (tag_error)
  );

`ifndef SYNTHESIS
  // No data flit leaves without a valid transmit key
  assert property (@(posedge clk) disable iff (!rst_n) tx_in.valid && tx_in_ready |-> key_valid[TxBase+
                   32'(tx_slot)])
  else $error("lmg_sec: data flit taken without a valid transmit key");
`endif

endmodule
