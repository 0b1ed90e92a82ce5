// DCI field extractor and format 2_6 reporter

module plw_dci_extract
  import plw_pkg::*;
#(
  parameter type pwr_req_t = plw_pwr_req_t,
  parameter type pwr_rsp_t = plw_pwr_rsp_t
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        item_valid_i,
  input  plw_item_t   item_i,
  output logic        item_ready_o,
  output logic        rec_valid_o,
  output plw_record_t rec_o,
  input  logic        rec_ready_i,
  output pwr_req_t    pwr_req_o,
  input  pwr_rsp_t    pwr_rsp_i,
  output logic [2:0]  wake_free_o,
  output logic        wake_decision_o
);
endmodule
