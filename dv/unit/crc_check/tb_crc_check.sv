// CRC check unit testbench

module tb_crc_check;
  import plw_pkg::*;
  import plw_dec_pkg::*;

  localparam int unsigned LIST_MAX = LIST_SIZE_MAX;
  localparam int unsigned RESULT_WATCHDOG = 2000;
  localparam int unsigned MAX_EVENTS = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Unit under test
  logic                                start;
  logic                                clear;
  payload_len_t                        payload_size;
  bit_idx_t                            k;
  rnti_mask_t                          rnti_mask;
  rnti_t               [NUM_RNTIS-1:0] rnti_value;
  logic                                pi_rd_en;
  logic                [          7:0] pi_rd_addr;
  logic                [          7:0] pi_rd_data;
  logic                                event_valid;
  plw_dec_event_t                      event_data;
  logic                                event_ready;
  logic                                early_stop;
  logic                                result_valid;
  plw_dec_crc_result_t                 result;

  plw_crc_check #(
    .LIST_MAX(LIST_MAX)
  ) u_crc (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .start_i       (start),
    .clear_i       (clear),
    .payload_size_i(payload_size),
    .k_i           (k),
    .rnti_mask_i   (rnti_mask),
    .rnti_value_i  (rnti_value),
    .pi_rd_en_o    (pi_rd_en),
    .pi_rd_addr_o  (pi_rd_addr),
    .pi_rd_data_i  (pi_rd_data),
    .event_valid_i (event_valid),
    .event_i       (event_data),
    .event_ready_o (event_ready),
    .early_stop_o  (early_stop),
    .result_valid_o(result_valid),
    .result_o      (result)
  );

  // Interleaver table with a one-cycle read
  logic [7:0] pattern[K_MAX];

  always_ff @(posedge clk) begin
    if (pi_rd_en) begin
      pi_rd_data <= pattern[pi_rd_addr];
    end
  end

  // Trial from the vector file
  typedef struct {
    string          label;
    int             payload;
    int             k;
    int             list;
    int             rnti_mask;
    int             rnti[NUM_RNTIS];
    int             result;
    int             winner;
    int             rnti_idx;
    int             starve;
    int             count;
    plw_dec_event_t events[MAX_EVENTS];
  } trial_t;

  int fd;
  int passed;
  int failed;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  function automatic bit read_trial(output trial_t trial);
    string kind;
    int    code;
    int    value;
    int    words[LIST_MAX];
    code = $fscanf(fd, "%s", kind);
    if (code != 1) begin
      return 1'b0;
    end
    if (kind != "T") begin
      $display("FAIL unknown record %s", kind);
      failed++;
      return 1'b0;
    end
    code = $fscanf(fd, "%s %d %d %d %d", trial.label, trial.payload, trial.k, trial.list,
                   trial.rnti_mask);
    for (int r = 0; r < NUM_RNTIS; r++) begin
      code += $fscanf(fd, "%d", trial.rnti[r]);
    end
    code += $fscanf(fd, "%d %d %d %d %d", trial.result, trial.winner, trial.rnti_idx,
                    trial.starve, trial.count);
    code += $fscanf(fd, "%s", kind);
    for (int i = 0; i < trial.k; i++) begin
      code += $fscanf(fd, "%d", value);
      pattern[i] = 8'(value);
    end
    if (code != 19 + trial.k || kind != "I" || trial.count > MAX_EVENTS) begin
      $display("FAIL unparsed trial %s", trial.label);
      failed++;
      return 1'b0;
    end

    // Read the decisions in decode order
    for (int e = 0; e <= trial.count; e++) begin
      plw_dec_event_t ev;
      int             paths;
      int             start;
      int             count;
      ev = '0;
      code = $fscanf(fd, "%s", kind);
      if (kind == "P") begin
        code += $fscanf(fd, "%d", paths);
        ev.kind  = EV_PERM;
        ev.paths = path_count_t'(paths);
        for (int p = 0; p < LIST_MAX; p++) begin
          code += $fscanf(fd, "%d", value);
          ev.parent[p] = path_t'(value);
        end
        code -= LIST_MAX + 2;
      end else if (kind == "B") begin
        code += $fscanf(fd, "%d %d", start, count);
        ev.kind      = EV_BITS;
        ev.k_start   = bit_idx_t'(start);
        ev.bit_count = ($bits(ev.bit_count))'(count);
        for (int p = 0; p < LIST_MAX; p++) begin
          code += $fscanf(fd, "%h", words[p]);
          ev.bits[p] = lane_mask_t'(words[p]);
        end
        code -= LIST_MAX + 3;
      end else if (kind == "F") begin
        ev.kind = EV_FINISH;
        code -= 1;
      end
      if (code != 0 || (kind == "F") != (e == trial.count)) begin
        $display("FAIL unparsed event %0d of trial %s", e, trial.label);
        failed++;
        return 1'b0;
      end
      trial.events[e] = ev;
    end
    return 1'b1;
  endfunction

  // Run one trial: start, hand over the decisions, wait for the result
  task automatic run_trial(trial_t trial, int index);
    int waited;
    int gaps;
    bit accepted;

    @(negedge clk);
    start        = 1'b1;
    payload_size = payload_len_t'(trial.payload);
    k            = bit_idx_t'(trial.k);
    rnti_mask    = rnti_mask_t'(trial.rnti_mask);
    for (int r = 0; r < NUM_RNTIS; r++) begin
      rnti_value[r] = rnti_t'(trial.rnti[r]);
    end
    @(negedge clk);
    start = 1'b0;

    // Offer the first decision at once to race the table load, or after the load has finished
    if (!trial.starve) begin
      repeat (trial.k + 4 + $urandom_range(0, 8)) @(negedge clk);
    end
    gaps = trial.starve ? 0 : 30;
    for (int e = 0; e <= trial.count; e++) begin
      while ($urandom_range(0, 99) < gaps) begin
        @(negedge clk);
      end
      event_valid = 1'b1;
      event_data  = trial.events[e];
      waited = 0;
      do begin
        accepted = event_ready;
        @(negedge clk);
        waited++;
      end while (!accepted && waited <= RESULT_WATCHDOG);

      // Stop on a decision that is never taken, so that a stuck handshake fails the run
      if (!accepted) begin
        check(0, $sformatf("%s: decision %0d not taken within %0d cycles", trial.label, e,
                           RESULT_WATCHDOG));
        $display("%0d passed, %0d failed", passed, failed);
        $finish;
      end
      event_valid = 1'b0;
      event_data  = '0;
    end

    // Wait for the result within the watchdog
    waited = 0;
    while (!result_valid && waited < RESULT_WATCHDOG) begin
      @(negedge clk);
      waited++;
    end
    check(result_valid, $sformatf("%s: no result within %0d cycles", trial.label, RESULT_WATCHDOG));
    if (!result_valid) begin
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
    check(int'(result.result) == trial.result,
          $sformatf("%s: result %0d, expected %0d", trial.label, result.result, trial.result));
    if (trial.result == int'(RES_HIT)) begin
      check(int'(result.winner) == trial.winner,
            $sformatf("%s: winner %0d, expected %0d", trial.label, result.winner, trial.winner));
      check(int'(result.rnti_idx) == trial.rnti_idx,
            $sformatf("%s: RNTI entry %0d, expected %0d", trial.label, result.rnti_idx,
                      trial.rnti_idx));
    end
    check(early_stop == (trial.result == int'(RES_EARLY_STOP)),
          $sformatf("%s: early stop %0b", trial.label, early_stop));
    $display("trial %0d %-16s A=%0d L=%0d %s result=%0d/%0d", index, trial.label, trial.payload,
             trial.list, trial.starve ? "starved" : "loaded", result.result, trial.result);

    // Close the trial as the decoder does
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  initial begin
    string  path;
    trial_t trial;
    int     index;

    passed       = 0;
    failed       = 0;
    start        = 1'b0;
    clear        = 1'b0;
    payload_size = '0;
    k            = '0;
    rnti_mask    = '0;
    rnti_value   = '0;
    event_valid  = 1'b0;
    event_data   = '0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL no +vectors file given");
      $display("0 passed, 1 failed");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $display("0 passed, 1 failed");
      $finish;
    end

    // Release reset and run every trial
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    index = 0;
    while (read_trial(trial)) begin
      run_trial(trial, index);
      index++;
    end
    $fclose(fd);
    check(index >= 20, $sformatf("only %0d trials run", index));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
