rtl/lmg_pkg.sv
rtl/lmg_sec_pkg.sv
rtl/lmg_sync.sv
rtl/lmg_reset_sync.sv
rtl/lmg_apb_bridge.sv
rtl/lmg_regs.sv
rtl/lmg_red_regs.sv
rtl/lmg_sec_regs.sv
dv/unit/regs/tb_regs.sv
