rtl/lmg_pkg.sv
rtl/lmg_ram_1p.sv
rtl/lmg_replay_nak_queue.sv
rtl/lmg_replay.sv
dv/unit/replay/tb_replay.sv
