// Plaster-WUS top level

module plw_top
  import plw_pkg::*;
#(
  parameter type apb_req_t = plw_apb_req_t,
  parameter type apb_rsp_t = plw_apb_rsp_t,
  parameter type llr_req_t = plw_llr_req_t,
  parameter type llr_rsp_t = plw_llr_rsp_t,
  parameter type axi_req_t = plw_axi_req_t,
  parameter type axi_rsp_t = plw_axi_rsp_t,
  parameter type pwr_req_t = plw_pwr_req_t,
  parameter type pwr_rsp_t = plw_pwr_rsp_t,
  parameter int unsigned LLR_ADDR_WIDTH = plw_pkg::LLR_ADDR_BITS,
  parameter int unsigned LLR_READ_LATENCY = 2,
  parameter int unsigned AXI_ADDR_WIDTH = plw_pkg::AXI_ADDR_BITS,
  parameter int unsigned AXI_ID_WIDTH = plw_pkg::AXI_ID_BITS,
  parameter logic [AXI_ID_WIDTH-1:0] AXI_ID = '0,
  parameter int unsigned AXI_MAX_OUTSTANDING = 4,
  parameter int unsigned OCC_QUEUE_DEPTH = 8,
  parameter int unsigned MAX_CANDIDATES = plw_pkg::MAX_DECODES,
  parameter int unsigned LIST_MAX = plw_pkg::LIST_SIZE_MAX
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  input  logic     test_enable_i,
  input  apb_req_t apb_req_i,
  output apb_rsp_t apb_rsp_o,
  output llr_req_t llr_req_o,
  input  llr_rsp_t llr_rsp_i,
  output axi_req_t axi_req_o,
  input  axi_rsp_t axi_rsp_i,
  output pwr_req_t pwr_req_o,
  input  pwr_rsp_t pwr_rsp_i,
  output logic     irq_o
);

  // Internal reset
  logic rst_n;
  logic dec_clk;
  logic dec_clk_en;

  plw_sync u_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // Decoder clock
  plw_clock_gate u_dec_clock_gate (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .enable_i     (dec_clk_en),
    .test_enable_i(test_enable_i),
    .clk_o        (dec_clk)
  );

  // Register block to generator
  plw_cfg_t         cfg;
  epoch_t           epoch;
  logic             queue_valid;
  logic             queue_ready;
  plw_queue_entry_t queue_entry;
  logic             abort_valid;
  occ_tag_t         abort_tag;
  plw_ring_cfg_t    ring_cfg;
  plw_clock_ctrl_t  clock_ctrl;
  logic             ring_reset;
  logic             axi_error_clear;

  // Generator to skip controller
  logic          cand_valid;
  logic          cand_ready;
  plw_cand_t     cand;
  logic          occ_valid;
  logic          occ_ready;
  plw_occ_info_t occ_info;

  // Skip controller to fetch
  logic       fetch_trial_valid;
  logic       fetch_trial_ready;
  plw_trial_t fetch_trial;

  // Fetch to descrambler
  logic          scr_trial_valid;
  logic          scr_trial_ready;
  plw_trial_t    scr_trial;
  logic          scr_beat_valid;
  logic          scr_beat_ready;
  plw_llr_beat_t scr_beat;

  // Descrambler to rate recovery
  logic          rr_trial_valid;
  logic          rr_trial_ready;
  plw_trial_t    rr_trial;
  logic          rr_beat_valid;
  logic          rr_beat_ready;
  plw_llr_beat_t rr_beat;

  // Trial contexts
  logic          [1:0] ctx_valid;
  plw_ctx_info_t [1:0] ctx_info;
  logic          [1:0] ctx_release;
  logic                ctx_llr_rd_en;
  logic                ctx_llr_rd_sel;
  logic [CTX_ROW_WIDTH-1:0] ctx_llr_rd_addr;
  llr_t [LLRS_PER_BEAT-1:0] ctx_llr_rd_data;
  logic                ctx_pi_rd_en;
  logic                ctx_pi_rd_sel;
  logic [7:0]          ctx_pi_rd_addr;
  logic [7:0]          ctx_pi_rd_data;

  // Decoder to skip controller
  logic         outcome_valid;
  logic         outcome_ready;
  plw_outcome_t outcome;
  logic         dec_abort_valid;
  logic [NUM_OCC_BANKS-1:0] dec_aborted;
  logic         dec_busy;

  // Decoder to sorter and CRC check
  localparam int unsigned SORT_CANDIDATES = 2 * LIST_MAX;
  logic                                             sort_valid;
  logic                  [SORT_CANDIDATES-1:0]      sort_cand_valid;
  pm_t                   [SORT_CANDIDATES-1:0]      sort_metric;
  plw_dec_pkg::path_count_t                         sort_keep;
  logic                                             sort_out_valid;
  logic                  [LIST_MAX-1:0]             sort_survivor_valid;
  plw_dec_pkg::cand_t    [LIST_MAX-1:0]             sort_survivor;
  pm_t                   [LIST_MAX-1:0]             sort_survivor_metric;
  logic                                             crc_start;
  logic                                             crc_clear;
  payload_len_t                                     crc_payload_size;
  plw_dec_pkg::bit_idx_t                            crc_k;
  rnti_mask_t                                       crc_rnti_mask;
  rnti_t                 [NUM_RNTIS-1:0]            crc_rnti_value;
  logic                                             crc_pi_rd_en;
  logic                  [7:0]                      crc_pi_rd_addr;
  logic                  [7:0]                      crc_pi_rd_data;
  logic                                             crc_event_valid;
  plw_dec_pkg::plw_dec_event_t                      crc_event;
  logic                                             crc_event_ready;
  logic                                             crc_early_stop;
  logic                                             crc_result_valid;
  plw_dec_pkg::plw_dec_crc_result_t                 crc_result;

  // Skip controller to extractor to report writer
  logic        item_valid;
  logic        item_ready;
  plw_item_t   item;
  logic [2:0]  wake_free;
  logic        rec_valid;
  logic        rec_ready;
  plw_record_t rec;

  // Status events
  logic      llr_release_valid;
  occ_tag_t  llr_release_tag;
  logic      trial_done;
  logic      trial_hit;
  logic      wake_decision;
  ring_ptr_t ring_wr_ptr;
  logic      ring_idle;
  logic      ring_full_event;
  logic      axi_error;
  ring_ptr_t axi_error_index;
  logic      occ_done;

  plw_regs #(
    .apb_req_t      (apb_req_t),
    .apb_rsp_t      (apb_rsp_t),
    .OCC_QUEUE_DEPTH(OCC_QUEUE_DEPTH),
    .LIST_MAX       (LIST_MAX)
  ) u_regs (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .apb_req_i          (apb_req_i),
    .apb_rsp_o          (apb_rsp_o),
    .queue_valid_o      (queue_valid),
    .queue_entry_o      (queue_entry),
    .queue_ready_i      (queue_ready),
    .cfg_o              (cfg),
    .epoch_o            (epoch),
    .abort_valid_o      (abort_valid),
    .abort_tag_o        (abort_tag),
    .ring_cfg_o         (ring_cfg),
    .ring_reset_o       (ring_reset),
    .axi_error_clear_o  (axi_error_clear),
    .clock_ctrl_o       (clock_ctrl),
    .ring_wr_ptr_i      (ring_wr_ptr),
    .ring_idle_i        (ring_idle),
    .ring_full_event_i  (ring_full_event),
    .axi_error_i        (axi_error),
    .axi_error_index_i  (axi_error_index),
    .occ_done_i         (occ_done),
    .llr_release_valid_i(llr_release_valid),
    .llr_release_tag_i  (llr_release_tag),
    .trial_done_i       (trial_done),
    .trial_hit_i        (trial_hit),
    .wake_decision_i    (wake_decision),
    .irq_o              (irq_o)
  );

  plw_cand_gen u_cand_gen (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .queue_valid_i(queue_valid),
    .queue_entry_i(queue_entry),
    .queue_ready_o(queue_ready),
    .cfg_i        (cfg),
    .epoch_i      (epoch),
    .cand_valid_o (cand_valid),
    .cand_o       (cand),
    .cand_ready_i (cand_ready),
    .occ_valid_o  (occ_valid),
    .occ_o        (occ_info),
    .occ_ready_i  (occ_ready)
  );

  plw_skip_ctrl u_skip_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .cand_valid_i     (cand_valid),
    .cand_i           (cand),
    .cand_ready_o     (cand_ready),
    .occ_valid_i      (occ_valid),
    .occ_i            (occ_info),
    .occ_ready_o      (occ_ready),
    .trial_valid_o    (fetch_trial_valid),
    .trial_o          (fetch_trial),
    .trial_ready_i    (fetch_trial_ready),
    .outcome_valid_i  (outcome_valid),
    .outcome_i        (outcome),
    .outcome_ready_o  (outcome_ready),
    .item_valid_o     (item_valid),
    .item_o           (item),
    .item_ready_i     (item_ready),
    .wake_free_i      (wake_free),
    .abort_valid_i    (abort_valid),
    .abort_tag_i      (abort_tag),
    .dec_abort_valid_o(dec_abort_valid),
    .dec_aborted_o    (dec_aborted),
    .trial_done_o     (trial_done),
    .trial_hit_o      (trial_hit)
  );

  plw_llr_fetch #(
    .llr_req_t       (llr_req_t),
    .llr_rsp_t       (llr_rsp_t),
    .LLR_READ_LATENCY(LLR_READ_LATENCY)
  ) u_llr_fetch (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .trial_valid_i  (fetch_trial_valid),
    .trial_i        (fetch_trial),
    .trial_ready_o  (fetch_trial_ready),
    .llr_req_o      (llr_req_o),
    .llr_rsp_i      (llr_rsp_i),
    .trial_valid_o  (scr_trial_valid),
    .trial_o        (scr_trial),
    .trial_ready_i  (scr_trial_ready),
    .beat_valid_o   (scr_beat_valid),
    .beat_o         (scr_beat),
    .beat_ready_i   (scr_beat_ready),
    .release_valid_o(llr_release_valid),
    .release_tag_o  (llr_release_tag)
  );

  plw_descramble u_descramble (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .trial_valid_i(scr_trial_valid),
    .trial_i      (scr_trial),
    .trial_ready_o(scr_trial_ready),
    .beat_valid_i (scr_beat_valid),
    .beat_i       (scr_beat),
    .beat_ready_o (scr_beat_ready),
    .trial_valid_o(rr_trial_valid),
    .trial_o      (rr_trial),
    .trial_ready_i(rr_trial_ready),
    .beat_valid_o (rr_beat_valid),
    .beat_o       (rr_beat),
    .beat_ready_i (rr_beat_ready)
  );

  plw_rate_recover u_rate_recover (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .trial_valid_i    (rr_trial_valid),
    .trial_i          (rr_trial),
    .trial_ready_o    (rr_trial_ready),
    .beat_valid_i     (rr_beat_valid),
    .beat_i           (rr_beat),
    .beat_ready_o     (rr_beat_ready),
    .ctx_valid_o      (ctx_valid),
    .ctx_info_o       (ctx_info),
    .ctx_release_i    (ctx_release),
    .ctx_llr_rd_en_i  (ctx_llr_rd_en),
    .ctx_llr_rd_sel_i (ctx_llr_rd_sel),
    .ctx_llr_rd_addr_i(ctx_llr_rd_addr),
    .ctx_llr_rd_data_o(ctx_llr_rd_data),
    .ctx_pi_rd_en_i   (ctx_pi_rd_en),
    .ctx_pi_rd_sel_i  (ctx_pi_rd_sel),
    .ctx_pi_rd_addr_i (ctx_pi_rd_addr),
    .ctx_pi_rd_data_o (ctx_pi_rd_data)
  );

  // Decoder path on the gated clock
  plw_list_dec #(
    .LIST_MAX(LIST_MAX)
  ) u_list_dec (
    .clk_i            (dec_clk),
    .rst_ni           (rst_n),
    .ctx_valid_i          (ctx_valid),
    .ctx_info_i           (ctx_info),
    .ctx_release_o    (ctx_release),
    .ctx_llr_rd_en_o  (ctx_llr_rd_en),
    .ctx_llr_rd_sel_o (ctx_llr_rd_sel),
    .ctx_llr_rd_addr_o(ctx_llr_rd_addr),
    .ctx_llr_rd_data_i(ctx_llr_rd_data),
    .ctx_pi_rd_en_o   (ctx_pi_rd_en),
    .ctx_pi_rd_sel_o  (ctx_pi_rd_sel),
    .ctx_pi_rd_addr_o (ctx_pi_rd_addr),
    .ctx_pi_rd_data_i (ctx_pi_rd_data),
    .aborted_i        (dec_aborted),
    .outcome_valid_o  (outcome_valid),
    .outcome_o        (outcome),
    .outcome_ready_i      (outcome_ready),
    .busy_o               (dec_busy),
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
    .clk_i           (dec_clk),
    .rst_ni          (rst_n),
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
    .LIST_MAX(LIST_MAX)
  ) u_crc_check (
    .clk_i         (dec_clk),
    .rst_ni        (rst_n),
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

  plw_dci_extract #(
    .pwr_req_t(pwr_req_t),
    .pwr_rsp_t(pwr_rsp_t)
  ) u_dci_extract (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .item_valid_i   (item_valid),
    .item_i         (item),
    .item_ready_o   (item_ready),
    .rec_valid_o    (rec_valid),
    .rec_o          (rec),
    .rec_ready_i    (rec_ready),
    .pwr_req_o      (pwr_req_o),
    .pwr_rsp_i      (pwr_rsp_i),
    .wake_free_o    (wake_free),
    .wake_decision_o(wake_decision)
  );

  plw_report_wr #(
    .axi_req_t          (axi_req_t),
    .axi_rsp_t          (axi_rsp_t),
    .AXI_ID             (AXI_ID),
    .AXI_MAX_OUTSTANDING(AXI_MAX_OUTSTANDING)
  ) u_report_wr (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .rec_valid_i      (rec_valid),
    .rec_i            (rec),
    .rec_ready_o      (rec_ready),
    .axi_req_o        (axi_req_o),
    .axi_rsp_i        (axi_rsp_i),
    .ring_cfg_i       (ring_cfg),
    .ring_reset_i     (ring_reset),
    .axi_error_clear_i(axi_error_clear),
    .ring_wr_ptr_o    (ring_wr_ptr),
    .ring_idle_o      (ring_idle),
    .ring_full_event_o(ring_full_event),
    .axi_error_o      (axi_error),
    .axi_error_index_o(axi_error_index),
    .occ_done_o       (occ_done),
    .clock_ctrl_i     (clock_ctrl),
    .dec_busy_i       (dec_busy),
    .ctx_full_i       (|ctx_valid),
    .dec_abort_i      (dec_abort_valid),
    .dec_clk_en_o     (dec_clk_en)
  );

  // Parameters the port structs must agree with
  initial begin
    assert (LLR_ADDR_WIDTH == plw_pkg::LLR_ADDR_BITS)
    else $fatal(1, "LLR_ADDR_WIDTH must match plw_pkg");
    assert (AXI_ADDR_WIDTH == plw_pkg::AXI_ADDR_BITS)
    else $fatal(1, "AXI_ADDR_WIDTH must match plw_pkg");
    assert (AXI_ID_WIDTH == plw_pkg::AXI_ID_BITS)
    else $fatal(1, "AXI_ID_WIDTH must match plw_pkg");
    assert (MAX_CANDIDATES == plw_pkg::MAX_DECODES)
    else $fatal(1, "MAX_CANDIDATES must match plw_pkg");
    assert (LIST_MAX inside {2, 4, 8} && LIST_MAX <= plw_pkg::LIST_SIZE_MAX)
    else $fatal(1, "LIST_MAX must be 2, 4 or 8");
  end

endmodule
