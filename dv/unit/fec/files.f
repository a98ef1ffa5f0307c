rtl/lmg_pkg.sv
rtl/lmg_fec.sv
dv/unit/fec/tb_fec.sv
