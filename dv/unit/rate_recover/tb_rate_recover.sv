// Rate recovery unit testbench

module tb_rate_recover;
  import plw_pkg::*;

  localparam int unsigned DEC_CORES = 2;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned LONG_HOLD_CYCLES = 400;
  // Front throughput target: a worst trial at least every 534 cycles
  localparam int unsigned FRONT_INTERVAL_LIMIT = 534;
  // Back-to-back trials before the interval counts as steady
  localparam int unsigned STEADY_WARMUP = 4;

  class trial_case;
    int index;
    int al_log2;
    int payload;
    int e;
    int n;
    int k;
    int mode;
    int llr[];
    int channel[];
    bit frozen[];
    int pattern[];
    plw_trial_t trial;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Device under test
  logic trial_valid = 1'b0;
  plw_trial_t trial_data = '0;
  logic trial_ready;
  logic beat_valid = 1'b0;
  plw_llr_beat_t beat_data = '0;
  logic beat_ready;
  logic [NUM_CONTEXTS-1:0] ctx_valid;
  plw_ctx_info_t [NUM_CONTEXTS-1:0] ctx_info;
  logic [NUM_CONTEXTS-1:0] ctx_release = '0;
  logic [DEC_CORES-1:0] llr_rd_en = '0;
  ctx_idx_t [DEC_CORES-1:0] llr_rd_sel = '0;
  logic [DEC_CORES-1:0][CTX_ROW_WIDTH-1:0] llr_rd_addr = '0;
  llr_t [DEC_CORES-1:0][LLRS_PER_BEAT-1:0] llr_rd_data;
  logic [DEC_CORES-1:0] pi_rd_en = '0;
  ctx_idx_t [DEC_CORES-1:0] pi_rd_sel = '0;
  logic [DEC_CORES-1:0][7:0] pi_rd_addr = '0;
  logic [DEC_CORES-1:0][7:0] pi_rd_data;

  plw_rate_recover #(
    .DEC_CORES(DEC_CORES)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .trial_valid_i    (trial_valid),
    .trial_i          (trial_data),
    .trial_ready_o    (trial_ready),
    .beat_valid_i     (beat_valid),
    .beat_i           (beat_data),
    .beat_ready_o     (beat_ready),
    .ctx_valid_o      (ctx_valid),
    .ctx_info_o       (ctx_info),
    .ctx_release_i    (ctx_release),
    .ctx_llr_rd_en_i  (llr_rd_en),
    .ctx_llr_rd_sel_i (llr_rd_sel),
    .ctx_llr_rd_addr_i(llr_rd_addr),
    .ctx_llr_rd_data_o(llr_rd_data),
    .ctx_pi_rd_en_i   (pi_rd_en),
    .ctx_pi_rd_sel_i  (pi_rd_sel),
    .ctx_pi_rd_addr_i (pi_rd_addr),
    .ctx_pi_rd_data_o (pi_rd_data)
  );

  trial_case cases[$];
  int clean_trials = 0;
  int steady_trials = 0;
  int trials_accepted = 0;
  int trials_released = 0;
  int next_claim = 0;
  int passed = 0;
  int failed = 0;
  longint unsigned last_progress = 0;
  longint unsigned accept_cycle[int];
  longint unsigned first_beat_cycle[int];
  longint unsigned valid_cycle[int];
  bit released[];
  int valid_rises[NUM_CONTEXTS];
  int stall_cycles = 0;
  int beats_while_full = 0;
  int pool_full_cycles = 0;
  int shared_read_cycles = 0;
  int early_releases = 0;
  int reader_trials[DEC_CORES];

  // Read the vectors
  task automatic load_vectors(string path);
    int fd;
    int count;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_rate_recover: cannot open %s", path);
    end
    code = $fscanf(fd, "%d %d %d", count, clean_trials, steady_trials);
    if (code != 3) begin
      $fatal(1, "tb_rate_recover: bad vector header");
    end
    for (int t = 0; t < count; t++) begin
      trial_case c = new();
      logic [$bits(plw_trial_t)-1:0] raw;
      code = $fscanf(fd, "%d %d %d %d %d %d %d", c.index, c.al_log2, c.payload, c.e, c.n, c.k,
                     c.mode);
      if (code != 7) begin
        $fatal(1, "tb_rate_recover: bad trial line %0d", t);
      end
      c.llr = new[c.e];
      c.channel = new[c.n];
      c.frozen = new[c.n];
      c.pattern = new[c.k];
      foreach (c.llr[i]) code = $fscanf(fd, "%d", c.llr[i]);
      foreach (c.channel[i]) code = $fscanf(fd, "%d", c.channel[i]);
      foreach (c.frozen[i]) begin
        int bit_value;
        code = $fscanf(fd, "%d", bit_value);
        c.frozen[i] = bit_value != 0;
      end
      foreach (c.pattern[i]) code = $fscanf(fd, "%d", c.pattern[i]);
      if (code != 1) begin
        $fatal(1, "tb_rate_recover: vector file ends inside trial %0d", t);
      end
      for (int b = 0; b < $bits(raw); b++) begin
        raw[b] = 1'($urandom_range(0, 1));
      end
      c.trial = plw_trial_t'(raw);
      c.trial.release_only = 1'b0;
      c.trial.al_log2 = al_log2_t'(c.al_log2);
      c.trial.payload_size = payload_len_t'(c.payload);
      cases.push_back(c);
    end
    $fclose(fd);
    $display("tb_rate_recover: loaded %0d trials from %s (%0d isolated, %0d back to back)",
             cases.size(), path, clean_trials, steady_trials);
  endtask

  // Code length and mode over every (E, K) pair of the sweep
  task automatic check_code_params(string path);
    int fd;
    int e;
    int k;
    int n_log2;
    int mode;
    int checked = 0;
    int errors = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_rate_recover: cannot open %s", path);
    end
    while ($fscanf(fd, "%d %d %d %d", e, k, n_log2, mode) == 4) begin
      logic [3:0] got_n_log2;
      plw_rate_recover_pkg::plw_rr_mode_e got_mode;
      got_n_log2 = plw_rate_recover_pkg::rr_code_log2(11'(e), 9'(k));
      got_mode = plw_rate_recover_pkg::rr_mode(11'(e), 9'(k), got_n_log2);
      if (int'(got_n_log2) != n_log2 || int'(got_mode) != mode) begin
        if (errors < 8) begin
          $display("tb_rate_recover: E=%0d K=%0d gives n=%0d mode %0d, expected n=%0d mode %0d", e,
                   k, got_n_log2, got_mode, n_log2, mode);
        end
        errors++;
      end
      checked++;
    end
    $fclose(fd);
    $display("tb_rate_recover: code parameter sweep, %0d pairs checked, %0d wrong", checked, errors);
    if (checked == 0 || errors != 0) begin
      failed++;
    end else begin
      passed++;
    end
  endtask

  function automatic bit isolated(int t);
    return t < clean_trials;
  endfunction

  function automatic bit back_to_back(int t);
    return t >= clean_trials && t < clean_trials + steady_trials;
  endfunction

  // Trial driver
  task automatic drive_trials();
    foreach (cases[t]) begin
      if (isolated(t) || t == clean_trials) begin
        while (trials_released < t) @(negedge clk);
      end
      @(negedge clk);
      trial_valid = 1'b1;
      trial_data = cases[t].trial;
      while (!trial_ready) @(negedge clk);
      accept_cycle[t] = cycle + 1;
      @(posedge clk);
      trials_accepted++;
      @(negedge clk);
      trial_valid = 1'b0;
      trial_data = 'x;
      if (!isolated(t) && !back_to_back(t) && $urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(1, 20)) @(negedge clk);
      end
    end
  endtask

  // Beat driver with random gaps outside the measured trials
  task automatic drive_beats();
    foreach (cases[t]) begin
      int beats;
      beats = (cases[t].e + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
      while (trials_accepted <= t) @(negedge clk);
      for (int b = 0; b < beats; b++) begin
        plw_llr_beat_t beat;
        int count;
        @(negedge clk);
        if (!isolated(t) && !back_to_back(t) && $urandom_range(0, 4) == 0) begin
          beat_valid = 1'b0;
          beat_data = 'x;
          repeat ($urandom_range(1, 6)) @(negedge clk);
        end
        count = cases[t].e - b * LLRS_PER_BEAT;
        if (count > LLRS_PER_BEAT) begin
          count = LLRS_PER_BEAT;
        end
        beat = '0;
        for (int lane = 0; lane < LLRS_PER_BEAT; lane++) begin
          if (lane < count) begin
            beat.llr[lane] = llr_t'(cases[t].llr[b*LLRS_PER_BEAT+lane]);
          end else begin
            beat.llr[lane] = llr_t'($urandom_range(0, 255));
          end
        end
        beat.count = 5'(count);
        beat.last = b == beats - 1;
        beat_valid = 1'b1;
        beat_data = beat;
        while (!beat_ready) begin
          stall_cycles++;
          @(negedge clk);
        end
        if (b == 0) begin
          first_beat_cycle[t] = cycle + 1;
        end
        if (&ctx_valid) begin
          beats_while_full++;
        end
        @(posedge clk);
        last_progress = cycle;
      end
      @(negedge clk);
      beat_valid = 1'b0;
      beat_data = 'x;
    end
  endtask

  // Shuffle 0 to count - 1
  function automatic void shuffle(ref int order[], input int count);
    order = new[count];
    foreach (order[i]) order[i] = i;
    for (int i = count - 1; i > 0; i--) begin
      int j = $urandom_range(0, i);
      int held = order[i];
      order[i] = order[j];
      order[j] = held;
    end
  endfunction

  // Read one context through a core's port, rows and pattern in random order with idle cycles
  task automatic check_context(int core, int t);
    trial_case c = cases[t];
    int slot = t % NUM_CONTEXTS;
    int rows = c.n / LLRS_PER_BEAT;
    int errors = 0;
    int row_order[];
    int pi_order[];
    int row_next = 0;
    int pi_next = 0;
    int row_pending[2] = '{-1, -1};
    int pi_pending[2] = '{-1, -1};
    bit quick = isolated(t) || back_to_back(t);

    if (c.trial !== ctx_info[slot].trial) begin
      $display("tb_rate_recover: trial %0d trial descriptor differs", t);
      errors++;
    end
    if (int'(ctx_info[slot].n_log2) != $clog2(c.n) || int'(ctx_info[slot].k) != c.k) begin
      $display("tb_rate_recover: trial %0d n_log2 %0d k %0d, expected N %0d K %0d", t,
               ctx_info[slot].n_log2, ctx_info[slot].k, c.n, c.k);
      errors++;
    end
    for (int i = 0; i < c.n; i++) begin
      if (ctx_info[slot].frozen[i] !== c.frozen[i]) begin
        if (errors < 8) begin
          $display("tb_rate_recover: trial %0d frozen bit %0d is %b, expected %b", t, i,
                   ctx_info[slot].frozen[i], c.frozen[i]);
        end
        errors++;
      end
    end

    // Take each word from the edge that ends its cycle, two falling edges after its read, so
    // that the next read of the core is already driven while the word is held
    shuffle(row_order, rows);
    shuffle(pi_order, c.k);
    while (row_pending[0] >= 0 || row_pending[1] >= 0 || pi_pending[0] >= 0 || pi_pending[1] >= 0
           || row_next < rows || pi_next < c.k) begin
      // Check the words read two falling edges ago
      if (row_pending[1] >= 0) begin
        for (int lane = 0; lane < LLRS_PER_BEAT; lane++) begin
          int position = row_pending[1] * LLRS_PER_BEAT + lane;
          if (llr_taken[core][lane] !== llr_t'(c.channel[position])) begin
            if (errors < 8) begin
              $display("tb_rate_recover: trial %0d core %0d LLR %0d is %0d, expected %0d", t, core,
                       position, llr_taken[core][lane], c.channel[position]);
            end
            errors++;
          end
        end
      end
      if (pi_pending[1] >= 0 && pi_taken[core] !== 8'(c.pattern[pi_pending[1]])) begin
        if (errors < 8) begin
          $display("tb_rate_recover: trial %0d core %0d pattern %0d is %0d, expected %0d", t, core,
                   pi_pending[1], pi_taken[core], c.pattern[pi_pending[1]]);
        end
        errors++;
      end

      // Issue the next reads, or idle for a cycle with another context selected
      row_pending[1] = row_pending[0];
      pi_pending[1] = pi_pending[0];
      row_pending[0] = -1;
      pi_pending[0] = -1;
      llr_rd_en[core] = 1'b0;
      pi_rd_en[core] = 1'b0;
      llr_rd_sel[core] = ctx_idx_t'($urandom_range(0, NUM_CONTEXTS - 1));
      pi_rd_sel[core] = ctx_idx_t'($urandom_range(0, NUM_CONTEXTS - 1));
      llr_rd_addr[core] = CTX_ROW_WIDTH'($urandom_range(0, CTX_ROWS - 1));
      pi_rd_addr[core] = 8'($urandom_range(0, 255));
      if (row_next < rows && (quick || $urandom_range(0, 3) != 0)) begin
        row_pending[0] = row_order[row_next++];
        llr_rd_en[core] = 1'b1;
        llr_rd_sel[core] = ctx_idx_t'(slot);
        llr_rd_addr[core] = CTX_ROW_WIDTH'(row_pending[0]);
      end
      if (pi_next < c.k && (quick || $urandom_range(0, 3) != 0)) begin
        pi_pending[0] = pi_order[pi_next++];
        pi_rd_en[core] = 1'b1;
        pi_rd_sel[core] = ctx_idx_t'(slot);
        pi_rd_addr[core] = 8'(pi_pending[0]);
      end
      @(negedge clk);
    end

    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("tb_rate_recover: trial %0d (AL%0d K=%0d N=%0d mode %0d) FAILED with %0d errors",
               t, 1 << c.al_log2, c.k, c.n, c.mode, errors);
    end
  endtask

  // One core: claim the oldest context not yet taken, check it, hold it and release it
  task automatic run_core(int core);
    forever begin
      int t;
      int slot;
      int hold;
      bit older_held;
      @(negedge clk);
      if (next_claim >= cases.size()) begin
        break;
      end
      if (!isolated(next_claim) && !back_to_back(next_claim) && $urandom_range(0, 2) == 0) begin
        repeat ($urandom_range(1, 3)) @(negedge clk);
        continue;
      end
      t = next_claim;
      slot = t % NUM_CONTEXTS;

      // Wait for the fill of the context that follows the release of trial t - 4
      if (!ctx_valid[slot] || valid_rises[slot] <= t / NUM_CONTEXTS) begin
        continue;
      end
      next_claim++;
      reader_trials[core]++;
      check_context(core, t);
      last_progress = cycle;
      if (isolated(t) || back_to_back(t)) begin
        hold = 0;
      end else if ($urandom_range(0, 9) == 0) begin
        hold = LONG_HOLD_CYCLES;
      end else begin
        hold = $urandom_range(0, 300);
      end
      repeat (hold) @(negedge clk);
      if (!ctx_valid[slot]) begin
        $display("tb_rate_recover: trial %0d context %0d dropped before release", t, slot);
        failed++;
      end
      older_held = 1'b0;
      for (int older = 0; older < t; older++) begin
        if (!released[older]) begin
          older_held = 1'b1;
        end
      end
      if (older_held) begin
        early_releases++;
      end
      ctx_release[slot] = 1'b1;
      @(negedge clk);
      ctx_release[slot] = 1'b0;
      if (ctx_valid[slot]) begin
        $display("tb_rate_recover: trial %0d context %0d still valid after release", t, slot);
        failed++;
      end
      released[t] = 1'b1;
      trials_released++;
      if (trials_released % 100 == 0) begin
        $display("tb_rate_recover: %0d trials checked, %0d failed", trials_released, failed);
      end
    end
  endtask

  // Words as the cores take them
  llr_t [DEC_CORES-1:0][LLRS_PER_BEAT-1:0] llr_taken;
  logic [DEC_CORES-1:0][7:0] pi_taken;

  always @(posedge clk) begin
    llr_taken <= llr_rd_data;
    pi_taken  <= pi_rd_data;
  end

  // Count cycles in which both cores read
  always @(posedge clk) begin
    if (&llr_rd_en || &pi_rd_en) begin
      shared_read_cycles++;
    end
  end

  // Record the cycle each context becomes valid, sampled between edges
  logic [NUM_CONTEXTS-1:0] ctx_valid_q = '0;

  always @(negedge clk) begin
    logic [NUM_CONTEXTS-1:0] previous;
    previous = ctx_valid_q;
    ctx_valid_q = ctx_valid;
    if (&ctx_valid) begin
      pool_full_cycles++;
    end
    for (int slot = 0; slot < NUM_CONTEXTS; slot++) begin
      if (ctx_valid[slot] && !previous[slot]) begin
        valid_cycle[NUM_CONTEXTS*valid_rises[slot]+slot] = cycle;
        valid_rises[slot] = valid_rises[slot] + 1;
      end
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > WATCHDOG_CYCLES) begin
      $display("tb_rate_recover: watchdog, no progress for %0d cycles", WATCHDOG_CYCLES);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_rate_recover: watchdog");
    end
  end

  // Steady-state interval of the back-to-back worst trials
  task automatic report_interval();
    longint unsigned worst = 0;
    longint unsigned span;
    int first = clean_trials + STEADY_WARMUP;
    int last = clean_trials + steady_trials - 1;
    if (last - first < 2) begin
      $display("tb_rate_recover: too few back-to-back trials to measure the interval");
      failed++;
      return;
    end
    for (int t = first + 1; t <= last; t++) begin
      if (valid_cycle[t] - valid_cycle[t-1] > worst) begin
        worst = valid_cycle[t] - valid_cycle[t-1];
      end
    end
    span = valid_cycle[last] - valid_cycle[first];
    $display("tb_rate_recover: worst trials back to back (A = 140, AL16, N = 512): context valid",
             " every %0d.%0d cycles on average, at most %0d, over trials %0d to %0d (limit %0d)",
             span / (last - first), (10 * span / (last - first)) % 10, worst, first, last,
             FRONT_INTERVAL_LIMIT);
    if (worst > FRONT_INTERVAL_LIMIT) begin
      $display("tb_rate_recover: steady-state interval above %0d cycles", FRONT_INTERVAL_LIMIT);
      failed++;
    end else begin
      passed++;
    end
  endtask

  // Cycle report
  task automatic report_cycles();
    longint unsigned worst_beat[5];
    for (int al = 0; al < 5; al++) begin
      worst_beat[al] = 0;
    end
    for (int t = 0; t < clean_trials; t++) begin
      $display("tb_rate_recover: cycles AL%0d K=%0d N=%0d isolated: first beat to valid %0d,",
               1 << cases[t].al_log2, cases[t].k, cases[t].n,
               valid_cycle[t] - first_beat_cycle[t], " trial to valid %0d",
               valid_cycle[t] - accept_cycle[t]);
    end
    for (int t = 0; t < cases.size(); t++) begin
      int al = cases[t].al_log2;
      if (valid_cycle[t] < first_beat_cycle[t] || valid_cycle[t] < accept_cycle[t]) begin
        $display("tb_rate_recover: trial %0d valid before its input", t);
        failed++;
      end
      if (t > 0 && valid_cycle[t] < valid_cycle[t-1]) begin
        $display("tb_rate_recover: trial %0d completed before trial %0d", t, t - 1);
        failed++;
      end
      if (valid_cycle[t] - first_beat_cycle[t] > worst_beat[al]) begin
        worst_beat[al] = valid_cycle[t] - first_beat_cycle[t];
      end
    end
    for (int al = 0; al < 5; al++) begin
      $display("tb_rate_recover: cycles AL%0d worst first beat to valid under backpressure %0d",
               1 << al, worst_beat[al]);
    end
    $display("tb_rate_recover: %0d cycles with a beat offered and not accepted", stall_cycles);
    $display("tb_rate_recover: %0d cycles with all %0d contexts valid, %0d beats taken meanwhile",
             pool_full_cycles, NUM_CONTEXTS, beats_while_full);
    $display("tb_rate_recover: %0d cycles with both cores reading, %0d releases ahead of an",
             shared_read_cycles, early_releases, " older context, trials per core %0d and %0d",
             reader_trials[0], reader_trials[1]);
    if (stall_cycles == 0 || pool_full_cycles == 0 || beats_while_full == 0) begin
      $display("tb_rate_recover: backpressure was not exercised");
      failed++;
    end
    if (shared_read_cycles == 0 || early_releases == 0 || reader_trials[0] == 0 ||
        reader_trials[1] == 0) begin
      $display("tb_rate_recover: the two cores did not overlap or release out of order");
      failed++;
    end
  endtask

  initial begin
    string path;
    string code_path;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "tb_rate_recover: +vectors=<file> is required");
    end
    if (!$value$plusargs("code_params=%s", code_path)) begin
      $fatal(1, "tb_rate_recover: +code_params=<file> is required");
    end
    check_code_params(code_path);
    load_vectors(path);
    released = new[cases.size()];
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
    fork
      drive_trials();
      drive_beats();
      run_core(0);
      run_core(1);
    join
    report_interval();
    report_cycles();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed != cases.size() + 2) begin
      $fatal(1, "tb_rate_recover: FAILED");
    end
    $finish;
  end

endmodule
