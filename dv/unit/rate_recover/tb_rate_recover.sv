// Rate recovery unit testbench

module tb_rate_recover;
  import plw_pkg::*;

  localparam int unsigned CLEAN_TRIALS = 5;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned LONG_HOLD_CYCLES = 400;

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
  logic [1:0] ctx_valid;
  plw_ctx_info_t [1:0] ctx_info;
  logic [1:0] ctx_release = '0;
  logic llr_rd_en = 1'b0;
  logic llr_rd_sel = 1'b0;
  logic [CTX_ROW_WIDTH-1:0] llr_rd_addr = '0;
  llr_t [LLRS_PER_BEAT-1:0] llr_rd_data;
  logic pi_rd_en = 1'b0;
  logic pi_rd_sel = 1'b0;
  logic [7:0] pi_rd_addr = '0;
  logic [7:0] pi_rd_data;

  plw_rate_recover u_dut (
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
  int trials_accepted = 0;
  int trials_released = 0;
  int passed = 0;
  int failed = 0;
  longint unsigned last_progress = 0;
  longint unsigned accept_cycle[int];
  longint unsigned first_beat_cycle[int];
  longint unsigned valid_cycle[int];
  int valid_rises[2] = '{0, 0};
  int stall_cycles = 0;
  int beats_while_full = 0;
  int both_full_cycles = 0;

  // Read the vectors
  task automatic load_vectors(string path);
    int fd;
    int count;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_rate_recover: cannot open %s", path);
    end
    code = $fscanf(fd, "%d", count);
    if (code != 1) begin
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
    $display("tb_rate_recover: loaded %0d trials from %s", cases.size(), path);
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

  // Trial driver
  task automatic drive_trials();
    foreach (cases[t]) begin
      if (t < CLEAN_TRIALS) begin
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
      if (t >= CLEAN_TRIALS && $urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(1, 20)) @(negedge clk);
      end
    end
  endtask

  // Beat driver with random gaps
  task automatic drive_beats();
    foreach (cases[t]) begin
      int beats;
      beats = (cases[t].e + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
      while (trials_accepted <= t) @(negedge clk);
      for (int b = 0; b < beats; b++) begin
        plw_llr_beat_t beat;
        int count;
        @(negedge clk);
        if (t >= CLEAN_TRIALS && $urandom_range(0, 4) == 0) begin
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
        if (ctx_valid == 2'b11) begin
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

  // Decoder side: check each context in order and release it
  task automatic check_context(int t);
    trial_case c = cases[t];
    int slot = t % 2;
    int rows = c.n / LLRS_PER_BEAT;
    int steps = (rows > c.k) ? rows : c.k;
    int errors = 0;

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

    for (int step = 0; step <= steps; step++) begin
      if (step > 0 && step - 1 < rows) begin
        for (int lane = 0; lane < LLRS_PER_BEAT; lane++) begin
          int position = (step - 1) * LLRS_PER_BEAT + lane;
          if (llr_rd_data[lane] !== llr_t'(c.channel[position])) begin
            if (errors < 8) begin
              $display("tb_rate_recover: trial %0d LLR %0d is %0d, expected %0d", t, position,
                       llr_rd_data[lane], c.channel[position]);
            end
            errors++;
          end
        end
      end
      if (step > 0 && step - 1 < c.k) begin
        if (pi_rd_data !== 8'(c.pattern[step-1])) begin
          if (errors < 8) begin
            $display("tb_rate_recover: trial %0d pattern %0d is %0d, expected %0d", t, step - 1,
                     pi_rd_data, c.pattern[step-1]);
          end
          errors++;
        end
      end
      llr_rd_en = step < rows;
      llr_rd_sel = 1'(slot);
      llr_rd_addr = CTX_ROW_WIDTH'(step);
      pi_rd_en = step < c.k;
      pi_rd_sel = 1'(slot);
      pi_rd_addr = 8'(step);
      @(negedge clk);
    end
    llr_rd_en = 1'b0;
    pi_rd_en = 1'b0;

    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("tb_rate_recover: trial %0d (AL%0d K=%0d N=%0d mode %0d) FAILED with %0d errors",
               t, 1 << c.al_log2, c.k, c.n, c.mode, errors);
    end
  endtask

  task automatic run_decoder();
    foreach (cases[t]) begin
      int slot = t % 2;
      int hold;
      @(negedge clk);
      while (!ctx_valid[slot]) @(negedge clk);
      check_context(t);
      last_progress = cycle;
      if (t < CLEAN_TRIALS) begin
        hold = 0;
      end else if ($urandom_range(0, 9) == 0) begin
        hold = LONG_HOLD_CYCLES;
      end else begin
        hold = $urandom_range(0, 40);
      end
      repeat (hold) @(negedge clk);
      if (!ctx_valid[slot]) begin
        $display("tb_rate_recover: trial %0d context %0d dropped before release", t, slot);
        failed++;
      end
      ctx_release[slot] = 1'b1;
      @(negedge clk);
      ctx_release[slot] = 1'b0;
      if (ctx_valid[slot]) begin
        $display("tb_rate_recover: trial %0d context %0d still valid after release", t, slot);
        failed++;
      end
      trials_released++;
      if (trials_released % 100 == 0) begin
        $display("tb_rate_recover: %0d trials checked, %0d failed", trials_released, failed);
      end
    end
  endtask

  // Record the cycle each context becomes valid, sampled between edges
  logic [1:0] ctx_valid_q = '0;

  always @(negedge clk) begin
    logic [1:0] previous;
    previous = ctx_valid_q;
    ctx_valid_q = ctx_valid;
    if (ctx_valid == 2'b11) begin
      both_full_cycles++;
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (ctx_valid[slot] && !previous[slot]) begin
        valid_cycle[2*valid_rises[slot]+slot] = cycle;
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

  // Cycle report
  task automatic report_cycles();
    longint unsigned worst_beat[5];
    longint unsigned worst_trial[5];
    for (int al = 0; al < 5; al++) begin
      worst_beat[al] = 0;
      worst_trial[al] = 0;
    end
    for (int t = 0; t < CLEAN_TRIALS; t++) begin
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
    $display("tb_rate_recover: %0d cycles with both contexts valid, %0d beats taken meanwhile",
             both_full_cycles, beats_while_full);
    if (stall_cycles == 0 || both_full_cycles == 0) begin
      $display("tb_rate_recover: backpressure was not exercised");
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
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
    fork
      drive_trials();
      drive_beats();
      run_decoder();
    join
    report_cycles();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed != cases.size() + 1) begin
      $fatal(1, "tb_rate_recover: FAILED");
    end
    $finish;
  end

endmodule
