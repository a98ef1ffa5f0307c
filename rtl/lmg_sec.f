+define+LMG_BUILD_SEC
rtl/lmg_pkg.sv
rtl/lmg_phy_pkg.sv
rtl/lmg_sec_pkg.sv
rtl/lmg_tx_pkg.sv
rtl/lmg_apb_bridge.sv
rtl/lmg_crc.sv
rtl/lmg_deskew.sv
rtl/lmg_fec.sv
rtl/lmg_lsm.sv
rtl/lmg_phy_adapt.sv
rtl/lmg_phy_lock.sv
rtl/lmg_port.sv
rtl/lmg_ram_1p.sv
rtl/lmg_red_alu.sv
rtl/lmg_red_alu_word.sv
rtl/lmg_red_ctx.sv
rtl/lmg_red_ctx_assemble.sv
rtl/lmg_red_ctx_checksum.sv
rtl/lmg_red_ctx_table.sv
rtl/lmg_red_engine.sv
rtl/lmg_red_fpadd.sv
rtl/lmg_red_gate.sv
rtl/lmg_red_lane.sv
rtl/lmg_red_out.sv
rtl/lmg_red_regs.sv
rtl/lmg_red_stage.sv
rtl/lmg_red_stage_ram.sv
rtl/lmg_regs.sv
rtl/lmg_replay.sv
rtl/lmg_replay_nak_queue.sv
rtl/lmg_reset_sync.sv
rtl/lmg_residue3.sv
rtl/lmg_rx_buffer.sv
rtl/lmg_rx_deliver.sv
rtl/lmg_rx_order.sv
rtl/lmg_rx_reorder.sv
rtl/lmg_rx_unpack.sv
rtl/lmg_sec.sv
rtl/lmg_sec_aes_pipe.sv
rtl/lmg_sec_aes_round.sv
rtl/lmg_sec_ghash.sv
rtl/lmg_sec_ghash_mul.sv
rtl/lmg_sec_keys.sv
rtl/lmg_sec_keystream.sv
rtl/lmg_sec_regs.sv
rtl/lmg_sec_rx.sv
rtl/lmg_sec_rx_hash.sv
rtl/lmg_sec_sbox.sv
rtl/lmg_sec_tx.sv
rtl/lmg_sync.sv
rtl/lmg_tile.sv
rtl/lmg_tx_arbiter.sv
rtl/lmg_tx_credit.sv
rtl/lmg_tx_gearbox.sv
rtl/lmg_tx_ingress.sv
rtl/lmg_tx_pack.sv
rtl/lmg_tx_queue.sv
rtl/lmg_tx_result.sv
