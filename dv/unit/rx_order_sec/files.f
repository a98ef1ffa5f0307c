-f dv/unit/rx_order/files.f
dv/unit/rx_order_sec/tb_rx_order_sec.sv
