--hierarchical dv/lmg_hier.vlt -LDFLAGS Vlmg_sec_aes_pipe/liblmg_sec_aes_pipe.a
rtl/lmg_pkg.sv
rtl/lmg_sec_pkg.sv
rtl/lmg_sec_sbox.sv
rtl/lmg_sec_aes_round.sv
rtl/lmg_sec_aes_pipe.sv
rtl/lmg_sec_ghash_mul.sv
rtl/lmg_sec_ghash.sv
rtl/lmg_sec_keystream.sv
rtl/lmg_sec_keys.sv
rtl/lmg_sec_regs.sv
rtl/lmg_sec_tx.sv
rtl/lmg_sec_rx.sv
rtl/lmg_sec_rx_hash.sv
rtl/lmg_ram_1p.sv
rtl/lmg_rx_reorder.sv
rtl/lmg_sec.sv
dv/unit/sec/tb_sec.sv
