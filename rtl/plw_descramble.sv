// PDCCH descrambler

module plw_descramble
  import plw_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          trial_valid_i,
  input  plw_trial_t    trial_i,
  output logic          trial_ready_o,
  input  logic          beat_valid_i,
  input  plw_llr_beat_t beat_i,
  output logic          beat_ready_o,
  output logic          trial_valid_o,
  output plw_trial_t    trial_o,
  input  logic          trial_ready_i,
  output logic          beat_valid_o,
  output plw_llr_beat_t beat_o,
  input  logic          beat_ready_i
);
endmodule
