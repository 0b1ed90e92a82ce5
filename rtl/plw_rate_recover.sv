// Polar rate recovery and code construction

module plw_rate_recover
  import plw_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          trial_valid_i,
  input  plw_trial_t                    trial_i,
  output logic                          trial_ready_o,
  input  logic                          beat_valid_i,
  input  plw_llr_beat_t                 beat_i,
  output logic                          beat_ready_o,
  output logic          [1:0]           ctx_valid_o,
  output plw_ctx_info_t [1:0]           ctx_info_o,
  input  logic          [1:0]           ctx_release_i,
  input  logic                          ctx_llr_rd_en_i,
  input  logic                          ctx_llr_rd_sel_i,
  input  logic          [CTX_ROW_WIDTH-1:0] ctx_llr_rd_addr_i,
  output llr_t          [LLRS_PER_BEAT-1:0] ctx_llr_rd_data_o,
  input  logic                          ctx_pi_rd_en_i,
  input  logic                          ctx_pi_rd_sel_i,
  input  logic          [7:0]           ctx_pi_rd_addr_i,
  output logic          [7:0]           ctx_pi_rd_data_o
);
endmodule
