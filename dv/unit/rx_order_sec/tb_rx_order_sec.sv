// Receive ordering unit testbench with the in-order check

module tb_rx_order_sec;
  tb_rx_order #(
    .Sec(1'b1)
  ) u_tb ();
endmodule
