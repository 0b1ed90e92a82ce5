// Candidate generator

module plw_cand_gen
  import plw_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             queue_valid_i,
  input  plw_queue_entry_t queue_entry_i,
  output logic             queue_ready_o,
  input  plw_cfg_t         cfg_i,
  input  epoch_t           epoch_i,
  output logic             cand_valid_o,
  output plw_cand_t        cand_o,
  input  logic             cand_ready_i,
  output logic             occ_valid_o,
  output plw_occ_info_t    occ_o,
  input  logic             occ_ready_i
);
endmodule
