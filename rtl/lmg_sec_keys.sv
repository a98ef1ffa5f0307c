// Key expansion and powers of H at key load

module lmg_sec_keys
  import lmg_pkg::*;
  import lmg_sec_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic                                   reinit,
  input  logic                [NumKeySlots-1:0]  commit,
  input  logic                [NumKeySlots-1:0][KeyBits-1:0] key_in,
  input  logic                [NumKeySlots-1:0][SaltBits-1:0] salt_in,
  output logic                [NumKeySlots-1:0]  valid,
  output logic                [NumKeySlots-1:0]  pending,
  output logic                                   busy,
  output logic                                   loaded,
  output lmg_sec_round_keys_t [NumKeySlots-1:0]  round_keys,
  output lmg_sec_powers_t     [NumKeySlots-1:0]  powers,
  output logic                [NumKeySlots-1:0][SaltBits-1:0] salt
);

  localparam int unsigned IndexBits = $clog2(NumKeySlots);
  localparam int unsigned RoundBits = $clog2(AesRounds + 1);
  localparam int unsigned PowerBits = $clog2(HashBlocks);

  typedef enum logic [1:0] {
    EngineIdle,
    EngineExpand,
    EngineHash,
    EnginePower
  } engine_e;

  engine_e                      state_q;
  logic [NumKeySlots-1:0]       pending_q;
  logic [NumKeySlots-1:0]       valid_q;
  logic [IndexBits-1:0]         index_q;
  logic [IndexBits-1:0]         next_index;
  logic [RoundBits-1:0]         round_q;
  logic [PowerBits-1:0]         power_q;
  logic                         multiply_q;
  logic [KeyBits-1:0]           recent_q;
  logic [7:0]                   rcon_q;
  lmg_sec_block_t               next_round_key;
  lmg_sec_block_t               hash_q;
  lmg_sec_block_t               hash_next;
  lmg_sec_block_t               h_q;
  lmg_sec_block_t               power_prev_q;
  lmg_sec_block_t               product;
  logic [31:0]                  last_word;
  logic [31:0]                  sub_in;
  logic [31:0]                  sub_out;
  logic [3:0][31:0]             new_words;
  lmg_sec_round_keys_t [NumKeySlots-1:0] round_keys_q;
  lmg_sec_powers_t     [NumKeySlots-1:0] powers_q;
  logic [NumKeySlots-1:0][SaltBits-1:0] salt_q;

  // Pick the lowest pending slot
  always_comb begin
    next_index = '0;
    for (int i = NumKeySlots - 1; i >= 0; i--) begin
      if (pending_q[i]) next_index = IndexBits'(i);
    end
  end

  // Next four key words; even rounds rotate and add the round constant
  assign last_word = recent_q[KeyBits-1-:32];
  assign sub_in    = round_q[0] ? last_word : {last_word[7:0], last_word[31:8]};

  for (genvar b = 0; b < 4; b++) begin : g_sub
    lmg_sec_sbox u_sbox (
      .in_byte (sub_in[8*b+:8]),
      .out_byte(sub_out[8*b+:8])
    );
  end

  always_comb begin
    logic [31:0] word;
    word = sub_out ^ (round_q[0] ? 32'h0 : {24'h0, rcon_q});
    for (int k = 0; k < 4; k++) begin
      word = recent_q[32*k+:32] ^ word;
      new_words[k] = word;
    end
    next_round_key = new_words;
  end

  // Encrypt the zero block one round per cycle for H
  lmg_sec_aes_round u_round (
    .state_in (hash_q),
    .round_key(round_keys_q[index_q][round_q]),
    .last     (round_q == RoundBits'(AesRounds)),
    .state_out(hash_next)
  );

  // Multiply up the powers of H
  lmg_sec_ghash_mul u_mul (
    .clk    (clk),
    .enable (state_q == EnginePower && !multiply_q),
    .a      (power_prev_q),
    .b      (h_q),
    .product(product)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= EngineIdle;
      pending_q    <= '0;
      valid_q      <= '0;
      index_q      <= '0;
      round_q      <= '0;
      power_q      <= '0;
      multiply_q   <= 1'b0;
      rcon_q       <= '0;
      recent_q     <= '0;
      hash_q       <= '0;
      h_q          <= '0;
      power_prev_q <= '0;
      round_keys_q <= '0;
      powers_q     <= '0;
      salt_q       <= '0;
      loaded       <= 1'b0;
    end else if (reinit) begin
      state_q      <= EngineIdle;
      pending_q    <= '0;
      valid_q      <= '0;
      round_keys_q <= '0;
      powers_q     <= '0;
      salt_q       <= '0;
      loaded       <= 1'b0;
    end else begin
      loaded    <= 1'b0;
      pending_q <= pending_q | commit;
      valid_q   <= valid_q & ~commit;
      case (state_q)
        EngineIdle: begin
          if (pending_q != '0) begin
            pending_q[next_index]       <= commit[next_index];
            valid_q[next_index]         <= 1'b0;
            index_q                     <= next_index;
            round_keys_q[next_index][0] <= key_in[next_index][AesBits-1:0];
            round_keys_q[next_index][1] <= key_in[next_index][KeyBits-1:AesBits];
            salt_q[next_index]          <= salt_in[next_index];
            recent_q                    <= key_in[next_index];
            round_q                     <= RoundBits'(2);
            rcon_q                      <= 8'h01;
            state_q                     <= EngineExpand;
          end
        end
        EngineExpand: begin
          round_keys_q[index_q][round_q] <= next_round_key;
          recent_q                       <= {next_round_key, recent_q[KeyBits-1:AesBits]};
          if (!round_q[0]) rcon_q <= gf8_mul(rcon_q, 8'h02);
          if (round_q == RoundBits'(AesRounds)) begin
            round_q <= RoundBits'(1);
            hash_q  <= round_keys_q[index_q][0];
            state_q <= EngineHash;
          end else begin
            round_q <= round_q + 1'b1;
          end
        end
        EngineHash: begin
          hash_q <= hash_next;
          if (round_q == RoundBits'(AesRounds)) begin
            h_q                    <= gf_order(hash_next);
            power_prev_q           <= gf_order(hash_next);
            powers_q[index_q][0]   <= gf_order(hash_next);
            power_q                <= PowerBits'(1);
            multiply_q             <= 1'b0;
            state_q                <= EnginePower;
          end else begin
            round_q <= round_q + 1'b1;
          end
        end
        EnginePower: begin
          multiply_q <= !multiply_q;
          if (multiply_q) begin
            powers_q[index_q][power_q] <= product;
            power_prev_q               <= product;
            power_q                    <= power_q + 1'b1;
            if (power_q == PowerBits'(HashBlocks - 1)) begin
              if (!commit[index_q] && !pending_q[index_q]) valid_q[index_q] <= 1'b1;
              loaded  <= 1'b1;
              state_q <= EngineIdle;
            end
          end
        end
        default: state_q <= EngineIdle;
      endcase
    end
  end

  assign valid      = valid_q;
  assign pending    = pending_q | ((state_q != EngineIdle) ? (NumKeySlots'(1) << index_q) : '0);
  assign busy       = state_q != EngineIdle;
  assign round_keys = round_keys_q;
  assign powers     = powers_q;
  assign salt       = salt_q;

`ifndef SYNTHESIS
  // A slot is never valid while its expansion runs
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !valid_q[index_q])
  else $error("lmg_sec_keys: slot %0d valid during its expansion", index_q);
`endif

endmodule
