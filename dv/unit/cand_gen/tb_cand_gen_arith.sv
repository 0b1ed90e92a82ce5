// Candidate generator arithmetic testbench

module tb_cand_gen_arith;
  import plw_pkg::*;

  // Largest Y plus largest n_CI
  localparam int unsigned VALUE_MAX = 65543;
  localparam int unsigned HASH_FIELDS = 9 + NUM_CELLS * NUM_LEVELS;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned HASH_TIMEOUT = 100;

  typedef struct packed {
    logic [16:0] value;
    cce_t divisor;
  } mod_tag_t;

  typedef struct packed {
    cce_t num_cces;
    al_log2_t level;
    logic [3:0] count;
    logic [2:0] index;
    cce_t offset;
  } cce_side_t;

  logic clk;
  logic rst_n;
  logic mod_sweep;
  logic mod_sweep_done;
  logic cce_sweep;
  logic cce_sweep_done;

  logic mod_in_valid;
  mod_tag_t mod_in;
  logic mod_out_valid;
  cce_t mod_remainder;
  mod_tag_t mod_out;

  logic cce_in_valid;
  cce_side_t cce_in;
  logic cce_out_valid;
  cce_t cce_first;
  cce_side_t cce_out;

  logic hash_start;
  logic [1:0] hash_coreset;
  slot_t hash_slot;
  rnti_t hash_c_rnti;
  cce_t hash_num_cces;
  n_ci_t [NUM_CELLS-1:0] hash_n_ci;
  logic hash_done;
  cce_t [NUM_CELLS-1:0][NUM_LEVELS-1:0] hash_offset;

  longint unsigned mod_sent;
  longint unsigned mod_checked;
  longint unsigned cce_sent;
  longint unsigned cce_checked;
  longint unsigned passed;
  longint unsigned value_failures;
  bit span_bad[256];
  bit cce_bad[256];
  longint unsigned order_failures;
  mod_tag_t mod_queue[$];
  cce_side_t cce_queue[$];
  longint unsigned failed;
  int shown;

  plw_cand_gen_mod #(
      .tag_t(mod_tag_t)
  ) u_mod (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .valid_i    (mod_in_valid),
    .value_i    (mod_in.value),
    .divisor_i  (mod_in.divisor),
    .tag_i      (mod_in),
    .valid_o    (mod_out_valid),
    .remainder_o(mod_remainder),
    .tag_o      (mod_out)
  );

  plw_cand_gen_cce #(
      .side_t(cce_side_t)
  ) u_cce (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .valid_i    (cce_in_valid),
    .index_i    (cce_in.index),
    .count_i    (cce_in.count),
    .level_i    (cce_in.level),
    .num_cces_i (cce_in.num_cces),
    .offset_i   (cce_in.offset),
    .side_i     (cce_in),
    .valid_o    (cce_out_valid),
    .first_cce_o(cce_first),
    .side_o     (cce_out)
  );

  plw_cand_gen_hash u_hash (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .start_i   (hash_start),
    .coreset_i (hash_coreset),
    .slot_i    (hash_slot),
    .c_rnti_i  (hash_c_rnti),
    .num_cces_i(hash_num_cces),
    .n_ci_i    (hash_n_ci),
    .done_o    (hash_done),
    .offset_o  (hash_offset)
  );

  // Count single values, report groups
  function automatic bit check(bit ok, string what, longint got, longint want);
    if (!ok) begin
      value_failures++;
      if (shown < 20) begin
        $display("mismatch: %s gave %0d, want %0d", what, got, want);
        shown++;
      end
    end
    return ok;
  endfunction

  function automatic void tally(bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
    end
  endfunction

  function automatic void split(string line, ref string tokens[$]);
    string token;
    token = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] inside {" ", "\t", "\n", "\r"}) begin
        if (token.len() != 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(line[i])};
      end
    end
    if (token.len() != 0) tokens.push_back(token);
  endfunction

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Keep the operands sent, because the results are checked against the operands that the
  // pipelines carry along, and those must be the ones sent, in order
  always @(posedge clk) begin
    if (rst_n && mod_in_valid) mod_queue.push_back(mod_in);
    if (rst_n && cce_in_valid) cce_queue.push_back(cce_in);
  end

  // Check the remainder pipeline
  always @(posedge clk) begin
    if (rst_n && mod_out_valid) begin
      int unsigned want;
      if (mod_queue.size() == 0 || mod_out != mod_queue.pop_front()) begin
        order_failures++;
        void'(check(1'b0, "remainder operands against those sent", mod_out.value, -1));
      end
      want = int'(mod_out.value) % int'(mod_out.divisor);
      if (int'(mod_remainder) != want) begin
        void'(check(
            1'b0, $sformatf("%0d mod %0d", mod_out.value, mod_out.divisor), mod_remainder, want
        ));
        span_bad[mod_out.divisor] = 1'b1;
      end
      mod_checked++;
    end
  end

  // Check the first CCE pipeline
  always @(posedge clk) begin
    if (rst_n && cce_out_valid) begin
      int unsigned level;
      int unsigned span;
      int unsigned want;
      if (cce_queue.size() == 0 || cce_out != cce_queue.pop_front()) begin
        order_failures++;
        void'(check(1'b0, "first CCE operands against those sent", cce_out.offset, -1));
      end
      level = 1 << cce_out.level;
      span = int'(cce_out.num_cces) / level;
      want = level * ((int'(cce_out.offset) + int'(cce_out.index) * int'(cce_out.num_cces)
                       / (level * int'(cce_out.count))) % span);
      if (int'(cce_first) != want) begin
        string what;
        what = $sformatf("N_CCE %0d L %0d", cce_out.num_cces, level);
        what = {
          what, $sformatf(" M %0d m %0d offset %0d", cce_out.count, cce_out.index, cce_out.offset)
        };
        void'(check(1'b0, what, cce_first, want));
        cce_bad[cce_out.num_cces] = 1'b1;
      end
      cce_checked++;
    end
  end

  // Sweep the remainder over every CCE span and hash value
  always @(posedge clk) begin
    if (!mod_sweep) begin
      mod_in_valid <= 1'b0;
      mod_in <= '{value: '0, divisor: cce_t'(1)};
    end else if (!mod_sweep_done) begin
      mod_in_valid <= 1'b1;
      mod_sent++;
      if (mod_in_valid) begin
        mod_in.value <= mod_in.value + 1'b1;
        if (int'(mod_in.value) == VALUE_MAX) begin
          mod_in.value   <= '0;
          mod_in.divisor <= mod_in.divisor + 1'b1;
          if (int'(mod_in.divisor) % 27 == 0) begin
            $display("  span %0d done, %0d checked", mod_in.divisor, mod_checked);
          end
        end
      end
      if (int'(mod_in.value) == VALUE_MAX - 1 && int'(mod_in.divisor) == MAX_CCES) begin
        mod_sweep_done <= 1'b1;
      end
    end else begin
      mod_in_valid <= 1'b0;
    end
  end

  // Sweep the first CCE over every level, count, index and offset
  always @(posedge clk) begin
    if (!cce_sweep) begin
      cce_in_valid <= 1'b0;
      cce_in <= '{num_cces: cce_t'(1), level: '0, count: 4'd1, index: '0, offset: '0};
    end else if (!cce_sweep_done) begin
      cce_side_t next;
      next = cce_in;
      cce_in_valid <= 1'b1;
      if (cce_in_valid) begin
        next.offset++;
        if (int'(next.offset) >= int'(next.num_cces >> next.level)) begin
          next.offset = '0;
          next.index++;
          if (next.index == next.count[2:0] || next.count == 4'd8 && next.index == '0) begin
            next.index = '0;
            next.count++;
            if (int'(next.count) > MAX_CANDIDATES_PER_LEVEL) begin
              next.count = 4'd1;
              next.level++;
              if (int'(next.level) == NUM_LEVELS || int'(next.num_cces >> next.level) == 0) begin
                next.level = '0;
                next.num_cces++;
              end
            end
          end
        end
        if (int'(next.num_cces) > MAX_CCES) begin
          cce_sweep_done <= 1'b1;
          cce_in_valid   <= 1'b0;
        end else begin
          cce_sent++;
        end
      end else begin
        cce_sent++;
      end
      cce_in <= next;
    end else begin
      cce_in_valid <= 1'b0;
    end
  end

  // Hash every CORESET and slot against the model
  task automatic run_hash(string path);
    int fd;
    int cases;
    bit case_ok;
    string line;
    int coreset;
    int slot;
    int c_rnti;
    int num_cces;
    int y;
    int n_ci[NUM_CELLS];
    int want[NUM_CELLS][NUM_LEVELS];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    cases = 0;
    forever begin
      string tokens[$];
      int status;
      line   = "";
      status = $fgets(line, fd);
      if (status == 0) break;
      split(line, tokens);
      if (tokens.size() == 1 && tokens[0] == "end") break;
      if (tokens.size() != HASH_FIELDS || tokens[0] != "hash") begin
        $fatal(1, "unparsed hashing line: %s", line);
      end
      coreset = tokens[1].atoi();
      slot = tokens[2].atoi();
      c_rnti = tokens[3].atoi();
      num_cces = tokens[4].atoi();
      n_ci[0] = 0;
      for (int c = 1; c < NUM_CELLS; c++) begin
        n_ci[c] = tokens[4+c].atoi();
      end
      y = tokens[8].atoi();
      for (int c = 0; c < NUM_CELLS; c++) begin
        for (int j = 0; j < NUM_LEVELS; j++) begin
          want[c][j] = tokens[9+c*NUM_LEVELS+j].atoi();
        end
      end
      @(negedge clk);
      hash_start = 1'b1;
      hash_coreset = 2'(coreset);
      hash_slot = slot_t'(slot);
      hash_c_rnti = rnti_t'(c_rnti);
      hash_num_cces = cce_t'(num_cces);
      for (int c = 0; c < NUM_CELLS; c++) begin
        hash_n_ci[c] = n_ci_t'(n_ci[c]);
      end
      @(negedge clk);
      hash_start = 1'b0;
      for (int t = 0; t < HASH_TIMEOUT && !hash_done; t++) begin
        @(negedge clk);
      end
      case_ok = check(hash_done, "hash finished", hash_done, 1);
      for (int c = 0; c < NUM_CELLS; c++) begin
        for (int j = 0; j < NUM_LEVELS; j++) begin
          if (want[c][j] >= 0) begin
            string what;
            what = $sformatf("CORESET %0d slot %0d C-RNTI %0d", coreset, slot, c_rnti);
            what = {what, $sformatf(" N_CCE %0d level %0d", num_cces, j)};
            what = {what, $sformatf(" n_CI %0d (Y %0d)", n_ci[c], y)};
            case_ok &= check(
                int'(hash_offset[c][j]) == want[c][j], what, hash_offset[c][j], want[c][j]
            );
          end
        end
      end
      tally(case_ok);
      cases++;
    end
    $fclose(fd);
    $display("hashing: %0d cases", cases);
    if (cases == 0) begin
      tally(check(1'b0, "hashing cases read", 0, 1));
    end
  endtask

  initial begin
    string hash_path;
    if (!$value$plusargs("hash=%s", hash_path)) begin
      $fatal(1, "no +hash file given");
    end
    mod_sweep = 1'b0;
    mod_sweep_done = 1'b0;
    cce_sweep = 1'b0;
    cce_sweep_done = 1'b0;
    hash_start = 1'b0;
    hash_coreset = '0;
    hash_slot = '0;
    hash_c_rnti = '0;
    hash_num_cces = '0;
    hash_n_ci = '0;
    order_failures = 0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    $display("remainder: every span 1 to %0d, every value 0 to %0d", MAX_CCES, VALUE_MAX);
    $display("first CCE: every N_CCE 1 to %0d, level, count 1 to 8, index and offset", MAX_CCES);
    mod_sweep = 1'b1;
    cce_sweep = 1'b1;
    wait (mod_sweep_done && cce_sweep_done);
    repeat (10) @(negedge clk);
    tally(check(mod_checked == mod_sent, "remainder results", mod_checked, mod_sent));
    tally(check(cce_checked == cce_sent, "first CCE results", cce_checked, cce_sent));
    tally(check(order_failures == 0 && mod_queue.size() == 0 && cce_queue.size() == 0,
                "results in the order sent", order_failures, 0));
    for (int unsigned n = 1; n <= MAX_CCES; n++) begin
      tally(!span_bad[n]);
      tally(!cce_bad[n]);
    end
    $display("remainder: %0d values checked, first CCE: %0d cases checked", mod_checked,
             cce_checked);

    run_hash(hash_path);

    $display("%0d single values wrong; one check per span, per CCE count and per hashing case",
             value_failures);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "arithmetic test failed");
    end
    $finish;
  end

endmodule
