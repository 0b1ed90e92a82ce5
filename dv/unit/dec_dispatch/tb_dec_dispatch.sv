// Decoder dispatch and merge testbench

module tb_dec_dispatch #(
  parameter int unsigned DEC_CORES   = 2,
  parameter int unsigned MERGE_DEPTH = 2
);

  import plw_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 8000;
  localparam int unsigned MAX_FAILURE_LINES = 30;
  localparam int unsigned PHASE_CYCLES = 400;
  localparam int unsigned PROGRESS_STEP = 1000;
  localparam int unsigned IDLE_CHECK_CYCLES = 40;

  typedef enum int {
    CORE_IDLE,
    CORE_BUSY,
    CORE_DONE
  } core_state_e;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Context pool side
  logic          [NUM_CONTEXTS-1:0] ctx_valid;
  plw_ctx_info_t [NUM_CONTEXTS-1:0] ctx_info;
  logic          [NUM_CONTEXTS-1:0] ctx_release;

  // Core side
  logic          [   DEC_CORES-1:0] core_ctx_valid;
  plw_ctx_info_t [   DEC_CORES-1:0] core_ctx_info;
  ctx_idx_t      [   DEC_CORES-1:0] core_ctx_idx;
  logic          [   DEC_CORES-1:0] core_release;
  logic          [   DEC_CORES-1:0] core_outcome_valid;
  plw_outcome_t  [   DEC_CORES-1:0] core_outcome;
  logic          [   DEC_CORES-1:0] core_outcome_ready;

  // Merged outcomes
  logic                             outcome_valid;
  plw_outcome_t                     outcome;
  logic                             outcome_ready;

  plw_dec_dispatch #(
    .DEC_CORES  (DEC_CORES),
    .MERGE_DEPTH(MERGE_DEPTH)
  ) u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .ctx_valid_i         (ctx_valid),
    .ctx_info_i          (ctx_info),
    .ctx_release_o       (ctx_release),
    .core_ctx_valid_o    (core_ctx_valid),
    .core_ctx_info_o     (core_ctx_info),
    .core_ctx_idx_o      (core_ctx_idx),
    .core_ctx_release_i  (core_release),
    .core_outcome_valid_i(core_outcome_valid),
    .core_outcome_i      (core_outcome),
    .core_outcome_ready_o(core_outcome_ready),
    .outcome_valid_o     (outcome_valid),
    .outcome_o           (outcome),
    .outcome_ready_i     (outcome_ready)
  );

  // A core releases its context with the outcome handshake
  assign core_release = core_outcome_valid & core_outcome_ready;

  // Results
  int     passed;
  int     failed;
  longint cycle;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_FAILURE_LINES) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // Count only the failures of checks made every cycle
  function automatic void expect_always(bit condition, string what);
    if (!condition) begin
      check(1'b0, what);
    end
  endfunction

  // Trial identity, context contents and outcome, all derived from the trial number
  function automatic int id_of(plw_trial_t trial);
    return int'({trial.occ_tag, trial.cand_idx});
  endfunction

  function automatic logic [31:0] scramble(int id, int salt);
    logic [31:0] value;
    value = 32'(id) * 32'h9E37_79B1 + 32'(salt) * 32'h85EB_CA6B;
    return value ^ (value >> 15);
  endfunction

  function automatic plw_ctx_info_t info_of(int id, bit one_core);
    plw_ctx_info_t info;
    info = '0;
    info.trial.occ_tag = occ_tag_t'(id >> 7);
    info.trial.cand_idx = cand_idx_t'(id);
    info.trial.one_core = one_core;
    info.trial.payload_size = payload_len_t'(scramble(id, 1));
    info.n_log2 = 4'(scramble(id, 2));
    info.k = 8'(scramble(id, 3));
    for (int w = 0; w < N_MAX / 32; w++) begin
      info.frozen[w*32+:32] = scramble(id, 4 + w);
    end
    return info;
  endfunction

  function automatic plw_outcome_t outcome_of(int id);
    plw_outcome_t result;
    logic [K_MAX+31:0] bits;
    result = '0;
    result.occ_tag = occ_tag_t'(id >> 7);
    result.cand_idx = cand_idx_t'(id);
    result.result = plw_result_e'(scramble(id, 40));
    result.rnti_idx = rnti_idx_t'(scramble(id, 41));
    result.metric = pm_t'(scramble(id, 42));
    for (int w = 0; w * 32 < K_MAX; w++) begin
      bits[w*32+:32] = scramble(id, 43 + w);
    end
    result.bits = bits[K_MAX-1:0];
    return result;
  endfunction

  // Traffic of the current phase
  bit phases_on;
  int ready_percent;
  int fill_gap_max;
  int one_core_percent;
  int latency_profile;

  task automatic new_phase();
    case ($urandom_range(0, 5))
      0: ready_percent = 100;
      1: ready_percent = 90;
      2: ready_percent = 50;
      3: ready_percent = 20;
      4: ready_percent = 5;
      default: ready_percent = 0;
    endcase
    case ($urandom_range(0, 2))
      0: fill_gap_max = 0;
      1: fill_gap_max = 3;
      default: fill_gap_max = 25;
    endcase
    case ($urandom_range(0, 3))
      0: one_core_percent = 0;
      1: one_core_percent = 100;
      default: one_core_percent = 25;
    endcase
    latency_profile = $urandom_range(0, 2);
  endtask

  function automatic int draw_latency();
    case (latency_profile)
      0: return $urandom_range(0, 8);
      1: return ($urandom_range(0, 99) < 70) ? $urandom_range(0, 20) : $urandom_range(50, 400);
      default: return $urandom_range(150, 1200);
    endcase
  endfunction

  // Pool model: contexts fill in order 0, 1, 2, 3, 0, ...
  bit       pool_full     [NUM_CONTEXTS];
  bit       pool_bound    [NUM_CONTEXTS];
  int       pool_id       [NUM_CONTEXTS];
  int       fill_ptr;
  int       fill_wait;
  int       next_fill_id;
  int       fill_end_id;
  bit       one_core_of   [int];
  int       core_of       [int];

  // Core models
  core_state_e core_state [DEC_CORES];
  int          core_left  [DEC_CORES];
  int          core_id    [DEC_CORES];
  int          core_ctx   [DEC_CORES];
  int          occupancy  [DEC_CORES];
  logic [DEC_CORES-1:0] core_valid_before;

  // Order and counts
  int     next_dispatch_id;
  int     next_out_id;
  int     segment_base;
  int     released;
  int     expect_core;
  int     expect_id;
  longint last_progress;
  bit     hold_seen;
  plw_outcome_t hold_outcome;
  int     ran_on          [DEC_CORES];
  int     one_core_trials;
  int     overtakes;
  int     stall_cycles;
  int     both_busy_cycles;
  int     received_total;

  // Clear every model, as a block reset does
  task automatic clear_models();
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      pool_full[i]  = 1'b0;
      pool_bound[i] = 1'b0;
      pool_id[i]    = -1;
    end
    for (int c = 0; c < DEC_CORES; c++) begin
      core_state[c] = CORE_IDLE;
      core_left[c]  = 0;
      core_id[c]    = -1;
      occupancy[c]  = 0;
    end
    ctx_valid <= '0;
    core_outcome_valid <= '0;
    core_valid_before = '0;
    fill_ptr = 0;
    fill_wait = 0;
    expect_core = -1;
    hold_seen = 1'b0;
  endtask

  // Check and drive the contexts, the cores and the merged outcomes once per cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n === 1'b1) begin
      step();
    end else if (rst_n === 1'b0 && cycle > 1) begin
      expect_always(core_ctx_valid == '0 && outcome_valid == 1'b0 && ctx_release == '0,
                    "dispatch active in reset");
    end
    outcome_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  task automatic step();
    logic [NUM_CONTEXTS-1:0] expected_release;
    int                      started_core;
    int                      id;
    int                      head;
    bit                      older_busy;

    // Releases follow the outcome handshakes of the cores
    expected_release = '0;
    for (int c = 0; c < DEC_CORES; c++) begin
      if (core_state[c] == CORE_DONE && core_outcome_ready[c]) begin
        expected_release[core_ctx_idx[c]] = 1'b1;
      end
    end
    expect_always(ctx_release == expected_release, $sformatf(
                  "releases %b, cores handed over %b", ctx_release, expected_release));
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      if (ctx_release[i]) begin
        check(pool_full[i] && pool_bound[i], $sformatf("context %0d released once, when bound", i));
        pool_full[i] = 1'b0;
        pool_bound[i] = 1'b0;
        ctx_valid[i] <= 1'b0;
        released++;
      end
    end

    // Merged outcomes leave in issue order
    if (hold_seen) begin
      expect_always(outcome_valid && outcome == hold_outcome, "merged outcome changed while held");
    end
    hold_seen = outcome_valid && !outcome_ready;
    hold_outcome = outcome;
    if (outcome_valid && outcome_ready) begin
      id = int'({outcome.occ_tag, outcome.cand_idx});
      check(id == next_out_id && outcome == outcome_of(id), $sformatf(
            "outcome of trial %0d, expected trial %0d", id - segment_base, next_out_id - segment_base));
      if (core_of.exists(id)) begin
        occupancy[core_of[id]]--;
      end
      next_out_id++;
      received_total++;
      last_progress = cycle;
      if (received_total % PROGRESS_STEP == 0) begin
        $display("  %0d outcomes merged at cycle %0d", received_total, cycle);
      end
    end

    // Cores: take the outcome handshake, run, and start on a bound context
    started_core = -1;
    for (int c = 0; c < DEC_CORES; c++) begin
      case (core_state[c])
        CORE_DONE: begin
          expect_always(core_ctx_valid[c] && core_ctx_idx[c] == ctx_idx_t'(core_ctx[c]),
                        $sformatf("core %0d lost its context before the release", c));
          if (core_outcome_ready[c]) begin
            occupancy[c]++;
            core_outcome_valid[c] <= 1'b0;
            core_state[c] = CORE_IDLE;
          end else begin
            stall_cycles++;
            expect_always(occupancy[c] >= MERGE_DEPTH, $sformatf(
                          "core %0d stalled with %0d of %0d buffer entries used", c, occupancy[c],
                          MERGE_DEPTH));
          end
        end
        CORE_BUSY: begin
          expect_always(core_ctx_valid[c] && core_ctx_info[c] == info_of(
                        core_id[c], one_core_of[core_id[c]]), $sformatf(
                        "core %0d context changed during its decode", c));
          if (core_left[c] == 0) begin
            older_busy = 1'b0;
            for (int d = 0; d < DEC_CORES; d++) begin
              if (d != c && core_state[d] == CORE_BUSY && core_id[d] < core_id[c]) begin
                older_busy = 1'b1;
              end
            end
            if (older_busy) begin
              overtakes++;
            end
            core_outcome[c] <= outcome_of(core_id[c]);
            core_outcome_valid[c] <= 1'b1;
            core_state[c] = CORE_DONE;
          end else begin
            core_left[c]--;
          end
        end
        default: begin
          if (!core_valid_before[c] && core_ctx_valid[c]) begin
            started_core = c;
            id = id_of(core_ctx_info[c].trial);
            head = core_ctx_idx[c];
            check(id == next_dispatch_id && pool_full[head] && !pool_bound[head]
                  && pool_id[head] == id && core_ctx_info[c] == info_of(id, one_core_of[id]),
                  $sformatf("core %0d got trial %0d from context %0d, expected trial %0d", c,
                            id - segment_base, head, next_dispatch_id - segment_base));
            check(c == 0 || !one_core_of[id], $sformatf(
                  "one-core trial %0d bound to core %0d", id - segment_base, c));
            pool_bound[head] = 1'b1;
            core_of[id] = c;
            ran_on[c]++;
            if (one_core_of[id]) begin
              one_core_trials++;
            end
            next_dispatch_id++;
            core_id[c] = id;
            core_ctx[c] = head;
            core_left[c] = draw_latency();
            core_state[c] = CORE_BUSY;
            if (core_left[c] == 0) begin
              core_outcome[c] <= outcome_of(id);
              core_outcome_valid[c] <= 1'b1;
              core_state[c] = CORE_DONE;
            end else begin
              core_left[c]--;
            end
          end else begin
            expect_always(!core_ctx_valid[c], $sformatf("core %0d offered a context twice", c));
          end
        end
      endcase
    end

    // The dispatch rule: the oldest full context goes to core 0 if it is free, else to a free
    // core that its trial allows, in the cycle after the context and the core are both ready
    if (expect_core >= 0) begin
      check(started_core == expect_core, $sformatf(
            "trial %0d started on core %0d, expected core %0d", expect_id - segment_base,
            started_core, expect_core));
    end else begin
      expect_always(started_core < 0, $sformatf("core %0d started with no free context",
                                                started_core));
    end
    expect_core = -1;
    head = -1;
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      if (ctx_valid[i] && pool_full[i] && !pool_bound[i] && pool_id[i] == next_dispatch_id) begin
        head = i;
      end
    end
    if (head >= 0) begin
      for (int c = DEC_CORES - 1; c >= 0; c--) begin
        if (!core_ctx_valid[c] && core_state[c] == CORE_IDLE
            && (c == 0 || !one_core_of[next_dispatch_id])) begin
          expect_core = c;
          expect_id = next_dispatch_id;
        end
      end
    end
    core_valid_before = core_ctx_valid;
    if (DEC_CORES > 1 && core_ctx_valid == '1) begin
      both_busy_cycles++;
    end

    // Fill the next context in order, never in the cycle of its release
    if (fill_wait > 0) begin
      fill_wait--;
    end else if (next_fill_id < fill_end_id && !ctx_valid[fill_ptr] && !pool_full[fill_ptr]) begin
      fill_context();
    end

    if (phases_on && cycle % PHASE_CYCLES == 0) begin
      new_phase();
    end
  endtask

  task automatic fill_context();
    one_core_of[next_fill_id] = ($urandom_range(0, 99) < one_core_percent);
    ctx_info[fill_ptr] <= info_of(next_fill_id, one_core_of[next_fill_id]);
    ctx_valid[fill_ptr] <= 1'b1;
    pool_full[fill_ptr] = 1'b1;
    pool_id[fill_ptr] = next_fill_id;
    next_fill_id++;
    fill_ptr = (fill_ptr + 1) % NUM_CONTEXTS;
    fill_wait = $urandom_range(0, fill_gap_max);
  endtask

  // Run one segment of trials, with a reset after reset_after outcomes when it is above zero.
  // After a reset, the first context is full in the first cycle out of reset.
  task automatic run_segment(string name, int trials, int reset_after, bit fill_now);
    int start_received;
    int start_released;
    segment_base = next_fill_id;
    next_dispatch_id = next_fill_id;
    next_out_id = next_fill_id;
    fill_end_id = next_fill_id + trials;
    start_received = received_total;
    start_released = released;
    last_progress = cycle;
    if (fill_now) begin
      fill_context();
    end
    $display("segment %s: %0d trials%s", name, trials, reset_after > 0 ? $sformatf(
             ", reset after %0d outcomes", reset_after) : "");
    while (next_out_id < fill_end_id) begin
      @(posedge clk);
      if (reset_after > 0 && received_total - start_received >= reset_after) begin
        break;
      end
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        check(1'b0, $sformatf("watchdog: no outcome for %0d cycles, %0d of %0d merged",
                              WATCHDOG_CYCLES, received_total - start_received, trials));
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
    if (reset_after > 0) begin
      $display("  reset with %0d trials dispatched and %0d merged",
               next_dispatch_id - segment_base, next_out_id - segment_base);
      rst_n <= 1'b0;
      @(posedge clk);
      clear_models();
      repeat (3) @(posedge clk);
      next_fill_id = fill_end_id;
      fill_wait = 0;
      rst_n <= 1'b1;
      return;
    end

    // Nothing more may leave, and every context must be back
    repeat (IDLE_CHECK_CYCLES) begin
      @(posedge clk);
      expect_always(!outcome_valid && core_ctx_valid == '0 && ctx_release == '0,
                    "dispatch active after the last outcome");
    end
    check(next_dispatch_id == fill_end_id && next_out_id == fill_end_id, $sformatf(
          "segment %s: %0d dispatched, %0d merged of %0d", name, next_dispatch_id - segment_base,
          next_out_id - segment_base, trials));
    check(released - start_released == trials, $sformatf(
          "segment %s: %0d releases for %0d trials", name, released - start_released, trials));
    $display("  done at cycle %0d", cycle);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    passed = 0;
    failed = 0;
    cycle = 0;
    released = 0;
    received_total = 0;
    next_fill_id = 0;
    one_core_trials = 0;
    overtakes = 0;
    stall_cycles = 0;
    both_busy_cycles = 0;
    for (int c = 0; c < DEC_CORES; c++) begin
      ran_on[c] = 0;
    end
    ctx_info = '0;
    core_outcome = '0;
    outcome_ready = 1'b0;
    clear_models();
    new_phase();
    $display("dispatch test: %0d cores, merge depth %0d", DEC_CORES, MERGE_DEPTH);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // A reset in mid-traffic, then traffic from the first cycle after it
    phases_on = 1'b1;
    run_segment("reset", 400, 150, 1'b0);
    run_segment("random", 4000, 0, 1'b1);

    // Back-to-back contexts with the outcomes always taken
    ready_percent = 100;
    fill_gap_max = 0;
    one_core_percent = 0;
    latency_profile = 1;
    phases_on = 1'b0;
    run_segment("streaming", 300, 0, 1'b0);

    $display("cores: %s", core_counts());
    $display("one-core trials %0d, overtakes %0d, stalled core cycles %0d, both cores busy %0d",
             one_core_trials, overtakes, stall_cycles, both_busy_cycles);
    check(one_core_trials > 0, "one-core trials were run");
    check(stall_cycles > 0, "a core waited on its full buffer");
    if (DEC_CORES > 1) begin
      check(ran_on[1] > 0 && both_busy_cycles > 0, "both cores decoded at once");
      check(overtakes > 0, "a younger trial finished before an older one");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  function automatic string core_counts();
    string text;
    text = "";
    for (int c = 0; c < DEC_CORES; c++) begin
      text = {text, $sformatf("%s%0d trials on core %0d", c > 0 ? ", " : "", ran_on[c], c)};
    end
    return text;
  endfunction

endmodule
