rtl/lmg_pkg.sv
rtl/lmg_phy_pkg.sv
rtl/lmg_phy_lock.sv
rtl/lmg_deskew.sv
rtl/lmg_phy_adapt.sv
rtl/lmg_lsm.sv
dv/unit/phy_adapt/tb_phy_adapt.sv
