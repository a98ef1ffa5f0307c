// Unrolled AES-256 pipeline, one round per stage

module lmg_sec_aes_pipe
  import lmg_sec_pkg::*;
(
  input  logic                            clk,
  input  logic                            enable,
  input  logic                            in_slot,
  input  lmg_sec_block_t                  in_block,
  input  lmg_sec_round_keys_t [1:0]       round_keys,
  output lmg_sec_block_t                  out_block
);

  lmg_sec_block_t [AesRounds-1:0] state_q;
  // The slot of the last stage has no round left to select a key for
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [AesRounds-1:0] slot_q;
  /* verilator lint_on UNUSEDSIGNAL */
  lmg_sec_block_t [AesRounds-1:0] round_in;
  lmg_sec_block_t [AesRounds-1:0] round_out;
  logic           [AesRounds-1:0] round_slot;

  // Whiten the input with round key 0 ahead of round 1
  assign round_in[0]   = in_block ^ round_keys[in_slot][0];
  assign round_slot[0] = in_slot;
  for (genvar s = 1; s < AesRounds; s++) begin : g_link
    assign round_in[s]   = state_q[s-1];
    assign round_slot[s] = slot_q[s-1];
  end

  for (genvar s = 0; s < AesRounds; s++) begin : g_round
    lmg_sec_aes_round u_round (
      .state_in (round_in[s]),
      .round_key(round_keys[round_slot[s]][s+1]),
      .last     (1'(s == AesRounds - 1)),
      .state_out(round_out[s])
    );
  end

  // Advance every stage together; data only, so no reset
  always_ff @(posedge clk) begin
    if (enable) begin
      state_q <= round_out;
      slot_q  <= round_slot;
    end
  end

  assign out_block = state_q[AesRounds-1];

endmodule
