// Report writer bench at one outstanding limit

module tb_report_wr_bench #(
  parameter int unsigned AXI_MAX_OUTSTANDING = 4,
  parameter int unsigned DEC_CORES = 2
);
  import plw_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned WATCHDOG_CYCLES = 5000;
  localparam int unsigned MAX_FAILURE_LINES = 30;
  localparam int unsigned SHORT_RUNS = 8;
  localparam int unsigned SHORT_RECORDS = 3000;
  localparam int unsigned WRAP_RECORDS = 140000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit active = 1'b0;

  always #(HALF_PERIOD) clk = active ? ~clk : clk;

  // Block ports
  logic rec_valid = 1'b0;
  plw_record_t rec = '0;
  logic rec_ready;
  plw_axi_req_t axi_req;
  plw_axi_rsp_t axi_rsp = '0;
  plw_ring_cfg_t ring_cfg = '0;
  logic ring_reset = 1'b0;
  logic error_clear = 1'b0;
  ring_ptr_t ring_wr_ptr;
  logic ring_idle;
  logic ring_full_event;
  logic axi_error;
  ring_ptr_t axi_error_index;
  logic occ_done;
  logic [DEC_CORES-1:0] dec_busy = '0;
  logic [DEC_CORES-1:0] ctx_held = '0;
  logic dec_abort = 1'b0;
  plw_clock_ctrl_t clock_ctrl = '0;
  logic [DEC_CORES-1:0] dec_clk_en;

  plw_report_wr #(
    .AXI_MAX_OUTSTANDING(AXI_MAX_OUTSTANDING),
    .DEC_CORES          (DEC_CORES)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .rec_valid_i      (rec_valid),
    .rec_i            (rec),
    .rec_ready_o      (rec_ready),
    .axi_req_o        (axi_req),
    .axi_rsp_i        (axi_rsp),
    .ring_cfg_i       (ring_cfg),
    .ring_reset_i     (ring_reset),
    .axi_error_clear_i(error_clear),
    .ring_wr_ptr_o    (ring_wr_ptr),
    .ring_idle_o      (ring_idle),
    .ring_full_event_o(ring_full_event),
    .axi_error_o      (axi_error),
    .axi_error_index_o(axi_error_index),
    .occ_done_o       (occ_done),
    .clock_ctrl_i     (clock_ctrl),
    .dec_busy_i       (dec_busy),
    .ctx_held_i       (ctx_held),
    .dec_abort_i      (dec_abort),
    .dec_clk_en_o     (dec_clk_en)
  );

  // Results
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_FAILURE_LINES) begin
        $display("tb_report_wr: FAIL outstanding %0d, cycle %0d: %s", AXI_MAX_OUTSTANDING, cycle,
                 what);
      end
    end
  endfunction

  // Record n carries its number in word 0 and a hash of it in the others
  function automatic plw_record_t make_record(int unsigned number, bit summary);
    plw_record_t record;
    for (int unsigned w = 0; w < RECORD_BEATS; w++) begin
      record[w] = {32'(number * 32'h9E37_79B9 + w), 32'(number ^ (w << 24))};
    end
    record[0] = {24'h5A5A5A, 32'(number), summary ? 8'h02 : 8'h01};
    return record;
  endfunction

  function automatic int unsigned record_number(logic [63:0] word0);
    return int'(word0[39:8]);
  endfunction

  // Run settings
  int unsigned records_total;
  int unsigned aw_stall;
  int unsigned w_stall;
  int unsigned b_delay;
  int unsigned error_percent;
  int unsigned read_percent;
  int unsigned valid_percent;
  int unsigned clear_permille;
  int unsigned ring_reset_permille;

  // Run state
  longint unsigned cycle;
  longint unsigned progress_cycle;
  int unsigned produced;
  int unsigned accepted;
  bit summary_of[int unsigned];
  int unsigned ring_first;
  int unsigned read_count;
  int unsigned write_count;
  ring_ptr_t read_ptr;
  ring_ptr_t last_wr_ptr;
  logic [3:0] size_log2;
  logic [AXI_ADDR_BITS-1:6] ring_base;
  logic [3:0] next_size_log2;
  logic [AXI_ADDR_BITS-1:6] next_base;
  bit reset_next;
  int unsigned ring_resets;
  int unsigned errors_injected;
  int unsigned halts;
  int unsigned full_events;
  int unsigned aw_stalls;
  int unsigned w_stalls;

  // Decoder clock stimulus and expectation, per core
  bit core_working[DEC_CORES];
  int unsigned phase_left[DEC_CORES];
  int unsigned holdoff_sampled[DEC_CORES];
  int unsigned idle_cycles[DEC_CORES];
  longint unsigned clock_checks;
  longint unsigned clock_closed[DEC_CORES];
  longint unsigned clock_holdoff_open[DEC_CORES];
  longint unsigned clock_abort_open[DEC_CORES];
  longint unsigned clock_forced_idle;
  longint unsigned clock_cores_differ;

  // Slave state
  logic [63:0] memory[longint unsigned];
  logic [AXI_ADDR_BITS-1:0] aw_queue[$];
  int unsigned aw_read_queue[$];
  logic [63:0] w_queue[$];
  bit w_last_queue[$];
  int unsigned beat;
  plw_record_t burst_data;
  int unsigned outstanding;
  longint unsigned b_due[$];
  logic [1:0] b_resp[$];
  int unsigned b_record[$];
  bit b_active;
  bit halt_expected;
  ring_ptr_t halt_index;
  int unsigned occ_expected;
  int unsigned occ_seen;
  plw_axi_req_t last_req;
  bit aw_waiting;
  bit w_waiting;

  function automatic longint unsigned slot_address(int unsigned pointer);
    longint unsigned slot;
    slot = longint'(pointer) & ((longint'(1) << size_log2) - 1);
    return (longint'({ring_base, 6'd0}) + (slot << 6)) & 64'hFFFF_FFFF;
  endfunction

  // Compare a slot of the memory with record number
  function automatic bit slot_holds(int unsigned pointer, int unsigned number);
    plw_record_t expected;
    longint unsigned word_index;
    expected = make_record(number, summary_of[number]);
    word_index = slot_address(pointer) >> 3;
    for (int unsigned w = 0; w < RECORD_BEATS; w++) begin
      if (!memory.exists(word_index + w) || memory[word_index+w] !== expected[w]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic reset_block();
    rst_n = 1'b0;
    rec_valid = 1'b0;
    ring_reset = 1'b0;
    error_clear = 1'b0;
    axi_rsp = '0;
    dec_busy = '0;
    ctx_held = '0;
    dec_abort = 1'b0;
    clock_ctrl = '0;
    for (int unsigned core = 0; core < DEC_CORES; core++) begin
      core_working[core] = 1'b0;
      phase_left[core] = 0;
      holdoff_sampled[core] = 0;
      idle_cycles[core] = 0;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    #1 check(dec_clk_en == '0, "decoder clock enabled in reset");
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Drive core work in bursts, with idle gaps around the hold-off, rare aborts and
  // occasional changes of HOLDOFF and FORCE_CLOCK
  task automatic drive_clock();
    for (int unsigned core = 0; core < DEC_CORES; core++) begin
      logic [1:0] kind;
      if (phase_left[core] == 0) begin
        core_working[core] = !core_working[core];
        phase_left[core] = core_working[core] ? $urandom_range(1, 30) :
            $urandom_range(1, 2 * int'(clock_ctrl.holdoff) + 4);
      end
      phase_left[core]--;
      kind = 2'($urandom_range(1, 3));
      dec_busy[core] = core_working[core] && kind[0];
      ctx_held[core] = core_working[core] && kind[1];
    end
    dec_abort = $urandom_range(0, 999) < 4;
    if ($urandom_range(0, 99) == 0) begin
      clock_ctrl.holdoff = $urandom_range(0, 3) == 0 ? 8'($urandom_range(13, 255)) :
          8'($urandom_range(0, 12));
    end
    if ($urandom_range(0, 999) < 3) begin
      clock_ctrl.force_clock = !clock_ctrl.force_clock;
    end
  endtask

  // Expect each core's enable from its own work and the hold-off sampled in its last cycle
  // with work
  task automatic sample_clock();
    for (int unsigned core = 0; core < DEC_CORES; core++) begin
      bit work;
      bit expected;
      work = dec_busy[core] || ctx_held[core] || dec_abort;
      if (work) begin
        holdoff_sampled[core] = int'(clock_ctrl.holdoff);
        idle_cycles[core] = 0;
        expected = 1'b1;
      end else begin
        if (idle_cycles[core] <= 256) begin
          idle_cycles[core]++;
        end
        expected = clock_ctrl.force_clock || idle_cycles[core] <= holdoff_sampled[core];
        clock_holdoff_open[core] += !clock_ctrl.force_clock && expected;
        clock_forced_idle += clock_ctrl.force_clock && idle_cycles[core] > holdoff_sampled[core];
      end
      clock_closed[core] += !expected;
      clock_abort_open[core] += dec_abort && !dec_busy[core] && !ctx_held[core];
      check(dec_clk_en[core] == expected, $sformatf(
            "core %0d clock enable %b, expected %b (work %b, idle %0d, hold-off %0d, force %b)",
            core, dec_clk_en[core], expected, work, idle_cycles[core], holdoff_sampled[core],
            clock_ctrl.force_clock));
      clock_checks++;
    end
    if (DEC_CORES > 1 && dec_clk_en[0] != dec_clk_en[DEC_CORES-1]) begin
      clock_cores_differ++;
    end
  endtask

  // Require that every case of the clock rule was met
  task automatic finish_clock();
    for (int unsigned core = 0; core < DEC_CORES; core++) begin
      check(clock_closed[core] != 0 && clock_holdoff_open[core] != 0 &&
            clock_abort_open[core] != 0, $sformatf(
            "core %0d saw %0d closed, %0d hold-off and %0d abort-only cycles", core,
            clock_closed[core], clock_holdoff_open[core], clock_abort_open[core]));
      $display("tb_report_wr: core %0d clock closed %0d, open by hold-off %0d, by abort alone %0d",
               core, clock_closed[core], clock_holdoff_open[core], clock_abort_open[core]);
    end
    check(clock_forced_idle != 0, "FORCE_CLOCK never held an idle core's clock open");
    if (DEC_CORES > 1) begin
      check(clock_cores_differ != 0, "the core clock enables never differed");
    end
    $display("tb_report_wr: %0d cores, %0d clock enables checked, %0d cycles with the cores apart",
             DEC_CORES, clock_checks, clock_cores_differ);
  endtask

  // Set up one run from the seed in force
  task automatic start_run(int unsigned records, bit wrap);
    records_total = records;
    aw_stall = $urandom_range(0, 60);
    w_stall = $urandom_range(0, 60);
    b_delay = $urandom_range(0, 30);
    error_percent = wrap ? 3 : $urandom_range(0, 20);
    read_percent = $urandom_range(5, 100);
    valid_percent = $urandom_range(20, 100);
    clear_permille = $urandom_range(10, 300);
    ring_reset_permille = wrap ? 0 : 200;
    size_log2 = wrap ? 4'd5 : 4'($urandom_range(0, 4));
    ring_base = (AXI_ADDR_BITS - 6)'($urandom());
    produced = 0;
    accepted = 0;
    summary_of.delete();
    ring_first = 0;
    read_count = 0;
    write_count = 0;
    read_ptr = '0;
    last_wr_ptr = '0;
    reset_next = 1'b0;
    ring_resets = 0;
    errors_injected = 0;
    halts = 0;
    full_events = 0;
    aw_stalls = 0;
    w_stalls = 0;
    memory.delete();
    aw_queue.delete();
    aw_read_queue.delete();
    w_queue.delete();
    w_last_queue.delete();
    beat = 0;
    outstanding = 0;
    b_due.delete();
    b_resp.delete();
    b_record.delete();
    b_active = 1'b0;
    halt_expected = 1'b0;
    occ_expected = 0;
    occ_seen = 0;
    aw_waiting = 1'b0;
    w_waiting = 1'b0;
    ring_cfg = '{base: ring_base, size_log2: size_log2, read_ptr: '0};
    $display("%s%s", $sformatf("tb_report_wr: outstanding %0d, %0d records, stalls AW %0d %% ",
                               AXI_MAX_OUTSTANDING, records, aw_stall), $sformatf(
             "W %0d %%, B delay %0d, errors %0d %%, ring of %0d at %h", w_stall, b_delay,
             error_percent, 1 << size_log2, {ring_base, 6'd0}));
    reset_block();
    progress_cycle = cycle;
  endtask

  // Drive the inputs on the falling edge
  task automatic drive();
    // Apply a ring reset: the new base and size land with the pointers at zero
    if (ring_reset) begin
      ring_reset = 1'b0;
      size_log2 = next_size_log2;
      ring_base = next_base;
      read_ptr = '0;
      ring_first = accepted;
      read_count = 0;
      write_count = 0;
      last_wr_ptr = '0;
      ring_resets++;
    end
    if (reset_next) begin
      ring_reset = 1'b1;
      reset_next = 1'b0;
    end

    // Offer the next record
    if (!rec_valid && produced < records_total && $urandom_range(0, 99) < valid_percent) begin
      summary_of[produced] = $urandom_range(0, 3) == 0;
      rec = make_record(produced, summary_of[produced]);
      rec_valid = 1'b1;
      produced++;
    end

    // Read one slot as software and check it
    if (ring_ptr_t'(read_ptr) != ring_wr_ptr && !ring_reset &&
        $urandom_range(0, 99) < read_percent) begin
      check(slot_holds(read_count, ring_first + read_count), $sformatf(
            "slot of pointer %0d does not hold record %0d when read", read_ptr,
            ring_first + read_count));
      read_ptr++;
      read_count++;
    end
    ring_cfg = '{base: ring_base, size_log2: size_log2, read_ptr: read_ptr};

    // Pulse the error clear, mostly while halted
    error_clear = axi_error ? $urandom_range(0, 999) < clear_permille :
                              $urandom_range(0, 999) < 3;

    // Answer as the slave
    axi_rsp.aw_ready = $urandom_range(0, 99) >= aw_stall;
    axi_rsp.w_ready = $urandom_range(0, 99) >= w_stall;
    if (!b_active && b_due.size() != 0 && b_due[0] <= cycle) begin
      b_active = 1'b1;
    end
    axi_rsp.b_valid = b_active;
    axi_rsp.b.id = '0;
    axi_rsp.b.resp = b_active ? b_resp[0] : 2'($urandom());

    drive_clock();
  endtask

  // Pair W beats with addresses and store each burst
  task automatic assemble();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      int unsigned number;
      bit error;
      longint unsigned offset;
      int unsigned slot;
      burst_data[beat] = w_queue.pop_front();
      check(w_last_queue.pop_front() == (beat == RECORD_BEATS - 1), $sformatf(
            "WLAST wrong on beat %0d", beat));
      beat++;
      if (beat == RECORD_BEATS) begin
        number = record_number(burst_data[0]);
        offset = (longint'(aw_queue[0]) - longint'({ring_base, 6'd0})) & 64'hFFFF_FFFF;
        slot = int'(offset >> 6);
        check(number >= ring_first && number < accepted, $sformatf(
              "burst carries record %0d, not one accepted into this ring", number));
        check(burst_data === make_record(number, summary_of[number]), $sformatf(
              "burst of record %0d carries other data", number));
        check(slot == ((number - ring_first) & ((1 << size_log2) - 1)), $sformatf(
              "record %0d written to slot %0d", number, slot));
        check(number - ring_first < aw_read_queue[0] + (1 << size_log2), $sformatf(
              "record %0d issued over an unread slot (%0d read)", number, aw_read_queue[0]));
        error = $urandom_range(0, 99) < error_percent;
        for (int unsigned w = 0; w < RECORD_BEATS; w++) begin
          memory[(longint'(aw_queue[0])>>3)+w] = error ? 64'hBAD0_BAD0_BAD0_BAD0 : burst_data[w];
        end
        if (error) begin
          errors_injected++;
        end
        b_resp.push_back(error ? ($urandom_range(0, 1) ? RESP_SLVERR : RESP_DECERR) : RESP_OKAY);
        b_record.push_back(number);
        b_due.push_back(cycle + $urandom_range(0, b_delay));
        void'(aw_queue.pop_front());
        void'(aw_read_queue.pop_front());
        beat = 0;
      end
    end
  endtask

  // Sample the outputs just before the rising edge
  task automatic sample();
    // Hold AW and W while waiting for ready
    if (aw_waiting) begin
      check(axi_req.aw_valid && axi_req.aw === last_req.aw, "AW dropped or changed before AWREADY");
    end
    if (w_waiting) begin
      check(axi_req.w_valid && axi_req.w === last_req.w, "W dropped or changed before WREADY");
    end
    aw_waiting = axi_req.aw_valid && !axi_rsp.aw_ready;
    w_waiting = axi_req.w_valid && !axi_rsp.w_ready;
    aw_stalls += aw_waiting;
    w_stalls += w_waiting;
    last_req = axi_req;

    // Take the record
    if (rec_valid && rec_ready) begin
      accepted++;
      progress_cycle = cycle;
    end
    if (ring_reset) begin
      check(!rec_ready, "record taken during a ring reset");
    end
    if (axi_error) begin
      check(!rec_ready, "record taken while halted");
    end

    // Check the halt that the previous response asked for
    if (halt_expected) begin
      check(axi_error && axi_error_index == halt_index, $sformatf(
            "halt on pointer %0d expected, halted %b on %0d", halt_index, axi_error,
            axi_error_index));
      halt_expected = 1'b0;
      halts++;
    end

    // AXI handshakes
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      check(axi_req.aw.len == 8'd7 && axi_req.aw.size == 3'd3 && axi_req.aw.burst == 2'b01 &&
            axi_req.aw.addr[5:0] == '0 && axi_req.aw.id == '0, "AW attributes");
      aw_queue.push_back(axi_req.aw.addr);
      aw_read_queue.push_back(read_count);
      outstanding++;
      check(outstanding <= AXI_MAX_OUTSTANDING, $sformatf("%0d bursts outstanding",
                                                           outstanding));
    end
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      w_queue.push_back(axi_req.w.data);
      w_last_queue.push_back(axi_req.w.last);
    end
    if (axi_rsp.b_valid && axi_req.b_ready) begin
      // A failed response halts the writer unless it is halted already
      if (b_resp[0] != RESP_OKAY && !axi_error) begin
        halt_expected = 1'b1;
        halt_index = ring_ptr_t'(b_record[0] - ring_first);
      end
      void'(b_due.pop_front());
      void'(b_resp.pop_front());
      void'(b_record.pop_front());
      b_active = 1'b0;
      outstanding--;
      progress_cycle = cycle;
    end
    assemble();

    // Follow the write pointer over OKAY slots only
    if (ring_wr_ptr != last_wr_ptr) begin
      check(ring_wr_ptr == ring_ptr_t'(last_wr_ptr + 1'b1), $sformatf(
            "write pointer moved from %0d to %0d", last_wr_ptr, ring_wr_ptr));
      check(slot_holds(write_count, ring_first + write_count), $sformatf(
            "pointer passed slot %0d before record %0d was in memory", last_wr_ptr,
            ring_first + write_count));
      if (summary_of[ring_first+write_count]) begin
        occ_expected++;
      end
      write_count++;
      progress_cycle = cycle;
    end
    last_wr_ptr = ring_wr_ptr;
    check(occ_seen == occ_expected, "occasion done does not match the summaries passed");
    occ_seen = occ_expected;
    if (occ_done) begin
      occ_seen++;
    end
    full_events += ring_full_event;
    sample_clock();

    // Reset the ring when the writer is idle in this cycle, as the register block does
    if (!reset_next && !ring_reset && ring_idle && !rec_valid &&
        $urandom_range(0, 999) < ring_reset_permille) begin
      reset_next = 1'b1;
      next_size_log2 = 4'($urandom_range(0, 4));
      next_base = (AXI_ADDR_BITS - 6)'($urandom());
    end
  endtask

  function automatic bit run_done();
    return produced == records_total && !rec_valid && accepted == produced &&
        write_count == accepted - ring_first && read_count == write_count && outstanding == 0 &&
        !axi_error;
  endfunction

  task automatic finish_run();
    check(errors_injected == 0 || halts != 0, "no halt in a run with failed responses");
    $display("%s%s", $sformatf("tb_report_wr: %0d records, %0d failed responses, %0d halts, ",
                               accepted, errors_injected, halts), $sformatf(
             "%0d ring resets, %0d ring-full events, %0d AW and %0d W stalls, cycle %0d",
             ring_resets, full_events, aw_stalls, w_stalls, cycle));
  endtask

  // Accept the record on the edge, then offer the next one
  task automatic run_cycles();
    forever begin
      @(negedge clk);
      cycle++;
      drive();
      #(HALF_PERIOD - 1);
      sample();
      if (rec_valid && rec_ready) begin
        @(posedge clk);
        #1 rec_valid = 1'b0;
      end
      if (run_done()) begin
        break;
      end
      if (cycle - progress_cycle > WATCHDOG_CYCLES) begin
        check(1'b0, $sformatf("watchdog: no progress for %0d cycles, %0d of %0d records written",
                              WATCHDOG_CYCLES, write_count, accepted - ring_first));
        break;
      end
    end
  endtask

  initial begin
    int unsigned selected;
    int unsigned seed;
    if (!$value$plusargs("outstanding=%d", selected)) begin
      $fatal(1, "tb_report_wr: +outstanding=<bursts> is required");
    end
    if (selected == AXI_MAX_OUTSTANDING) begin
      if (!$value$plusargs("seed=%d", seed)) begin
        seed = 1;
      end
      void'($urandom(seed));
      active = 1'b1;
      cycle = 0;
      clock_checks = 0;
      clock_forced_idle = 0;
      clock_cores_differ = 0;
      for (int unsigned core = 0; core < DEC_CORES; core++) begin
        clock_closed[core] = 0;
        clock_holdoff_open[core] = 0;
        clock_abort_open[core] = 0;
      end

      // Run short stretches with ring resets, then one that wraps the 16-bit pointers
      for (int unsigned run = 0; run < SHORT_RUNS; run++) begin
        start_run(SHORT_RECORDS, 1'b0);
        run_cycles();
        finish_run();
      end
      if ($test$plusargs("wrap")) begin
        start_run(WRAP_RECORDS, 1'b1);
        run_cycles();
        finish_run();
      end
      finish_clock();
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

endmodule
