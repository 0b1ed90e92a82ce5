// Decoder core

module plw_dec_core
  import plw_pkg::*;
#(
  parameter int unsigned LIST_MAX        = plw_pkg::LIST_SIZE_MAX,
  parameter int unsigned CRC_QUEUE_DEPTH = 4
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic                                    ctx_valid_i,
  input  plw_ctx_info_t                           ctx_info_i,
  output logic                                    ctx_release_o,
  output logic                                    ctx_llr_rd_en_o,
  output logic                [CTX_ROW_WIDTH-1:0] ctx_llr_rd_addr_o,
  input  llr_t                [LLRS_PER_BEAT-1:0] ctx_llr_rd_data_i,
  output logic                                    ctx_pi_rd_en_o,
  output logic                [              7:0] ctx_pi_rd_addr_o,
  input  logic                [              7:0] ctx_pi_rd_data_i,
  input  logic                [NUM_OCC_BANKS-1:0] aborted_i,
  output logic                                    outcome_valid_o,
  output plw_outcome_t                            outcome_o,
  input  logic                                    outcome_ready_i,
  output logic                                    busy_o
);

  localparam int unsigned SORT_CANDIDATES = 2 * LIST_MAX;

  // Decoder to sorter
  logic                                           sort_valid;
  logic                     [SORT_CANDIDATES-1:0] sort_cand_valid;
  pm_t                      [SORT_CANDIDATES-1:0] sort_metric;
  plw_dec_pkg::path_count_t                       sort_keep;
  logic                                           sort_out_valid;
  logic                     [       LIST_MAX-1:0] sort_survivor_valid;
  plw_dec_pkg::cand_t       [       LIST_MAX-1:0] sort_survivor;
  pm_t                      [       LIST_MAX-1:0] sort_survivor_metric;

  // Decoder to CRC check
  logic                                           crc_start;
  logic                                           crc_clear;
  payload_len_t                                   crc_payload_size;
  plw_dec_pkg::bit_idx_t                          crc_k;
  rnti_mask_t                                     crc_rnti_mask;
  rnti_t                    [      NUM_RNTIS-1:0] crc_rnti_value;
  logic                                           crc_pi_rd_en;
  logic                     [                7:0] crc_pi_rd_addr;
  logic                     [                7:0] crc_pi_rd_data;
  logic                                           crc_event_valid;
  plw_dec_pkg::plw_dec_event_t                    crc_event;
  logic                                           crc_event_ready;
  logic                                           crc_early_stop;
  logic                                           crc_result_valid;
  plw_dec_pkg::plw_dec_crc_result_t               crc_result;

  plw_list_dec #(
    .LIST_MAX(LIST_MAX)
  ) u_list_dec (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ctx_valid_i          (ctx_valid_i),
    .ctx_info_i           (ctx_info_i),
    .ctx_release_o        (ctx_release_o),
    .ctx_llr_rd_en_o      (ctx_llr_rd_en_o),
    .ctx_llr_rd_addr_o    (ctx_llr_rd_addr_o),
    .ctx_llr_rd_data_i    (ctx_llr_rd_data_i),
    .ctx_pi_rd_en_o       (ctx_pi_rd_en_o),
    .ctx_pi_rd_addr_o     (ctx_pi_rd_addr_o),
    .ctx_pi_rd_data_i     (ctx_pi_rd_data_i),
    .aborted_i            (aborted_i),
    .outcome_valid_o      (outcome_valid_o),
    .outcome_o            (outcome_o),
    .outcome_ready_i      (outcome_ready_i),
    .busy_o               (busy_o),
    .sort_valid_o         (sort_valid),
    .sort_cand_valid_o    (sort_cand_valid),
    .sort_metric_o        (sort_metric),
    .sort_keep_o          (sort_keep),
    .sort_valid_i         (sort_out_valid),
    .sort_survivor_valid_i(sort_survivor_valid),
    .sort_survivor_i      (sort_survivor),
    .sort_metric_i        (sort_survivor_metric),
    .crc_start_o          (crc_start),
    .crc_clear_o          (crc_clear),
    .crc_payload_size_o   (crc_payload_size),
    .crc_k_o              (crc_k),
    .crc_rnti_mask_o      (crc_rnti_mask),
    .crc_rnti_value_o     (crc_rnti_value),
    .crc_pi_rd_en_i       (crc_pi_rd_en),
    .crc_pi_rd_addr_i     (crc_pi_rd_addr),
    .crc_pi_rd_data_o     (crc_pi_rd_data),
    .crc_event_valid_o    (crc_event_valid),
    .crc_event_o          (crc_event),
    .crc_event_ready_i    (crc_event_ready),
    .crc_early_stop_i     (crc_early_stop),
    .crc_result_valid_i   (crc_result_valid),
    .crc_result_i         (crc_result)
  );

  plw_pm_sort #(
    .LIST_MAX(LIST_MAX)
  ) u_pm_sort (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .valid_i         (sort_valid),
    .cand_valid_i    (sort_cand_valid),
    .metric_i        (sort_metric),
    .keep_i          (sort_keep),
    .valid_o         (sort_out_valid),
    .survivor_valid_o(sort_survivor_valid),
    .survivor_o      (sort_survivor),
    .metric_o        (sort_survivor_metric)
  );

  plw_crc_check #(
    .LIST_MAX   (LIST_MAX),
    .QUEUE_DEPTH(CRC_QUEUE_DEPTH)
  ) u_crc_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (crc_start),
    .clear_i       (crc_clear),
    .payload_size_i(crc_payload_size),
    .k_i           (crc_k),
    .rnti_mask_i   (crc_rnti_mask),
    .rnti_value_i  (crc_rnti_value),
    .pi_rd_en_o    (crc_pi_rd_en),
    .pi_rd_addr_o  (crc_pi_rd_addr),
    .pi_rd_data_i  (crc_pi_rd_data),
    .event_valid_i (crc_event_valid),
    .event_i       (crc_event),
    .event_ready_o (crc_event_ready),
    .early_stop_o  (crc_early_stop),
    .result_valid_o(crc_result_valid),
    .result_o      (crc_result)
  );

  // Assertions
  plw_core_read_own_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctx_llr_rd_en_o || ctx_pi_rd_en_o |-> ctx_valid_i)
  else $error("core read a context it does not hold");

endmodule
