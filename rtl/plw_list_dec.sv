// Fast-SSCL list decoder

module plw_list_dec
  import plw_pkg::*;
#(
  parameter int unsigned LIST_MAX = plw_pkg::LIST_SIZE_MAX
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic          [1:0]           ctx_valid_i,
  input  plw_ctx_info_t [1:0]           ctx_info_i,
  output logic          [1:0]           ctx_release_o,
  output logic                          ctx_llr_rd_en_o,
  output logic                          ctx_llr_rd_sel_o,
  output logic          [CTX_ROW_WIDTH-1:0] ctx_llr_rd_addr_o,
  input  llr_t          [LLRS_PER_BEAT-1:0] ctx_llr_rd_data_i,
  output logic                          ctx_pi_rd_en_o,
  output logic                          ctx_pi_rd_sel_o,
  output logic          [7:0]           ctx_pi_rd_addr_o,
  input  logic          [7:0]           ctx_pi_rd_data_i,
  input  logic                          abort_valid_i,
  input  occ_tag_t                      abort_tag_i,
  output logic                          outcome_valid_o,
  output plw_outcome_t                  outcome_o,
  input  logic                          outcome_ready_i,
  output logic                          busy_o
);
endmodule
