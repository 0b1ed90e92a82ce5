// Candidate generator testbench

module tb_cand_gen;
  import plw_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 5000;
  localparam int unsigned LIST_BUDGET = 400;
  localparam int unsigned RESET_CYCLES = 5;

  typedef struct {
    bit reset;
    int delay;
    bit marker;
    bit wake_changed;
    bit flushed;
    bit measure;
    int bank;
    int queue_gap;
    plw_occ_cmd_t cmd;
  } entry_t;

  typedef struct {
    int cand_percent;
    int occ_percent;
    plw_occ_status_e status;
    plw_cmd_error_e error;
    int raw_count;
    int distinct_count;
    bit hist_clear;
    int epoch;
    c_init_t c_init_common;
    c_init_t c_init_ue;
    int list_log2;
    int row_stride;
    int num_cces;
    bit flushed;
    bit measure;
    plw_occ_cmd_t cmd;
    int first_cand;
  } expect_t;

  logic clk;
  logic rst_n;
  logic queue_valid;
  plw_queue_entry_t queue_entry;
  logic queue_ready;
  plw_cfg_t cfg;
  epoch_t epoch;
  logic cand_valid;
  plw_cand_t cand;
  logic cand_ready;
  logic occ_valid;
  plw_occ_info_t occ;
  logic occ_ready;

  entry_t entries[$];
  plw_cfg_t banks[$];
  expect_t expects[$];
  plw_cand_t cands[$];

  longint unsigned cycle;
  longint unsigned last_progress;
  int entry_idx;
  int reset_left;
  int resets;
  int discarded;
  int reset_violations;
  int first_cycle_pops;
  int second_cycle_pops;
  int late_pops;
  bit first_cycle;
  bit second_cycle;
  int gap_left;
  int expect_idx;
  int cand_pos;
  int passed;
  int failed;
  bit command_ok;
  longint unsigned pop_cycle[$];
  longint unsigned first_valid_cycle;
  bit first_valid_seen;
  int cand_stalls;
  int occ_stalls;

  plw_cand_gen u_dut (
    .clk_i        (clk),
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
    .occ_o        (occ),
    .occ_ready_i  (occ_ready)
  );

  // Read the vector file
  function automatic void load(string path);
    int fd;
    string line;
    string keyword;
    plw_cfg_t shadow;
    int cand_percent;
    int occ_percent;
    int queue_gap;
    int f[20];

    shadow = '0;
    cand_percent = 100;
    occ_percent = 100;
    queue_gap = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    forever begin
      string tokens[$];
      int status;
      line   = "";
      status = $fgets(line, fd);
      if (status == 0) break;
      split(line, tokens);
      if (tokens.size() == 0) continue;
      keyword = tokens[0];
      if (tokens.size() != line_width(keyword)) begin
        $fatal(1, "unparsed vector line: %s", line);
      end
      f = '{default: 0};
      for (int i = 1; i < tokens.size(); i++) begin
        f[i-1] = tokens[i].atoi();
      end
      case (keyword)
        "cfg": begin
          shadow.numerology = 2'(f[0]);
          shadow.list_size = 4'(f[1]);
          shadow.cell_id = 10'(f[2]);
          shadow.c_rnti = 16'(f[3]);
          shadow.wake.enable = f[4][0];
          shadow.wake.budget = 4'(f[5]);
          shadow.wake.default_wake = f[6][0];
          shadow.cores = core_count_t'(f[7]);
        end
        "cell": begin
          shadow.sched_cell[f[0]].configured = f[1][0];
          shadow.sched_cell[f[0]].n_ci = n_ci_t'(f[2]);
        end
        "cs": begin
          shadow.coreset[f[0]].enable = f[1][0];
          shadow.coreset[f[0]].num_groups = 6'(f[2]);
          shadow.coreset[f[0]].duration = 2'(f[3]);
          shadow.coreset[f[0]].interleaved = f[4][0];
          shadow.coreset[f[0]].bundle_size = 3'(f[5]);
          shadow.coreset[f[0]].interleaver_size = 3'(f[6]);
          shadow.coreset[f[0]].shift_index = 9'(f[7]);
          shadow.coreset[f[0]].scrambling_id_valid = f[8][0];
          shadow.coreset[f[0]].scrambling_id = 16'(f[9]);
        end
        "ss": begin
          shadow.search_space[f[0]].enable = f[1][0];
          shadow.search_space[f[0]].coreset = 2'(f[2]);
          shadow.search_space[f[0]].common = f[3][0];
          shadow.search_space[f[0]].wake_up = f[4][0];
          shadow.search_space[f[0]].class_mask = class_mask_t'(f[5]);
          shadow.search_space[f[0]].rnti_mask = 8'(f[6]);
          for (int j = 0; j < NUM_LEVELS; j++) begin
            shadow.search_space[f[0]].num_candidates[j] = 4'(f[7+j]);
          end
        end
        "sscell": begin
          shadow.ss_cell[f[0]][f[1]].configured = f[2][0];
          shadow.ss_cell[f[0]][f[1]].class_mask = class_mask_t'(f[3]);
          for (int j = 0; j < NUM_LEVELS; j++) begin
            shadow.ss_cell[f[0]][f[1]].num_candidates[j] = 4'(f[4+j]);
          end
        end
        "class": begin
          shadow.size_class[f[0]].payload_size = 8'(f[1]);
          shadow.size_class[f[0]].rnti_mask = 8'(f[2]);
          shadow.size_class[f[0]].wake_position = 8'(f[3]);
          shadow.size_class[f[0]].dormancy_bits = 3'(f[4]);
          for (int k = 0; k < NUM_FIELDS; k++) begin
            shadow.size_class[f[0]].fields[k].offset = 8'(f[5+2*k]);
            shadow.size_class[f[0]].fields[k].width  = 6'(f[6+2*k]);
          end
          shadow.size_class[f[0]].cif_valid = f[13][0];
          shadow.size_class[f[0]].cif_position = 8'(f[14]);
        end
        "rnti": begin
          shadow.rnti[f[0]].enable  = f[1][0];
          shadow.rnti[f[0]].ps_rnti = f[2][0];
          shadow.rnti[f[0]].value   = 16'(f[3]);
        end
        "ready": begin
          cand_percent = f[0];
          occ_percent = f[1];
          queue_gap = f[2];
        end
        "reset": begin
          entry_t entry;
          entry = '{default: 0};
          entry.reset = 1'b1;
          entry.delay = f[0];
          entries.push_back(entry);
        end
        "marker": begin
          entry_t entry;
          entry = '{default: 0};
          entry.marker = 1'b1;
          entry.wake_changed = f[0][0];
          entry.bank = banks.size();
          entry.queue_gap = queue_gap;
          banks.push_back(shadow);
          entries.push_back(entry);
        end
        "cmd": begin
          entry_t  entry;
          expect_t exp;
          entry = '{default: 0};
          entry.flushed = f[0][0];
          entry.cmd.tag = 8'(f[1]);
          entry.cmd.slot = 7'(f[2]);
          entry.cmd.coreset = 2'(f[3]);
          entry.cmd.search_space_mask = 10'(f[4]);
          entry.cmd.cell_mask = cell_mask_t'(f[5]);
          entry.cmd.llr_base = 10'(f[6]);
          entry.cmd.wake_occasion = f[7][0];
          entry.cmd.window_last = f[8][0];
          entry.cmd.window_tag = 8'(f[9]);
          entry.measure = f[10][0];
          entry.queue_gap = queue_gap;
          entries.push_back(entry);
          exp = '{default: 0, status: OCC_OK, error: CMD_ERR_NONE};
          exp.cmd = entry.cmd;
          exp.flushed = entry.flushed;
          exp.measure = entry.measure;
          exp.cand_percent = cand_percent;
          exp.occ_percent = occ_percent;
          exp.first_cand = cands.size();
          expects.push_back(exp);
        end
        "info": begin
          expects[$].status = plw_occ_status_e'(f[0]);
          expects[$].error = plw_cmd_error_e'(f[1]);
          expects[$].raw_count = f[2];
          expects[$].distinct_count = f[3];
          expects[$].hist_clear = f[4][0];
          expects[$].epoch = f[5];
          expects[$].c_init_common = c_init_t'(f[6]);
          expects[$].c_init_ue = c_init_t'(f[7]);
          expects[$].list_log2 = f[8];
          expects[$].row_stride = f[9];
          expects[$].num_cces = f[10];
        end
        "cand": begin
          plw_cand_t entry;
          entry.raw_idx = 7'(f[0]);
          entry.kind = plw_cand_kind_e'(f[1]);
          entry.dup_of = 7'(f[2]);
          entry.ss_idx = 4'(f[3]);
          entry.ss_mask = 10'(f[4]);
          entry.al_log2 = 3'(f[5]);
          entry.m = 3'(f[6]);
          entry.size_class = class_idx_t'(f[7]);
          entry.first_cce = 8'(f[8]);
          entry.rnti_mask = 8'(f[9]);
          entry.ue_scrambling = f[10][0];
          entry.wake = f[11][0];
          entry.cell_entry = cell_idx_t'(f[12]);
          entry.cell_mask = cell_mask_t'(f[13]);
          cands.push_back(entry);
        end
        "end":   break;
        default: $fatal(1, "unparsed vector line: %s", line);
      endcase
    end
    $fclose(fd);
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

  function automatic int line_width(string keyword);
    case (keyword)
      "cfg": return 9;
      "cell": return 4;
      "cs": return 11;
      "ss": return 13;
      "sscell": return 10;
      "class": return 16;
      "rnti": return 5;
      "ready": return 4;
      "marker": return 2;
      "reset": return 2;
      "cmd": return 12;
      "info": return 12;
      "cand": return 15;
      "end": return 1;
      default: return -1;
    endcase
  endfunction

  function automatic string cand_text(plw_cand_t c);
    string text;
    text = $sformatf("raw %0d kind %0d dup_of %0d ss %0d", c.raw_idx, c.kind, c.dup_of, c.ss_idx);
    text = {
      text, $sformatf(" mask %03h al %0d m %0d class %0d", c.ss_mask, c.al_log2, c.m, c.size_class)
    };
    text = {text, $sformatf(" cell %0d cells %h", c.cell_entry, c.cell_mask)};
    text = {text, $sformatf(" cce %0d rnti %02h", c.first_cce, c.rnti_mask)};
    return {text, $sformatf(" ue %0d wake %0d", c.ue_scrambling, c.wake)};
  endfunction

  function automatic void mismatch(string what);
    if (command_ok) begin
      $display("[%0d] command %0d (tag %0d): %s", cycle, expect_idx, expects[expect_idx].cmd.tag,
               what);
    end
    command_ok = 1'b0;
  endfunction

  // Compare the occasion information
  function automatic void check_info(expect_t exp);
    plw_coreset_cfg_t cs;
    if (occ.cmd != exp.cmd) mismatch("command differs");
    if (occ.status != exp.status) begin
      mismatch($sformatf("status %0d, want %0d", occ.status, exp.status));
    end
    if (occ.error != exp.error) mismatch($sformatf("error %0d, want %0d", occ.error, exp.error));
    if (int'(occ.raw_count) != exp.raw_count) begin
      mismatch($sformatf("raw count %0d, want %0d", occ.raw_count, exp.raw_count));
    end
    if (int'(occ.distinct_count) != exp.distinct_count) begin
      mismatch($sformatf("decodes %0d, want %0d", occ.distinct_count, exp.distinct_count));
    end
    if (occ.hist_clear != exp.hist_clear) begin
      mismatch($sformatf("hist_clear %0d, want %0d", occ.hist_clear, exp.hist_clear));
    end
    if (int'(occ.epoch) != exp.epoch) begin
      mismatch($sformatf("epoch %0d, want %0d", occ.epoch, exp.epoch));
    end
    if (exp.status != OCC_OK) return;
    cs = cfg.coreset[occ.cmd.coreset];
    if (occ.c_init_common != exp.c_init_common) mismatch("c_init_common differs");
    if (occ.c_init_ue != exp.c_init_ue) mismatch("c_init_ue differs");
    if (int'(occ.list_log2) != exp.list_log2) mismatch("list_log2 differs");
    if (int'(occ.geom.row_stride) != exp.row_stride) begin
      mismatch($sformatf("row stride %0d, want %0d", occ.geom.row_stride, exp.row_stride));
    end
    if (int'(occ.geom.num_cces) != exp.num_cces) begin
      mismatch($sformatf("CCE count %0d, want %0d", occ.geom.num_cces, exp.num_cces));
    end
    if (occ.geom.num_groups != cs.num_groups || occ.geom.duration != cs.duration
        || occ.geom.interleaved != cs.interleaved || occ.geom.bundle_size != cs.bundle_size
        || occ.geom.interleaver_size != cs.interleaver_size || occ.geom.shift_index != cs.shift_index) begin
      mismatch("geometry differs from the CORESET configuration");
    end
    if (occ.size_class != cfg.size_class || occ.rnti != cfg.rnti || occ.wake != cfg.wake) begin
      mismatch("class, RNTI or wake configuration differs");
    end
    if (occ.cores != cfg.cores) begin
      mismatch($sformatf("core count %0d, want %0d", occ.cores, cfg.cores));
    end
    if (occ.n_ci[0] != '0 || occ.n_ci[1] != cfg.sched_cell[1].n_ci
        || occ.n_ci[2] != cfg.sched_cell[2].n_ci || occ.n_ci[3] != cfg.sched_cell[3].n_ci) begin
      mismatch("n_CI table differs from the cell table");
    end
  endfunction

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors file given");
    end
    load(path);
    $display("loaded %0d queue entries, %0d commands, %0d candidates", entries.size(),
             expects.size(), cands.size());
    if (expects.size() == 0) begin
      $fatal(1, "no commands in %s", path);
    end
  end

  // Start in reset with a falling edge, so the flops are reset before the first clock
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  initial begin
    reset_left = RESET_CYCLES;
    queue_valid = 1'b0;
    entry_idx = 0;
    gap_left = 0;
    expect_idx = 0;
    cand_pos = 0;
    command_ok = 1'b1;
    first_valid_seen = 1'b0;
  end

  // Count cycles and watch for progress
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cycle - last_progress > WATCHDOG_CYCLES) begin
      $display("watchdog: no handshake for %0d cycles at command %0d", WATCHDOG_CYCLES, expect_idx);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic present(int idx);
    queue_valid <= 1'b1;
    queue_entry.marker <= entries[idx].marker;
    queue_entry.wake_changed <= entries[idx].wake_changed;
    queue_entry.flushed <= entries[idx].flushed;
    queue_entry.cmd <= entries[idx].cmd;
  endtask

  // Drive reset, the queue and the active configuration
  always @(posedge clk) begin
    bit popped;
    popped = rst_n && queue_valid && queue_ready;

    // Follow the entry offered in the first cycle after reset, which the queue ready takes
    // by the second cycle because it rises one edge after release
    if (popped && first_cycle) begin
      first_cycle_pops++;
    end
    if (second_cycle && popped) begin
      second_cycle_pops++;
    end else if (second_cycle && queue_valid) begin
      $display("[%0d] entry offered in the first cycle after reset not taken in the second",
               cycle);
      late_pops++;
    end
    second_cycle = first_cycle && queue_valid && !popped;
    first_cycle = 1'b0;
    if (popped) begin
      last_progress <= cycle;
      if (entries[entry_idx].marker) begin
        cfg   <= banks[entries[entry_idx].bank];
        epoch <= epoch + 1'b1;
      end else begin
        pop_cycle.push_back(cycle);
      end
      entry_idx++;
      gap_left = 0;
      if (entry_idx < entries.size()) begin
        gap_left = entries[entry_idx].reset ? entries[entry_idx].delay :
            $urandom_range(0, entries[entry_idx].queue_gap);
      end
    end
    if (!rst_n) begin
      queue_valid <= 1'b0;
      cfg <= '0;
      epoch <= '0;
      reset_left--;
      if (reset_left <= 0) begin
        rst_n <= 1'b1;
        first_cycle = 1'b1;
        if (entry_idx < entries.size() && !entries[entry_idx].reset) begin
          present(entry_idx);
        end
      end
    end else if (!queue_valid || popped) begin
      queue_valid <= 1'b0;
      if (gap_left > 0) begin
        gap_left--;
      end else if (entry_idx < entries.size() && entries[entry_idx].reset) begin
        $display("[%0d] reset during command %0d", cycle, expect_idx);
        rst_n <= 1'b0;
        reset_left = RESET_CYCLES;
        resets++;
        entry_idx++;
      end else if (entry_idx < entries.size()) begin
        present(entry_idx);
      end
    end
  end

  // Check the outputs in reset
  always @(posedge clk) begin
    if (!rst_n && (cand_valid || occ_valid)) begin
      $display("[%0d] output valid during reset", cycle);
      reset_violations++;
    end
  end

  // Check the candidate and occasion streams
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_ready <= 1'b0;
      occ_ready  <= 1'b0;
      if (expect_idx < pop_cycle.size()) begin
        $display("[%0d] command %0d (tag %0d) discarded by reset after %0d candidates", cycle,
                 expect_idx, expects[expect_idx].cmd.tag, cand_pos);
        discarded++;
        expect_idx++;
      end
      cand_pos = 0;
      command_ok = 1'b1;
      first_valid_seen = 1'b0;
    end else if (expect_idx < expects.size()) begin
      if (cand_valid && !first_valid_seen) begin
        first_valid_seen  = 1'b1;
        first_valid_cycle = cycle;
      end
      if (cand_valid && !cand_ready) cand_stalls++;
      if (occ_valid && !occ_ready) occ_stalls++;
      if (cand_valid && cand_ready) begin
        last_progress <= cycle;
        if (cand_pos >= expects[expect_idx].raw_count) begin
          mismatch($sformatf("extra candidate %s", cand_text(cand)));
        end else begin
          plw_cand_t want;
          want = cands[expects[expect_idx].first_cand+cand_pos];
          if (cand != want) begin
            mismatch($sformatf("candidate %0d", cand_pos));
            $display("    got  %s", cand_text(cand));
            $display("    want %s", cand_text(want));
          end
        end
        cand_pos++;
      end
      if (occ_valid && occ_ready) begin
        last_progress <= cycle;
        if (cand_valid && cand_ready) begin
          mismatch("candidate and occasion handshake in one cycle");
        end
        if (cand_pos != expects[expect_idx].raw_count) begin
          mismatch($sformatf("%0d candidates, want %0d", cand_pos, expects[expect_idx].raw_count));
        end
        check_info(expects[expect_idx]);
        if (expects[expect_idx].measure) begin
          longint unsigned list_ready;
          longint unsigned info_done;
          list_ready = first_valid_cycle - pop_cycle[expect_idx];
          info_done  = cycle - pop_cycle[expect_idx];
          $display("measured: %0d candidates, %0d decodes, cell mask %b",
                   expects[expect_idx].raw_count, expects[expect_idx].distinct_count,
                   expects[expect_idx].cmd.cell_mask);
          $display("  list ready %0d cycles after the pop, budget %0d", list_ready, LIST_BUDGET);
          $display("  information accepted %0d cycles after the pop", info_done);
          if (list_ready > LIST_BUDGET || info_done > LIST_BUDGET) begin
            mismatch("list budget exceeded");
          end
        end
        if (command_ok) begin
          passed++;
        end else begin
          failed++;
        end
        if (expect_idx % 100 == 0) begin
          $display("[%0d] command %0d done, %0d passed, %0d failed", cycle, expect_idx, passed,
                   failed);
        end
        expect_idx++;
        cand_pos = 0;
        command_ok = 1'b1;
        first_valid_seen = 1'b0;
      end
      if (expect_idx < expects.size()) begin
        cand_ready <= $urandom_range(1, 100) <= expects[expect_idx].cand_percent;
        occ_ready  <= $urandom_range(1, 100) <= expects[expect_idx].occ_percent;
      end
    end else begin
      $display("candidate stalls %0d, information stalls %0d, %0d cycles", cand_stalls, occ_stalls,
               cycle);
      if (cand_stalls == 0 || occ_stalls == 0) begin
        $display("backpressure was never applied");
        failed++;
      end
      $display("%0d resets, %0d commands discarded by them", resets, discarded);
      $display("%0d entries taken in the first cycle after reset, %0d in the second",
               first_cycle_pops, second_cycle_pops);
      if (first_cycle_pops + second_cycle_pops == 0) begin
        $display("no entry offered in the first cycle after reset was taken");
        failed++;
      end
      if (late_pops != 0) begin
        failed++;
      end
      if (reset_violations != 0) begin
        failed++;
      end
      if (resets != 0 && discarded == 0) begin
        $display("no reset landed in the middle of a command");
        failed++;
      end
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) begin
        $fatal(1, "candidate generator test failed");
      end
      $finish;
    end
  end

endmodule
