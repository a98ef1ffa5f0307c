`verilator_config
// Keep the port and the reduction engine as classes of their own, so that the C++ of their
// instances is compiled once instead of once per port and tile
no_inline -module "lmg_port"
no_inline -module "lmg_red_engine"
