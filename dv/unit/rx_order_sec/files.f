rtl/lmg_pkg.sv
rtl/lmg_ram_1p.sv
rtl/lmg_rx_reorder.sv
rtl/lmg_rx_unpack.sv
rtl/lmg_rx_buffer.sv
rtl/lmg_rx_deliver.sv
rtl/lmg_rx_order.sv
dv/unit/rx_order/tb_rx_order.sv
dv/unit/rx_order_sec/tb_rx_order_sec.sv
