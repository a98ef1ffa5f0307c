rtl/lmg_pkg.sv
rtl/lmg_crc.sv
dv/unit/crc/tb_crc.sv
