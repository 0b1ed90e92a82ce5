// CCE-to-REG demapper and LLR fetch

module plw_llr_fetch
  import plw_pkg::*;
#(
  parameter type llr_req_t = plw_llr_req_t,
  parameter type llr_rsp_t = plw_llr_rsp_t,
  parameter int unsigned LLR_READ_LATENCY = 2
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          trial_valid_i,
  input  plw_trial_t    trial_i,
  output logic          trial_ready_o,
  output llr_req_t      llr_req_o,
  input  llr_rsp_t      llr_rsp_i,
  output logic          trial_valid_o,
  output plw_trial_t    trial_o,
  input  logic          trial_ready_i,
  output logic          beat_valid_o,
  output plw_llr_beat_t beat_o,
  input  logic          beat_ready_i,
  output logic          release_valid_o,
  output occ_tag_t      release_tag_o
);
endmodule
