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
  parameter int unsigned LIST_MAX = plw_pkg::LIST_SIZE_MAX,
  parameter int unsigned DEC_CORES = plw_pkg::DEC_CORES_MAX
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

  plw_sync u_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // Register block to generator
  plw_cfg_t                                                cfg;
  epoch_t                                                  epoch;
  logic                                                    queue_valid;
  logic                                                    queue_ready;
  plw_queue_entry_t                                        queue_entry;
  logic                                                    abort_valid;
  occ_tag_t                                                abort_tag;
  plw_ring_cfg_t                                           ring_cfg;
  plw_clock_ctrl_t                                         clock_ctrl;
  logic                                                    ring_reset;
  logic                                                    axi_error_clear;

  // Generator to skip controller
  logic                                                    cand_valid;
  logic                                                    cand_ready;
  plw_cand_t                                               cand;
  logic                                                    occ_valid;
  logic                                                    occ_ready;
  plw_occ_info_t                                           occ_info;

  // Skip controller to fetch
  logic                                                    fetch_trial_valid;
  logic                                                    fetch_trial_ready;
  plw_trial_t                                              fetch_trial;

  // Fetch to descrambler
  logic                                                    scr_trial_valid;
  logic                                                    scr_trial_ready;
  plw_trial_t                                              scr_trial;
  logic                                                    scr_beat_valid;
  logic                                                    scr_beat_ready;
  plw_llr_beat_t                                           scr_beat;

  // Descrambler to rate recovery
  logic                                                    rr_trial_valid;
  logic                                                    rr_trial_ready;
  plw_trial_t                                              rr_trial;
  logic                                                    rr_beat_valid;
  logic                                                    rr_beat_ready;
  plw_llr_beat_t                                           rr_beat;

  // Trial context pool
  logic             [ NUM_CONTEXTS-1:0]                    ctx_valid;
  plw_ctx_info_t    [ NUM_CONTEXTS-1:0]                    ctx_info;
  logic             [ NUM_CONTEXTS-1:0]                    ctx_release;

  // Context read ports, one per core
  logic             [    DEC_CORES-1:0]                    ctx_llr_rd_en;
  ctx_idx_t         [    DEC_CORES-1:0]                    ctx_llr_rd_sel;
  logic             [    DEC_CORES-1:0][CTX_ROW_WIDTH-1:0] ctx_llr_rd_addr;
  llr_t             [    DEC_CORES-1:0][LLRS_PER_BEAT-1:0] ctx_llr_rd_data;
  logic             [    DEC_CORES-1:0]                    ctx_pi_rd_en;
  ctx_idx_t         [    DEC_CORES-1:0]                    ctx_pi_rd_sel;
  logic             [    DEC_CORES-1:0][              7:0] ctx_pi_rd_addr;
  logic             [    DEC_CORES-1:0][              7:0] ctx_pi_rd_data;

  // Dispatch to cores
  logic             [    DEC_CORES-1:0]                    core_ctx_valid;
  plw_ctx_info_t    [    DEC_CORES-1:0]                    core_ctx_info;
  ctx_idx_t         [    DEC_CORES-1:0]                    core_ctx_idx;
  logic             [    DEC_CORES-1:0]                    core_ctx_release;
  logic             [    DEC_CORES-1:0]                    core_outcome_valid;
  plw_outcome_t     [    DEC_CORES-1:0]                    core_outcome;
  logic             [    DEC_CORES-1:0]                    core_outcome_ready;
  logic             [    DEC_CORES-1:0]                    core_busy;
  logic             [    DEC_CORES-1:0]                    dec_clk;
  logic             [    DEC_CORES-1:0]                    dec_clk_en;

  // Merged outcomes to skip controller
  logic                                                    outcome_valid;
  logic                                                    outcome_ready;
  plw_outcome_t                                            outcome;
  logic                                                    dec_abort_valid;
  logic             [NUM_OCC_BANKS-1:0]                    dec_aborted;

  // Skip controller to extractor to report writer
  logic                                                    item_valid;
  logic                                                    item_ready;
  plw_item_t                                               item;
  logic             [              2:0]                    wake_free;
  logic                                                    rec_valid;
  logic                                                    rec_ready;
  plw_record_t                                             rec;

  // Status events
  logic                                                    llr_release_valid;
  occ_tag_t                                                llr_release_tag;
  logic                                                    trial_done;
  logic                                                    trial_hit;
  logic                                                    wake_decision;
  ring_ptr_t                                               ring_wr_ptr;
  logic                                                    ring_idle;
  logic                                                    ring_full_event;
  logic                                                    axi_error;
  ring_ptr_t                                               axi_error_index;
  logic                                                    occ_done;

  plw_regs #(
    .apb_req_t      (apb_req_t),
    .apb_rsp_t      (apb_rsp_t),
    .OCC_QUEUE_DEPTH(OCC_QUEUE_DEPTH),
    .LIST_MAX       (LIST_MAX),
    .DEC_CORES      (DEC_CORES)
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

  plw_rate_recover #(
    .DEC_CORES(DEC_CORES)
  ) u_rate_recover (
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

  // Context hand-over and in-order merge
  plw_dec_dispatch #(
    .DEC_CORES(DEC_CORES)
  ) u_dec_dispatch (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .ctx_valid_i         (ctx_valid),
    .ctx_info_i          (ctx_info),
    .ctx_release_o       (ctx_release),
    .core_ctx_valid_o    (core_ctx_valid),
    .core_ctx_info_o     (core_ctx_info),
    .core_ctx_idx_o      (core_ctx_idx),
    .core_ctx_release_i  (core_ctx_release),
    .core_outcome_valid_i(core_outcome_valid),
    .core_outcome_i      (core_outcome),
    .core_outcome_ready_o(core_outcome_ready),
    .outcome_valid_o     (outcome_valid),
    .outcome_o           (outcome),
    .outcome_ready_i     (outcome_ready)
  );

  // Decoder cores, each on its own gated clock
  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core
    plw_clock_gate u_clock_gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .enable_i     (dec_clk_en[c]),
      .test_enable_i(test_enable_i),
      .clk_o        (dec_clk[c])
    );

    assign ctx_llr_rd_sel[c] = core_ctx_idx[c];
    assign ctx_pi_rd_sel[c]  = core_ctx_idx[c];

    plw_dec_core #(
      .LIST_MAX(LIST_MAX)
    ) u_dec_core (
      .clk_i            (dec_clk[c]),
      .rst_ni           (rst_n),
      .ctx_valid_i      (core_ctx_valid[c]),
      .ctx_info_i       (core_ctx_info[c]),
      .ctx_release_o    (core_ctx_release[c]),
      .ctx_llr_rd_en_o  (ctx_llr_rd_en[c]),
      .ctx_llr_rd_addr_o(ctx_llr_rd_addr[c]),
      .ctx_llr_rd_data_i(ctx_llr_rd_data[c]),
      .ctx_pi_rd_en_o   (ctx_pi_rd_en[c]),
      .ctx_pi_rd_addr_o (ctx_pi_rd_addr[c]),
      .ctx_pi_rd_data_i (ctx_pi_rd_data[c]),
      .aborted_i        (dec_aborted),
      .outcome_valid_o  (core_outcome_valid[c]),
      .outcome_o        (core_outcome[c]),
      .outcome_ready_i  (core_outcome_ready[c]),
      .busy_o           (core_busy[c])
    );
  end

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
    .AXI_MAX_OUTSTANDING(AXI_MAX_OUTSTANDING),
    .DEC_CORES          (DEC_CORES)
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
    .dec_busy_i       (core_busy),
    .ctx_held_i       (core_ctx_valid),
    .dec_abort_i      (dec_abort_valid),
    .dec_clk_en_o     (dec_clk_en)
  );

  // Assertions
  if (LLR_ADDR_WIDTH != plw_pkg::LLR_ADDR_BITS) begin : g_llr_addr_width_check
    $fatal(1, "LLR_ADDR_WIDTH must match plw_pkg");
  end
  if (AXI_ADDR_WIDTH != plw_pkg::AXI_ADDR_BITS) begin : g_axi_addr_width_check
    $fatal(1, "AXI_ADDR_WIDTH must match plw_pkg");
  end
  if (AXI_ID_WIDTH != plw_pkg::AXI_ID_BITS) begin : g_axi_id_width_check
    $fatal(1, "AXI_ID_WIDTH must match plw_pkg");
  end
  if (OCC_QUEUE_DEPTH < 2 || OCC_QUEUE_DEPTH > 15) begin : g_occ_queue_depth_check
    $fatal(1, "OCC_QUEUE_DEPTH must be 2 to 15");
  end
  if (MAX_CANDIDATES != plw_pkg::MAX_DECODES) begin : g_max_candidates_check
    $fatal(1, "MAX_CANDIDATES must match plw_pkg");
  end
  if (!(LIST_MAX inside {1, 2, 4, 8}) || LIST_MAX > plw_pkg::LIST_SIZE_MAX) begin : g_list_max_check
    $fatal(1, "LIST_MAX must be 1, 2, 4 or 8");
  end
  if (!(DEC_CORES inside {1, 2}) || DEC_CORES > plw_pkg::DEC_CORES_MAX) begin : g_dec_cores_check
    $fatal(1, "DEC_CORES must be 1 or 2");
  end

endmodule
