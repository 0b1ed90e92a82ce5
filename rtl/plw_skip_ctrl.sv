// History and skip controller

module plw_skip_ctrl
  import plw_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          cand_valid_i,
  input  plw_cand_t     cand_i,
  output logic          cand_ready_o,
  input  logic          occ_valid_i,
  input  plw_occ_info_t occ_i,
  output logic          occ_ready_o,
  output logic          trial_valid_o,
  output plw_trial_t    trial_o,
  input  logic          trial_ready_i,
  input  logic          outcome_valid_i,
  input  plw_outcome_t  outcome_i,
  output logic          outcome_ready_o,
  output logic          item_valid_o,
  output plw_item_t     item_o,
  input  logic          item_ready_i,
  input  logic [2:0]    wake_free_i,
  input  logic          abort_valid_i,
  input  occ_tag_t      abort_tag_i,
  output logic          dec_abort_valid_o,
  output occ_tag_t      dec_abort_tag_o,
  output logic          trial_done_o,
  output logic          trial_hit_o
);
endmodule
