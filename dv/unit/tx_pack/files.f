rtl/lmg_pkg.sv
rtl/lmg_tx_pkg.sv
rtl/lmg_tx_queue.sv
rtl/lmg_tx_ingress.sv
rtl/lmg_tx_result.sv
rtl/lmg_tx_credit.sv
rtl/lmg_tx_arbiter.sv
rtl/lmg_tx_gearbox.sv
rtl/lmg_tx_pack.sv
dv/unit/tx_pack/tb_tx_pack.sv
