// Lamongan-LL APB4 testbench interface

`timescale 1ps / 1ps

interface lmg_apb_if (
  input logic pclk
);
  lmg_pkg::lmg_apb_req_t req;
  lmg_pkg::lmg_apb_rsp_t rsp;
endinterface
