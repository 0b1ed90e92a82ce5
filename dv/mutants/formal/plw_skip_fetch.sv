// Skip controller and LLR fetch pair

module plw_skip_fetch
  import plw_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                cand_valid_i,
  input  plw_cand_t           cand_i,
  output logic                cand_ready_o,
  input  logic                occ_valid_i,
  input  plw_occ_info_t       occ_i,
  output logic                occ_ready_o,
  input  logic                outcome_valid_i,
  input  plw_outcome_t        outcome_i,
  output logic                outcome_ready_o,
  output logic                item_valid_o,
  output plw_item_t           item_o,
  input  logic                item_ready_i,
  input  logic          [2:0] wake_free_i,
  input  logic                abort_valid_i,
  input  occ_tag_t            abort_tag_i,
  output logic                dec_abort_valid_o,
  output logic [NUM_OCC_BANKS-1:0] dec_aborted_o,
  output logic                trial_done_o,
  output logic                trial_hit_o,
  output plw_llr_req_t        llr_req_o,
  input  plw_llr_rsp_t        llr_rsp_i,
  output logic                trial_valid_o,
  output plw_trial_t          trial_o,
  input  logic                trial_ready_i,
  output logic                beat_valid_o,
  output plw_llr_beat_t       beat_o,
  input  logic                beat_ready_i,
  output logic                release_valid_o,
  output occ_tag_t            release_tag_o
);

  // Trial handshake between the two units, as in the top level
  logic       fetch_trial_valid;
  plw_trial_t fetch_trial;
  logic       fetch_trial_ready;

  plw_skip_ctrl u_skip_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cand_valid_i     (cand_valid_i),
    .cand_i           (cand_i),
    .cand_ready_o     (cand_ready_o),
    .occ_valid_i      (occ_valid_i),
    .occ_i            (occ_i),
    .occ_ready_o      (occ_ready_o),
    .trial_valid_o    (fetch_trial_valid),
    .trial_o          (fetch_trial),
    .trial_ready_i    (fetch_trial_ready),
    .outcome_valid_i  (outcome_valid_i),
    .outcome_i        (outcome_i),
    .outcome_ready_o  (outcome_ready_o),
    .item_valid_o     (item_valid_o),
    .item_o           (item_o),
    .item_ready_i     (item_ready_i),
    .wake_free_i      (wake_free_i),
    .abort_valid_i    (abort_valid_i),
    .abort_tag_i      (abort_tag_i),
    .dec_abort_valid_o(dec_abort_valid_o),
    .dec_aborted_o    (dec_aborted_o),
    .trial_done_o     (trial_done_o),
    .trial_hit_o      (trial_hit_o)
  );

  plw_llr_fetch u_llr_fetch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .trial_valid_i  (fetch_trial_valid),
    .trial_i        (fetch_trial),
    .trial_ready_o  (fetch_trial_ready),
    .llr_req_o      (llr_req_o),
    .llr_rsp_i      (llr_rsp_i),
    .trial_valid_o  (trial_valid_o),
    .trial_o        (trial_o),
    .trial_ready_i  (trial_ready_i),
    .beat_valid_o   (beat_valid_o),
    .beat_o         (beat_o),
    .beat_ready_i   (beat_ready_i),
    .release_valid_o(release_valid_o),
    .release_tag_o  (release_tag_o)
  );

endmodule
