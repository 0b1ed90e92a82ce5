// Random simulation of the proof harnesses

module plw_formal_tb;
  import plw_pkg::*;
  import plw_dec_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned SORT_CANDIDATES = 2 * LIST_SIZE_MAX;
  localparam int unsigned MIN_CHECKS = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles = 20000;

  always #5 clk = ~clk;

  // Occasion queue
  logic             queue_push;
  plw_queue_entry_t queue_entry;
  logic             queue_flush;
  logic             queue_ready;
  logic             queue_pick;

  plw_regs_queue_formal #(
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .push_i      (queue_push),
    .push_entry_i(queue_entry),
    .flush_i     (queue_flush),
    .ready_i     (queue_ready),
    .pick_i      (queue_pick)
  );

  // Path-metric sorter, any list size and candidate set
  logic                              sort_valid;
  logic        [SORT_CANDIDATES-1:0] sort_cand_valid;
  pm_t         [SORT_CANDIDATES-1:0] sort_metric;
  path_count_t                       sort_keep;

  plw_pm_sort_formal u_sort (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .valid_i     (sort_valid),
    .cand_valid_i(sort_cand_valid),
    .metric_i    (sort_metric),
    .keep_i      (sort_keep)
  );

  // Path-metric sorter at the proven sizes, on a slice of the same stimulus
  path_count_t sort_keep2;
  path_count_t sort_keep4;

  assign sort_keep2 = (sort_keep > path_count_t'(2)) ? path_count_t'(2) : sort_keep;
  assign sort_keep4 = (sort_keep > path_count_t'(4)) ? path_count_t'(4) : sort_keep;

  plw_pm_sort_formal #(
    .LIST_MAX(2)
  ) u_sort2 (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .valid_i     (sort_valid),
    .cand_valid_i(sort_cand_valid[3:0]),
    .metric_i    (sort_metric[3:0]),
    .keep_i      (sort_keep2)
  );

  plw_pm_sort_formal #(
    .LIST_MAX(4)
  ) u_sort4 (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .valid_i     (sort_valid),
    .cand_valid_i(sort_cand_valid[7:0]),
    .metric_i    (sort_metric[7:0]),
    .keep_i      (sort_keep4)
  );

  // Skip controller
  logic            skip_cand_offer;
  plw_cand_kind_e  skip_cand_kind;
  logic            skip_cand_wake;
  logic      [1:0] skip_cand_key;
  logic            skip_occ_offer;
  plw_occ_status_e skip_occ_status;
  logic            skip_occ_wake;
  logic            skip_occ_wake_enable;
  logic            skip_occ_window_last;
  logic      [1:0] skip_occ_window_tag;
  logic      [1:0] skip_occ_budget;
  logic            skip_occ_hist_clear;
  logic            skip_trial_ready;
  logic            skip_outcome_offer;
  plw_result_e     skip_outcome_result;
  logic            skip_outcome_ps_rnti;
  logic            skip_item_ready;
  logic      [2:0] skip_wake_free;
  logic            skip_abort_valid;
  logic      [1:0] skip_abort_tag;
  logic            skip_pick;

  plw_skip_ctrl_formal u_skip (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cand_offer_i     (skip_cand_offer),
    .cand_kind_i      (skip_cand_kind),
    .cand_wake_i      (skip_cand_wake),
    .cand_key_i       (skip_cand_key),
    .occ_offer_i      (skip_occ_offer),
    .occ_status_i     (skip_occ_status),
    .occ_wake_i       (skip_occ_wake),
    .occ_wake_enable_i(skip_occ_wake_enable),
    .occ_window_last_i(skip_occ_window_last),
    .occ_window_tag_i (skip_occ_window_tag),
    .occ_budget_i     (skip_occ_budget),
    .occ_hist_clear_i (skip_occ_hist_clear),
    .trial_ready_i    (skip_trial_ready),
    .outcome_offer_i  (skip_outcome_offer),
    .outcome_result_i (skip_outcome_result),
    .outcome_ps_rnti_i(skip_outcome_ps_rnti),
    .item_ready_i     (skip_item_ready),
    .wake_free_i      (skip_wake_free),
    .abort_valid_i    (skip_abort_valid),
    .abort_tag_i      (skip_abort_tag),
    .pick_i           (skip_pick)
  );

  // List decoder with the product sorter and an abstract CRC check
  localparam int unsigned DEC_LIST = 2;

  logic          [             1:0] dec_ctx_fill;
  plw_ctx_info_t [             1:0] dec_ctx_info;
  llr_t          [LLRS_PER_BEAT-1:0] dec_llr;
  logic          [             7:0] dec_pi;
  logic          [NUM_OCC_BANKS-1:0] dec_aborted;
  logic                             dec_outcome_ready;
  logic                             dec_sort_valid;
  logic          [    DEC_LIST-1:0] dec_survivor_valid;
  cand_t         [    DEC_LIST-1:0] dec_survivor;
  pm_t           [    DEC_LIST-1:0] dec_survivor_metric;
  logic                             dec_event_ready;
  logic                             dec_early_stop;
  logic                             dec_result_valid;
  plw_dec_crc_result_t              dec_result;

  plw_list_dec_formal #(
    .LIST_MAX(DEC_LIST)
  ) u_dec (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .ctx_fill_i           (dec_ctx_fill),
    .ctx_info_i           (dec_ctx_info),
    .ctx_llr_rd_data_i    (dec_llr),
    .ctx_pi_rd_data_i     (dec_pi),
    .aborted_i            (dec_aborted),
    .outcome_ready_i      (dec_outcome_ready),
    .sort_valid_i         (dec_sort_valid),
    .sort_survivor_valid_i(dec_survivor_valid),
    .sort_survivor_i      (dec_survivor),
    .sort_metric_i        (dec_survivor_metric),
    .crc_pi_rd_en_i       (1'b0),
    .crc_pi_rd_addr_i     (8'd0),
    .crc_event_ready_i    (dec_event_ready),
    .crc_early_stop_i     (dec_early_stop),
    .crc_result_valid_i   (dec_result_valid),
    .crc_result_i         (dec_result)
  );

  plw_pm_sort #(
    .LIST_MAX(DEC_LIST)
  ) u_dec_sort (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .valid_i         (u_dec.sort_valid),
    .cand_valid_i    (u_dec.sort_cand_valid),
    .metric_i        (u_dec.sort_metric),
    .keep_i          (u_dec.sort_keep),
    .valid_o         (dec_sort_valid),
    .survivor_valid_o(dec_survivor_valid),
    .survivor_o      (dec_survivor),
    .metric_o        (dec_survivor_metric)
  );

  // Schedule walker at every code size
  logic             walk_start;
  logic             walk_stop;
  logic [      3:0] walk_n_log2;
  logic [N_MAX-1:0] walk_frozen;
  logic             walk_ready;

  plw_list_dec_sched_formal u_walk (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .start_i      (walk_start),
    .stop_i       (walk_stop),
    .n_log2_i     (walk_n_log2),
    .frozen_i     (walk_frozen),
    .instr_ready_i(walk_ready)
  );

  // List decoder at the product list size with the product sorter, for the instruction costs
  localparam int unsigned STEP_LIST = LIST_SIZE_MAX;

  logic          [             1:0] step_ctx_fill;
  plw_ctx_info_t [             1:0] step_ctx_info;
  logic          [NUM_OCC_BANKS-1:0] step_aborted;
  logic                             step_event_ready;
  logic                             step_early_stop;
  logic                             step_result_valid;
  logic                             step_sort_valid;
  logic          [   STEP_LIST-1:0] step_survivor_valid;
  cand_t         [   STEP_LIST-1:0] step_survivor;
  pm_t           [   STEP_LIST-1:0] step_survivor_metric;

  plw_list_dec_step_formal #(
    .LIST_MAX(STEP_LIST)
  ) u_step (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .ctx_fill_i           (step_ctx_fill),
    .ctx_info_i           (step_ctx_info),
    .ctx_llr_rd_data_i    (dec_llr),
    .ctx_pi_rd_data_i     (dec_pi),
    .aborted_i            (step_aborted),
    .outcome_ready_i      (dec_outcome_ready),
    .sort_valid_i         (step_sort_valid),
    .sort_survivor_valid_i(step_survivor_valid),
    .sort_survivor_i      (step_survivor),
    .sort_metric_i        (step_survivor_metric),
    .crc_pi_rd_en_i       (1'b0),
    .crc_pi_rd_addr_i     (8'd0),
    .crc_event_ready_i    (step_event_ready),
    .crc_early_stop_i     (step_early_stop),
    .crc_result_valid_i   (step_result_valid),
    .crc_result_i         (dec_result)
  );

  plw_pm_sort #(
    .LIST_MAX(STEP_LIST)
  ) u_step_sort (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .valid_i         (u_step.sort_valid),
    .cand_valid_i    (u_step.sort_cand_valid),
    .metric_i        (u_step.sort_metric),
    .keep_i          (u_step.sort_keep),
    .valid_o         (step_sort_valid),
    .survivor_valid_o(step_survivor_valid),
    .survivor_o      (step_survivor),
    .metric_o        (step_survivor_metric)
  );

  // Draw a code size, mostly small so that many walks and decodes finish
  function automatic logic [3:0] code_log2();
    int unsigned draw = $urandom % 100;
    if (draw < 45) return 4'(N_MIN_LOG2);
    if (draw < 85) return 4'(N_MIN_LOG2 + 1);
    if (draw < 95) return 4'(N_MIN_LOG2 + 2);
    return 4'(N_MIN_LOG2 + 3 + $urandom % 2);
  endfunction

  // Draw a frozen mask, dense, sparse or even
  function automatic logic [N_MAX-1:0] frozen_mask();
    logic [N_MAX-1:0] mask;
    int unsigned density = 10 + 40 * ($urandom % 3);
    for (int i = 0; i < N_MAX; i++) begin
      mask[i] = chance(density);
    end
    return mask;
  endfunction

  // Draw one cycle of stimulus
  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic drive();
    queue_push  = chance(50) && !u_queue.full;
    queue_entry = '0;
    queue_entry.marker = chance(20);
    queue_entry.wake_changed = queue_entry.marker && chance(50);
    queue_entry.cmd = plw_occ_cmd_t'({$urandom, $urandom});
    queue_flush = chance(5);
    queue_ready = chance(40);
    queue_pick  = chance(30);

    sort_valid = chance(70);
    sort_keep  = path_count_t'(1 << ($urandom % 4));
    sort_cand_valid = SORT_CANDIDATES'($urandom);
    if (chance(50)) begin
      sort_cand_valid &= SORT_CANDIDATES'((1 << (2 * sort_keep)) - 1);
    end
    for (int c = 0; c < SORT_CANDIDATES; c++) begin
      sort_metric[c] = chance(50) ? pm_t'($urandom % 4) : pm_t'($urandom);
    end

    skip_cand_offer      = chance(60);
    skip_cand_kind       = chance(70) ? CAND_NORMAL : (chance(50) ? CAND_DUPLICATE : CAND_INFEASIBLE);
    skip_cand_wake       = chance(40);
    skip_cand_key        = 2'($urandom);
    skip_occ_offer       = chance(20);
    skip_occ_status      = chance(80) ? OCC_OK : plw_occ_status_e'($urandom % 3);
    skip_occ_wake        = chance(50);
    skip_occ_wake_enable = chance(70);
    skip_occ_window_last = chance(50);
    skip_occ_window_tag  = 2'($urandom);
    skip_occ_budget      = 2'($urandom);
    skip_occ_hist_clear  = chance(10);
    skip_trial_ready     = chance(60);
    skip_outcome_offer   = chance(30);
    skip_outcome_result  = plw_result_e'($urandom % 4);
    skip_outcome_ps_rnti = chance(50);
    skip_item_ready      = chance(60);
    skip_wake_free       = 3'($urandom % (WAKE_FIFO_DEPTH + 1));
    skip_abort_valid     = chance(2);
    skip_abort_tag       = 2'($urandom);
    skip_pick            = chance(50);

    for (int c = 0; c < 2; c++) begin
      dec_ctx_fill[c] = chance(10);
      dec_ctx_info[c] = '0;
      dec_ctx_info[c].n_log2 = 4'(N_MIN_LOG2);
      dec_ctx_info[c].k = 8'(12 + $urandom % 20);
      dec_ctx_info[c].frozen = N_MAX'({$urandom, $urandom}) | ~N_MAX'(64'hFFFF_FFFF);
      dec_ctx_info[c].trial.occ_tag = occ_tag_t'($urandom % 4);
      dec_ctx_info[c].trial.occ_bank = occ_bank_t'($urandom);
      dec_ctx_info[c].trial.list_log2 = 2'($urandom % 2);
      dec_ctx_info[c].trial.rnti_mask = 8'h01;
    end
    for (int l = 0; l < LLRS_PER_BEAT; l++) begin
      dec_llr[l] = llr_t'($urandom);
    end
    dec_pi            = 8'($urandom);
    for (int b = 0; b < NUM_OCC_BANKS; b++) begin
      dec_aborted[b] = chance(1);
    end
    dec_outcome_ready = chance(50);
    dec_event_ready   = chance(70);
    dec_early_stop    = chance(1);
    dec_result_valid  = chance(20);
    dec_result        = '0;
    dec_result.result = plw_result_e'($urandom % 3);
    dec_result.winner = path_t'($urandom % DEC_LIST);

    walk_start  = chance(20);
    walk_stop   = chance(1);
    walk_n_log2 = code_log2();
    walk_frozen = frozen_mask();
    walk_ready  = chance(60);

    for (int c = 0; c < 2; c++) begin
      step_ctx_fill[c] = chance(10);
      step_ctx_info[c] = '0;
      step_ctx_info[c].n_log2 = code_log2();
      step_ctx_info[c].k = 8'(12 + $urandom % 20);
      step_ctx_info[c].frozen = frozen_mask();
      step_ctx_info[c].trial.occ_tag = occ_tag_t'($urandom % 4);
      step_ctx_info[c].trial.list_log2 = 2'($urandom % 4);
      step_ctx_info[c].trial.rnti_mask = 8'h01;
      step_ctx_info[c].trial.occ_bank = occ_bank_t'($urandom % NUM_OCC_BANKS);
    end
    for (int b = 0; b < NUM_OCC_BANKS; b++) begin
      step_aborted[b] = chance(1) && chance(30);
    end
    step_event_ready  = chance(70);
    step_early_stop   = chance(1) && chance(30);
    step_result_valid = chance(20);
  endtask

  // Run with a reset in the middle of traffic
  int unsigned queue_checks;
  int unsigned sort_checks;
  int unsigned skip_checks;
  int unsigned dec_checks;
  int unsigned walk_checks;
  int unsigned step_checks;
  int unsigned passed;
  int unsigned failed;

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    queue_checks = 0;
    sort_checks  = 0;
    skip_checks  = 0;
    dec_checks   = 0;
    walk_checks  = 0;
    step_checks  = 0;
    drive();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      drive();
      if (cycle == cycles / 2) begin
        $display("reset in mid-traffic at cycle %0d", cycle);
        queue_checks += u_queue.checks_q;
        sort_checks  += u_sort.checks_q + u_sort2.checks_q + u_sort4.checks_q;
        skip_checks  += u_skip.checks_q;
        dec_checks   += u_dec.checks_q;
        walk_checks  += u_walk.checks_q;
        step_checks  += u_step.checks_q;
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      if (cycle % 5000 == 0) begin
        $display("cycle %0d: %0d entries, %0d sorts, %0d summaries, %0d decodes, %0d walks, %0d instructions checked",
                 cycle, queue_checks + u_queue.checks_q,
                 sort_checks + u_sort.checks_q + u_sort2.checks_q + u_sort4.checks_q,
                 skip_checks + u_skip.checks_q, dec_checks + u_dec.checks_q,
                 walk_checks + u_walk.checks_q, step_checks + u_step.checks_q);
      end
    end
    queue_checks += u_queue.checks_q;
    sort_checks  += u_sort.checks_q + u_sort2.checks_q + u_sort4.checks_q;
    skip_checks  += u_skip.checks_q;
    dec_checks   += u_dec.checks_q;
    walk_checks  += u_walk.checks_q;
    step_checks  += u_step.checks_q;

    // Require real activity from every harness
    passed = 0;
    failed = 0;
    if (queue_checks >= MIN_CHECKS) passed++; else failed++;
    if (sort_checks >= MIN_CHECKS) passed++; else failed++;
    if (u_sort2.checks_q >= MIN_CHECKS && u_sort4.checks_q >= MIN_CHECKS) passed++; else failed++;
    if (skip_checks >= MIN_CHECKS) passed++; else failed++;
    if (dec_checks >= MIN_CHECKS) passed++; else failed++;
    if (walk_checks >= MIN_CHECKS) passed++; else failed++;
    if (step_checks >= MIN_CHECKS && u_step.decodes_q >= MIN_CHECKS) passed++; else failed++;
    $display("occasion queue: %0d tracked entries checked", queue_checks);
    $display("path-metric sorter: %0d survivor lists checked, %0d and %0d at two and four paths since the reset",
             sort_checks, u_sort2.checks_q, u_sort4.checks_q);
    $display("skip controller: %0d occasion summaries checked", skip_checks);
    $display("list decoder: %0d decodes checked", dec_checks);
    $display("schedule walker: %0d whole walks checked", walk_checks);
    $display("list decoder at %0d paths: %0d instructions checked, %0d decodes since the reset",
             STEP_LIST, step_checks, u_step.decodes_q);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
