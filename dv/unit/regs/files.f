rtl/lmg_pkg.sv
rtl/lmg_sync.sv
rtl/lmg_apb_bridge.sv
rtl/lmg_regs.sv
dv/unit/regs/tb_regs.sv
