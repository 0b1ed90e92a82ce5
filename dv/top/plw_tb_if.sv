// Top-level testbench signal bundle

interface plw_tb_if
  import plw_pkg::*;
(
    input logic clk
);
  logic rst_ni;
  logic in_reset;
  plw_apb_req_t apb_req;
  plw_apb_rsp_t apb_rsp;
  plw_llr_req_t llr_req;
  plw_llr_rsp_t llr_rsp;
  plw_axi_req_t axi_req;
  plw_axi_rsp_t axi_rsp;
  plw_pwr_req_t pwr_req;
  plw_pwr_rsp_t pwr_rsp;
  logic irq;
endinterface
