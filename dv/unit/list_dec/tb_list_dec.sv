// List decoder, sorter and CRC check testbench

module tb_list_dec #(
  parameter int unsigned CRC_QUEUE_DEPTH = 4,
  parameter int unsigned LIST_MAX = plw_pkg::LIST_SIZE_MAX
);

  import plw_pkg::*;
  import plw_dec_pkg::*;

  localparam int unsigned CANDIDATES = 2 * LIST_MAX;
  localparam int unsigned TRIAL_WATCHDOG = 20000;
  localparam int unsigned ABORT_BOUND = 16;
  localparam int unsigned WORST_BUDGET = 1250;
  localparam int unsigned INSTR_FIELDS = 5;
  localparam string CODE_PREFIX = "code_";

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Context pool of two, handed to the decoder oldest first
  logic                [              1:0] ctx_valid;
  plw_ctx_info_t       [              1:0] ctx_info;
  logic                                    ctx_head;
  logic                                    ctx_release;
  logic                                    llr_rd_en;
  logic                [CTX_ROW_WIDTH-1:0] llr_rd_addr;
  llr_t                [LLRS_PER_BEAT-1:0] llr_rd_data;
  logic                                    pi_rd_en;
  logic                [              7:0] pi_rd_addr;
  logic                [              7:0] pi_rd_data;
  logic                [NUM_OCC_BANKS-1:0] aborted;
  logic                                    outcome_valid;
  plw_outcome_t                            outcome;
  logic                                    outcome_ready;
  logic                                    busy;

  // Sorter and CRC check inside the core
  logic                                    sort_valid;
  logic                [   CANDIDATES-1:0] sort_cand_valid;
  pm_t                 [   CANDIDATES-1:0] sort_metric;
  path_count_t                             sort_keep;
  logic                                    sort_out_valid;
  logic                [     LIST_MAX-1:0] sort_survivor_valid;
  cand_t               [     LIST_MAX-1:0] sort_survivor;
  pm_t                 [     LIST_MAX-1:0] sort_survivor_metric;
  logic                                    crc_start;
  logic                                    crc_clear;
  payload_len_t                            crc_payload_size;
  bit_idx_t                                crc_k;
  rnti_mask_t                              crc_rnti_mask;
  rnti_t               [    NUM_RNTIS-1:0] crc_rnti_value;
  logic                                    crc_pi_rd_en;
  logic                [              7:0] crc_pi_rd_addr;
  logic                [              7:0] crc_pi_rd_data;
  logic                                    crc_event_valid;
  plw_dec_event_t                          crc_event;
  logic                                    crc_event_ready;
  logic                                    crc_early_stop;
  logic                                    crc_result_valid;
  plw_dec_crc_result_t                     crc_result;

  plw_dec_core #(
    .LIST_MAX       (LIST_MAX),
    .CRC_QUEUE_DEPTH(CRC_QUEUE_DEPTH)
  ) u_core (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .ctx_valid_i      (ctx_valid[ctx_head]),
    .ctx_info_i       (ctx_info[ctx_head]),
    .ctx_release_o    (ctx_release),
    .ctx_llr_rd_en_o  (llr_rd_en),
    .ctx_llr_rd_addr_o(llr_rd_addr),
    .ctx_llr_rd_data_i(llr_rd_data),
    .ctx_pi_rd_en_o   (pi_rd_en),
    .ctx_pi_rd_addr_o (pi_rd_addr),
    .ctx_pi_rd_data_i (pi_rd_data),
    .aborted_i        (aborted),
    .outcome_valid_o  (outcome_valid),
    .outcome_o        (outcome),
    .outcome_ready_i  (outcome_ready),
    .busy_o           (busy)
  );

  // Watch the decoder, sorter and CRC check inside the core
  assign sort_valid           = u_core.sort_valid;
  assign sort_cand_valid      = u_core.sort_cand_valid;
  assign sort_metric          = u_core.sort_metric;
  assign sort_keep            = u_core.sort_keep;
  assign sort_out_valid       = u_core.sort_out_valid;
  assign sort_survivor_valid  = u_core.sort_survivor_valid;
  assign sort_survivor        = u_core.sort_survivor;
  assign sort_survivor_metric = u_core.sort_survivor_metric;
  assign crc_start            = u_core.crc_start;
  assign crc_clear            = u_core.crc_clear;
  assign crc_payload_size     = u_core.crc_payload_size;
  assign crc_k                = u_core.crc_k;
  assign crc_rnti_mask        = u_core.crc_rnti_mask;
  assign crc_rnti_value       = u_core.crc_rnti_value;
  assign crc_pi_rd_en         = u_core.crc_pi_rd_en;
  assign crc_pi_rd_addr       = u_core.crc_pi_rd_addr;
  assign crc_pi_rd_data       = u_core.crc_pi_rd_data;
  assign crc_event_valid      = u_core.crc_event_valid;
  assign crc_event            = u_core.crc_event;
  assign crc_event_ready      = u_core.crc_event_ready;
  assign crc_early_stop       = u_core.crc_early_stop;
  assign crc_result_valid     = u_core.crc_result_valid;
  assign crc_result           = u_core.crc_result;

  // Trials read from the vector file
  typedef struct {
    string              label;
    int                 tag;
    int                 cand;
    int                 payload;
    int                 k;
    int                 n_log2;
    int                 list_log2;
    int                 rnti_mask;
    int                 rnti[NUM_RNTIS];
    int                 abort_delay;
    int                 bank;
    int                 abort_bank;
    int                 retire;
    int                 abort_at_stop;
    int                 result;
    int                 rnti_idx;
    int                 metric;
    int                 selections;
    int                 cost;
    int                 sched_first;
    int                 sched_count;
    logic [N_MAX-1:0]   frozen;
    logic [K_MAX*8-1:0] pi;
    logic [N_MAX*8-1:0] llr;
    info_bits_t         bits;
    int                 final_count;
    int                 final_metric[LIST_MAX];
    info_bits_t         final_bits  [LIST_MAX];
  } trial_t;

  trial_t trials        [$];
  int     sched_fields  [$];
  int     passed;
  int     failed;
  longint cycle;
  int     seed;
  int     ready_percent;
  int     worst_cycles  [4];

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // End the run when a wait passes the trial watchdog, so that a stuck handshake fails it
  function automatic void watchdog(int elapsed, string what);
    if (elapsed > TRIAL_WATCHDOG) begin
      check(1'b0, $sformatf("%s within %0d cycles", what, TRIAL_WATCHDOG));
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  endfunction

  task automatic read_vectors(string path);
    int     fd;
    int     code;
    string  kind;
    trial_t trial;
    int     field;
    bit     has_sched;
    bit     has_final;
    int     tables;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $display("0 passed, 1 failed");
      $finish;
    end
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) begin
        break;
      end
      if (kind == "T") begin
        code = $fscanf(
            fd,
            "%s %d %d %d %d %d %d %d",
            trial.label,
            trial.tag,
            trial.cand,
            trial.payload,
            trial.k,
            trial.n_log2,
            trial.list_log2,
            trial.rnti_mask
        );
        for (int r = 0; r < NUM_RNTIS; r++) begin
          code += $fscanf(fd, "%d", trial.rnti[r]);
        end
        code += $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d",
            trial.abort_delay,
            trial.bank,
            trial.abort_bank,
            trial.retire,
            trial.abort_at_stop,
            trial.result,
            trial.rnti_idx,
            trial.metric,
            trial.selections
        );
        if (code != 25) begin
          $display("FAIL unparsed trial line in %s", path);
          failed++;
        end
        if ((1 << trial.list_log2) > LIST_MAX) begin
          $display("FAIL %s has list size %0d on a build with LIST_MAX %0d", trial.label,
                   1 << trial.list_log2, LIST_MAX);
          failed++;
        end
        has_sched = 1'b0;
        has_final = 1'b0;
        tables = 0;
        trial.final_count = 0;
      end else if (kind == "Q") begin
        code = $fscanf(fd, "%d", trial.final_count);
        if (code != 1 || trial.final_count < 0 || trial.final_count > LIST_MAX) begin
          $display("FAIL unparsed final list of %s", trial.label);
          failed++;
          trial.final_count = 0;
        end
        for (int p = 0; p < trial.final_count; p++) begin
          code += $fscanf(fd, "%d", trial.final_metric[p]);
        end
        for (int p = 0; p < trial.final_count; p++) begin
          code += $fscanf(fd, "%h", trial.final_bits[p]);
        end
        if (code != 1 + 2 * trial.final_count) begin
          $display("FAIL unparsed final list of %s", trial.label);
          failed++;
        end
        has_final = 1'b1;
      end else if (kind == "S") begin
        code = $fscanf(fd, "%d %d", trial.cost, trial.sched_count);
        trial.sched_first = sched_fields.size();
        for (int i = 0; i < INSTR_FIELDS * trial.sched_count; i++) begin
          code += $fscanf(fd, "%d", field);
          sched_fields.push_back(field);
        end
        if (code != 2 + INSTR_FIELDS * trial.sched_count) begin
          $display("FAIL unparsed schedule of %s", trial.label);
          failed++;
        end
        has_sched = 1'b1;
      end else if (kind inside {"F", "P", "L"}) begin
        case (kind)
          "F": code = $fscanf(fd, "%h", trial.frozen);
          "P": code = $fscanf(fd, "%h", trial.pi);
          default: code = $fscanf(fd, "%h", trial.llr);
        endcase
        if (code != 1) begin
          $display("FAIL unparsed %s line of %s", kind, trial.label);
          failed++;
        end
        tables++;
      end else if (kind == "B") begin
        code = $fscanf(fd, "%h", trial.bits);
        if (code != 1) begin
          $display("FAIL unparsed B line of %s", trial.label);
          failed++;
        end
        if (!has_sched) begin
          $display("FAIL %s has no schedule", trial.label);
          failed++;
        end
        if (!has_final) begin
          $display("FAIL %s has no final list", trial.label);
          failed++;
        end
        if (tables != 3) begin
          $display("FAIL %s has %0d of its frozen, interleaver and LLR lines", trial.label, tables);
          failed++;
        end
        trials.push_back(trial);
      end else begin
        $display("FAIL unknown record %s", kind);
        failed++;
      end
    end
    $fclose(fd);
  endtask

  function automatic plw_ctx_info_t context_info(trial_t trial);
    plw_ctx_info_t info;
    info = '0;
    info.trial.occ_tag = occ_tag_t'(trial.tag);
    info.trial.occ_bank = occ_bank_t'(trial.bank);
    info.trial.cand_idx = cand_idx_t'(trial.cand);
    info.trial.payload_size = payload_len_t'(trial.payload);
    info.trial.list_log2 = 2'(trial.list_log2);
    info.trial.rnti_mask = rnti_mask_t'(trial.rnti_mask);
    for (int r = 0; r < NUM_RNTIS; r++) begin
      info.trial.rnti_value[r] = rnti_t'(trial.rnti[r]);
    end
    info.n_log2 = 4'(trial.n_log2);
    info.k = 8'(trial.k);
    info.frozen = trial.frozen;
    return info;
  endfunction

  // Context memories and their read ports, one cycle latency
  logic [N_MAX*8-1:0] ctx_llr[2];
  logic [K_MAX*8-1:0] ctx_pi [2];

  always_ff @(posedge clk) begin
    if (llr_rd_en) begin
      llr_rd_data <= ctx_llr[ctx_head][int'(llr_rd_addr)*LLR_BEAT_WIDTH+:LLR_BEAT_WIDTH];
    end else begin
      llr_rd_data <= 'x;
    end
    if (pi_rd_en) begin
      pi_rd_data <= ctx_pi[ctx_head][int'(pi_rd_addr)*8+:8];
    end else begin
      pi_rd_data <= 'x;
    end
  end

  // Count cycles in which the CRC queue holds the decoder back, and selections per trial
  longint queue_stalls;
  int     selections;

  always @(posedge clk) begin
    if (busy !== 1'b1) begin
      selections <= 0;
    end else if (sort_out_valid === 1'b1) begin
      selections <= selections + 1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n === 1'b1 && crc_event_valid === 1'b1 && crc_event_ready === 1'b0) begin
      queue_stalls <= queue_stalls + 1;
    end
  end

  // Record the walker's instructions as the decoder takes them, from each trial start
  plw_dec_instr_t seen_instr[$];

  always @(posedge clk) begin
    if (rst_n !== 1'b1 || u_core.u_list_dec.u_sched.start_i === 1'b1) begin
      seen_instr.delete();
    end else if (u_core.u_list_dec.u_sched.instr_valid_o === 1'b1
                 && u_core.u_list_dec.u_sched.instr_ready_i === 1'b1) begin
      seen_instr.push_back(u_core.u_list_dec.u_sched.instr_o);
    end
  end

  // Count the cycles of a trial in which the CRC check holds the decoder
  int crc_holds;
  bit finish_sent;

  always @(posedge clk) begin
    if (busy !== 1'b1) begin
      crc_holds   <= 0;
      finish_sent <= 1'b0;
    end else begin
      if ((crc_event_valid === 1'b1 && crc_event_ready !== 1'b1)
          || (finish_sent && crc_result_valid !== 1'b1)) begin
        crc_holds <= crc_holds + 1;
      end
      if (crc_event_valid === 1'b1 && crc_event_ready === 1'b1 && crc_event.kind == EV_FINISH) begin
        finish_sent <= 1'b1;
      end
    end
  end

  // Model instruction codes: f, g, Rate-0, Rate-1, repetition, SPC, end
  function automatic int walker_op_code(plw_dec_op_e op);
    case (op)
      OP_F: return 0;
      OP_G: return 1;
      OP_RATE0: return 2;
      OP_RATE1: return 3;
      OP_REP: return 4;
      OP_SPC: return 5;
      OP_END: return 6;
      default: return -1;
    endcase
  endfunction

  function automatic bit field_matches(int expected, int seen);
    return expected < 0 || expected == seen;
  endfunction

  function automatic string fields_text(int fields[INSTR_FIELDS]);
    string text;
    text = "";
    foreach (fields[f]) begin
      text = {text, $sformatf(" %0d", fields[f])};
    end
    return text;
  endfunction

  // Compare the walk with the model's schedule, or with its start when the trial stopped early
  function automatic void check_walk(trial_t trial, bit whole);
    int    base;
    int    seen       [INSTR_FIELDS];
    int    expected   [INSTR_FIELDS];
    string difference;
    difference = "";
    for (int i = 0; i < seen_instr.size() && i < trial.sched_count && difference == ""; i++) begin
      base = trial.sched_first + INSTR_FIELDS * i;
      seen = '{
          walker_op_code(seen_instr[i].op),
          int'(seen_instr[i].stage),
          int'(seen_instr[i].up_stage),
          int'(seen_instr[i].last),
          int'(seen_instr[i].k_start)
      };
      for (int f = 0; f < INSTR_FIELDS; f++) begin
        expected[f] = sched_fields[base+f];
      end
      for (int f = 0; f < INSTR_FIELDS; f++) begin
        if (!field_matches(expected[f], seen[f])) begin
          difference = {
            $sformatf("instruction %0d (op stage up last k): model", i),
            fields_text(expected),
            ", walker",
            fields_text(seen)
          };
          break;
        end
      end
    end
    if (difference == "" && (seen_instr.size() > trial.sched_count
                             || (whole && seen_instr.size() != trial.sched_count))) begin
      difference = $sformatf("its end, %0d instructions against the model's %0d", seen_instr.size(),
                             trial.sched_count);
    end
    if (difference != "") begin
      $display("  walker differs from the model schedule at %s", difference);
    end
    check(difference == "", $sformatf("%s walker stream", trial.label));
  endfunction

  // Longest code trial, largest model bound and most CRC holds per list size
  int    code_trials          [4];
  int    code_longest         [4];
  string code_longest_label   [4];
  int    code_longest_cost    [4];
  int    code_longest_holds   [4];
  int    code_costliest       [4];
  string code_costliest_label [4];
  int    code_most_holds      [4];
  string code_most_holds_label[4];

  function automatic void record_code(trial_t trial, int elapsed, int holds);
    int l;
    l = trial.list_log2;
    code_trials[l]++;
    if (elapsed > code_longest[l]) begin
      code_longest[l] = elapsed;
      code_longest_label[l] = trial.label;
      code_longest_cost[l] = trial.cost;
      code_longest_holds[l] = holds;
    end
    if (trial.cost > code_costliest[l]) begin
      code_costliest[l] = trial.cost;
      code_costliest_label[l] = trial.label;
    end
    if (holds > code_most_holds[l]) begin
      code_most_holds[l] = holds;
      code_most_holds_label[l] = trial.label;
    end
    check(elapsed <= WORST_BUDGET, $sformatf(
          "%s took %0d cycles, budget %0d", trial.label, elapsed, WORST_BUDGET));
  endfunction

  // Compare the final list, in list order, with the model's, so that a tie broken the other
  // way shows even where the winner stays the same
  function automatic void check_final_list(trial_t trial);
    bit good;
    good = (int'(u_core.u_list_dec.active) == trial.final_count);
    for (int p = 0; p < trial.final_count; p++) begin
      if (int'(u_core.u_list_dec.pm[p]) != trial.final_metric[p]
          || u_core.u_list_dec.bits[p] != trial.final_bits[p]) begin
        if (good) begin
          $display("  final list differs from path %0d: metric %0d, model %0d", p,
                   u_core.u_list_dec.pm[p], trial.final_metric[p]);
        end
        good = 1'b0;
      end
    end
    check(good, $sformatf("%s final list of %0d paths", trial.label, trial.final_count));
  endfunction

  // Time the first early stop of each trial from the cycle in which it starts
  longint trial_start;
  bit     stop_seen;
  int     stop_offset;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      stop_seen   <= 1'b0;
      stop_offset <= -1;
    end else if (crc_start === 1'b1) begin
      trial_start <= cycle;
      stop_seen   <= 1'b0;
    end else if (!stop_seen && u_core.u_list_dec.running === 1'b1 && crc_early_stop === 1'b1) begin
      stop_offset <= int'(cycle - trial_start);
      stop_seen   <= 1'b1;
    end
  end

  // Mark the bank so that the mark is first seen with the early stop of the timed run. The
  // mark is written one edge ahead, because the decoder samples it at the edge that follows.
  bit stop_abort_armed;
  int stop_abort_offset;
  int stop_abort_bank;
  bit stop_abort_met;

  always @(posedge clk) begin
    if (stop_abort_armed && rst_n === 1'b1 && busy === 1'b1
        && cycle - trial_start == longint'(stop_abort_offset - 1)) begin
      aborted[stop_abort_bank] <= 1'b1;
    end
    if (stop_abort_armed && u_core.u_list_dec.running === 1'b1 && crc_early_stop === 1'b1
        && aborted[stop_abort_bank] === 1'b1) begin
      stop_abort_met <= 1'b1;
    end
  end

  // Fill the two contexts alternately, as the rate recovery does
  int feed_index;
  int feed_slot;
  int reset_count;

  task automatic feed();
    int delay;
    int generation;
    feed_index = 0;
    feed_slot  = 0;
    while (feed_index < trials.size()) begin
      if (rst_n === 1'b1 && !ctx_valid[feed_slot]) begin
        delay = $urandom_range(0, 3);
        generation = reset_count;
        repeat (delay) @(posedge clk);
        if (generation == reset_count && rst_n === 1'b1 && !ctx_valid[feed_slot]) begin
          ctx_llr[feed_slot] = trials[feed_index].llr;
          ctx_pi[feed_slot]  = trials[feed_index].pi;
          ctx_info[feed_slot]  <= context_info(trials[feed_index]);
          ctx_valid[feed_slot] <= 1'b1;
          feed_index++;
          feed_slot = 1 - feed_slot;
        end
      end
      @(posedge clk);
    end
  endtask

  // Reset the decoder path and both contexts, as a block reset does
  task automatic reset_during(int index);
    rst_n <= 1'b0;
    reset_count++;
    @(posedge clk);
    ctx_valid <= '0;
    ctx_head  <= 1'b0;
    aborted   <= '0;
    repeat (3) @(posedge clk);
    check(busy === 1'b0 && outcome_valid === 1'b0 && crc_event_ready === 1'b0, $sformatf(
          "%s idle in reset", trials[index].label));
    feed_index = index + 1;
    feed_slot  = 0;
    rst_n <= 1'b1;
    $display("trial %0d %-28s reset after %0d cycles, no outcome expected", index,
             trials[index].label, -trials[index].abort_delay);
  endtask

  // Free the released context and hand over the other one. Ignore the release in reset, where
  // the decoder state is not yet defined at the first edge.
  always @(posedge clk) begin
    if (rst_n === 1'b1 && ctx_release === 1'b1) begin
      ctx_valid[ctx_head] <= 1'b0;
      ctx_head <= !ctx_head;
    end
  end

  // Check the outcomes in issue order
  task automatic collect();
    int     index;
    longint start_cycle;
    longint abort_cycle;
    int     elapsed;
    trial_t trial;
    bit     good;
    bit     whole;
    int     holds;
    int     timed_stop;
    index = 0;
    timed_stop = -1;
    foreach (trials[i]) begin
      trial = trials[i];
      if (trial.abort_at_stop != 0) begin
        check(timed_stop > 1, $sformatf("%s follows a timed early stop", trial.label));
        stop_abort_offset = timed_stop;
        stop_abort_bank = trial.abort_bank;
        stop_abort_met = 1'b0;
        stop_abort_armed = (timed_stop > 1);
        $display("trial %0d %-28s bank marked with the early stop, %0d cycles after the start", i,
                 trial.label, timed_stop);
      end

      // Stop a run whose decoder never starts the trial
      elapsed = 0;
      while (!(busy === 1'b1)) begin
        @(posedge clk);
        elapsed++;
        watchdog(elapsed, $sformatf("%s: not started", trial.label));
      end
      start_cycle = cycle;
      abort_cycle = -1;
      elapsed = 0;
      while (!(outcome_valid === 1'b1)) begin
        @(posedge clk);
        elapsed++;
        if (trial.abort_delay < 0 && elapsed == -trial.abort_delay) begin
          break;
        end
        // Mark the bank until its command retires, as the skip controller does
        if (trial.abort_delay > 0 && elapsed == trial.abort_delay) begin
          aborted[trial.abort_bank] <= 1'b1;
          if (trial.abort_bank == trial.bank) begin
            abort_cycle = cycle;
          end
        end
        watchdog(elapsed, $sformatf("%s: no outcome", trial.label));
      end
      if (trial.abort_delay < 0) begin
        reset_during(i);
        continue;
      end
      elapsed = int'(cycle - start_cycle) + 1;
      holds = crc_holds;
      timed_stop = -1;
      if (plw_result_e'(trial.result) == RES_EARLY_STOP && stop_seen) begin
        timed_stop = stop_offset;
      end
      if (trial.abort_at_stop != 0) begin
        check(stop_abort_met, $sformatf(
              "%s abort mark met the early stop %0d cycles after the start", trial.label,
              stop_abort_offset));
        stop_abort_armed = 1'b0;
      end
      whole = plw_result_e'(trial.result) inside {RES_HIT, RES_CRC_FAIL};
      good = (outcome.occ_tag == occ_tag_t'(trial.tag))
             && (outcome.cand_idx == cand_idx_t'(trial.cand))
             && (outcome.result == plw_result_e'(trial.result))
             && (outcome.rnti_idx == rnti_idx_t'(trial.rnti_idx))
             && (outcome.metric == pm_t'(trial.metric))
             && (outcome.bits == trial.bits);
      $display("trial %0d %-28s L=%0d cycles=%0d selections=%0d result=%0d/%0d %s", i, trial.label,
               1 << trial.list_log2, elapsed, selections, outcome.result, trial.result,
               good ? "ok" : "MISMATCH");
      $display("  rnti=%0d/%0d metric=%0d/%0d bound=%0d holds=%0d", outcome.rnti_idx,
               trial.rnti_idx, outcome.metric, trial.metric, trial.cost, holds);
      if (!good && outcome.bits != trial.bits) begin
        $display("  bits got %h", outcome.bits);
        $display("  bits exp %h", trial.bits);
      end
      check(good, $sformatf("%s outcome", trial.label));
      if (trial.selections >= 0) begin
        check(selections == trial.selections, $sformatf(
              "%s made %0d selections, model %0d", trial.label, selections, trial.selections));
      end
      check_walk(trial, whole);
      if (whole && trial.final_count > 0) begin
        check_final_list(trial);
      end
      if (whole) begin
        check(
            elapsed <= trial.cost + holds, $sformatf(
            "%s took %0d cycles, bound %0d, %0d CRC holds", trial.label, elapsed, trial.cost, holds
            ));
      end
      if (trial.label.substr(0, CODE_PREFIX.len() - 1) == CODE_PREFIX) begin
        check(whole, $sformatf("%s does not run to its end", trial.label));
        record_code(trial, elapsed, holds);
      end
      if (abort_cycle >= 0) begin
        check(cycle - abort_cycle <= ABORT_BOUND, $sformatf(
              "%s abort took %0d cycles", trial.label, cycle - abort_cycle));
      end
      if (trial.label.substr(trial.label.len() - 5, trial.label.len() - 1) == "worst") begin
        worst_cycles[trial.list_log2] = elapsed;
        check(elapsed <= WORST_BUDGET, $sformatf(
              "%s took %0d cycles, budget %0d", trial.label, elapsed, WORST_BUDGET));
      end
      elapsed = 0;
      while (!(outcome_valid === 1'b1 && outcome_ready === 1'b1)) begin
        @(posedge clk);
        elapsed++;
        watchdog(elapsed, $sformatf("%s: outcome not taken", trial.label));
      end
      if (trial.retire != 0) begin
        aborted <= '0;
      end
      @(posedge clk);
      index++;
    end
  endtask

  always_ff @(posedge clk) begin
    outcome_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) begin
      path = "vectors.txt";
    end
    if (!$value$plusargs("ready=%d", ready_percent)) begin
      ready_percent = 70;
    end
    passed = 0;
    failed = 0;
    cycle = 0;
    ctx_valid = '0;
    ctx_info = '0;
    ctx_head = 1'b0;
    aborted = '0;
    stop_abort_armed = 1'b0;
    stop_abort_met = 1'b0;
    reset_count = 0;
    queue_stalls = 0;
    for (int l = 0; l < 4; l++) begin
      worst_cycles[l] = -1;
      code_trials[l] = 0;
      code_longest[l] = -1;
      code_costliest[l] = -1;
      code_most_holds[l] = -1;
    end
    read_vectors(path);
    $display("read %0d trials from %s, LIST_MAX %0d", trials.size(), path, LIST_MAX);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    fork
      feed();
      collect();
    join
    for (int l = 0; l < 4; l++) begin
      if (worst_cycles[l] >= 0) begin
        $display("worst trial L=%0d: %0d cycles", 1 << l, worst_cycles[l]);
      end
    end
    for (int l = 0; l < 4; l++) begin
      if (code_trials[l] > 0) begin
        $display("codes L=%0d: %0d trials, longest %s %0d cycles (bound %0d, %0d CRC holds)",
                 1 << l, code_trials[l], code_longest_label[l], code_longest[l],
                 code_longest_cost[l], code_longest_holds[l]);
        $display("codes L=%0d: largest bound %s %0d cycles, most CRC holds %s %0d cycles", 1 << l,
                 code_costliest_label[l], code_costliest[l], code_most_holds_label[l],
                 code_most_holds[l]);
      end
    end
    $display("CRC queue full for %0d decoder cycles", queue_stalls);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
