rtl/lmg_ram_1p.sv
rtl/lmg_ram_macro.sv
syn/models/fakeram7_64x256.sv
syn/models/fakeram7_256x256.sv
syn/models/fakeram7_2048x39.sv
dv/unit/ram_macro/tb_ram_macro.sv
