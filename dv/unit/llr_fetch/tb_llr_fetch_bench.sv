// LLR fetch bench at one read latency

module tb_llr_fetch_bench #(
  parameter int unsigned LLR_READ_LATENCY = 2
);
  import plw_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 4000;
  localparam int unsigned DRAIN_CYCLES = 2000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned PROGRESS_GROUPS = 1000;
  localparam int unsigned MAX_FAILURE_LINES = 40;
  localparam int unsigned MAX_FAILURES = 20;
  localparam int unsigned MODE_SERIAL = 1;
  localparam int unsigned MODE_RESET = 2;
  localparam int unsigned RESET_DELAY_MAX = 150;

  class cand_case;
    int first_cce;
    int al_log2;
    int run_beat[$];
    int run_lane[$];
    int run_length[$];
  endclass

  class group_case;
    int index;
    int tag;
    int mode;
    int beat_ready;
    int trial_ready;
    int groups;
    int duration;
    int interleaved;
    int bundle;
    int interleaver;
    int shift;
    int llr_base;
    int row_stride;
    int num_cces;
    int count;
    bit known;
    cand_case cands[$];

    function string describe();
      string kind = "interleaved";
      if (interleaved == 0) begin
        kind = "non-interleaved";
      end
      return $sformatf("tag %0d G=%0d D=%0d %s B=%0d R=%0d shift %0d base %0d", tag, groups,
                       duration, kind, bundle, interleaver, shift, llr_base);
    endfunction
  endclass

  // A trial between its handshake and its last beat (or release)
  class open_trial;
    group_case group;
    int cand;
    bit release_only;
    plw_trial_t trial;
    int position[$];
    int next;
    longint unsigned accept_cycle;
    longint unsigned first_read[int];
    int reads;
    int extra_reads;
    int errors;
    int footprint_low;
    int footprint_high;

    function bit in_footprint(int beat);
      return beat >= footprint_low && beat < footprint_high;
    endfunction

    function string describe();
      if (release_only) begin
        return $sformatf("release of %s", group.describe());
      end
      return $sformatf("AL%0d first CCE %0d, %s", 1 << group.cands[cand].al_log2,
                       group.cands[cand].first_cce, group.describe());
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  // Device under test
  logic trial_valid_in = 1'b0;
  plw_trial_t trial_in = '0;
  logic trial_ready_in;
  plw_llr_req_t llr_req;
  plw_llr_rsp_t llr_rsp;
  logic trial_valid_out;
  plw_trial_t trial_out;
  logic trial_ready_out = 1'b0;
  logic beat_valid;
  plw_llr_beat_t beat;
  logic beat_ready = 1'b0;
  logic release_valid;
  occ_tag_t release_tag;

  plw_llr_fetch #(
    .LLR_READ_LATENCY(LLR_READ_LATENCY)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .trial_valid_i  (trial_valid_in),
    .trial_i        (trial_in),
    .trial_ready_o  (trial_ready_in),
    .llr_req_o      (llr_req),
    .llr_rsp_i      (llr_rsp),
    .trial_valid_o  (trial_valid_out),
    .trial_o        (trial_out),
    .trial_ready_i  (trial_ready_out),
    .beat_valid_o   (beat_valid),
    .beat_o         (beat),
    .beat_ready_i   (beat_ready),
    .release_valid_o(release_valid),
    .release_tag_o  (release_tag)
  );

  // LLR buffer image
  // Every LLR is a hash of its own beat and lane, so a misplaced LLR is seen.
  function automatic llr_t image_llr(int beat_address, int lane);
    logic [31:0] h;
    h = 32'(beat_address * LLRS_PER_BEAT + lane + 1) * 32'h9E37_79B1;
    h = h ^ (h >> 16);
    h = h * 32'h85EB_CA6B;
    h = h ^ (h >> 13);
    return llr_t'(h[7:0]);
  endfunction

  function automatic logic [LLR_BEAT_WIDTH-1:0] image_beat(llr_addr_t address);
    logic [LLR_BEAT_WIDTH-1:0] data;
    for (int lane = 0; lane < LLRS_PER_BEAT; lane++) begin
      data[LLR_WIDTH*lane+:LLR_WIDTH] = image_llr(int'(address), lane);
    end
    return data;
  endfunction

  // Read port with fixed latency and noise on idle cycles
  logic [LLR_READ_LATENCY-1:0] read_pipe_en = '0;
  llr_addr_t read_pipe_addr[LLR_READ_LATENCY];
  logic [LLR_BEAT_WIDTH-1:0] noise = '0;

  always @(posedge clk) begin
    read_pipe_en[0] <= rst_n && llr_req.en;
    read_pipe_addr[0] <= llr_req.addr;
    for (int stage = 1; stage < LLR_READ_LATENCY; stage++) begin
      read_pipe_en[stage] <= read_pipe_en[stage-1];
      read_pipe_addr[stage] <= read_pipe_addr[stage-1];
    end
    for (int word = 0; word < LLR_BEAT_WIDTH / 32; word++) begin
      noise[32*word+:32] <= $urandom();
    end
  end

  assign llr_rsp.data = read_pipe_en[LLR_READ_LATENCY-1] ?
      image_beat(read_pipe_addr[LLR_READ_LATENCY-1]) : noise;

  // Test state
  group_case groups[$];
  open_trial open_trials[$];
  open_trial releases[$];
  plw_trial_t expected_out[$];
  int passed = 0;
  int failed = 0;
  int known_failed = 0;
  int known_passed = 0;
  int releases_checked = 0;
  int candidates_checked = 0;
  int candidates_expected = 0;
  int other_errors = 0;
  int known_other_errors = 0;
  int failure_lines = 0;
  int total_reads = 0;
  int total_extra_reads = 0;
  int total_needed_reads = 0;
  int repeated_reads = 0;
  int forwarded_release_only = 0;
  int beat_stalls = 0;
  int trial_stalls = 0;
  int resets = 0;
  longint unsigned last_progress = 0;
  longint unsigned al16_worst_cycles = 0;
  int al16_worst_reads = 0;
  int al16_worst_needed = 0;
  string al16_worst_cycles_what = "";
  string al16_worst_reads_what = "";
  int measured = 0;

  bit trace = 1'b0;
  bit active = 1'b0;
  plw_trial_t trial_next = '0;

  // Driver state
  int group_index = 0;
  int trial_index = 0;
  int gap = 0;
  bit presenting = 1'b0;
  bit done = 1'b0;
  bit recovering = 1'b0;
  bit known_active = 1'b0;
  int reset_count = 0;
  longint unsigned reset_due = 0;
  int discarded = 0;
  int discarded_releases = 0;
  int deliberate_resets = 0;

  // Report one mismatch
  function automatic void fail_line(string text);
    if (failure_lines < MAX_FAILURE_LINES) begin
      $display("tb_llr_fetch: cycle %0d: %s", cycle, text);
    end else if (failure_lines == MAX_FAILURE_LINES) begin
      $display("tb_llr_fetch: further mismatches not printed");
    end
    failure_lines++;
  endfunction

  function automatic void trial_error(open_trial entry, string text);
    if (entry.errors == 0) begin
      fail_line($sformatf("%s (%s)", text, entry.describe()));
    end
    entry.errors++;
  endfunction

  function automatic void other_error(string text);
    fail_line(text);
    if (known_active) begin
      known_other_errors++;
    end else begin
      other_errors++;
      recovering = 1'b1;
    end
  endfunction

  function automatic void finish_trial(open_trial entry);
    if (entry.release_only) begin
      releases_checked++;
    end else begin
      candidates_checked++;
    end
    if (entry.errors == 0) begin
      if (entry.group.known) begin
        known_passed++;
        if (!entry.release_only) begin
          $display("tb_llr_fetch: known failing case now passes: %s", entry.describe());
        end
      end else begin
        passed++;
      end
    end else if (entry.group.known) begin
      known_failed++;
      $display("tb_llr_fetch: known failing case still fails: %s", entry.describe());
    end else begin
      failed++;
      recovering = 1'b1;
    end
  endfunction

  // Read the vectors
  task automatic load_vectors(string path);
    int fd;
    int code;
    string keyword;
    group_case group;
    cand_case cand;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_llr_fetch: cannot open %s", path);
    end
    forever begin
      code = $fscanf(fd, "%s", keyword);
      if (code != 1) begin
        $fatal(1, "tb_llr_fetch: vector file ends without an end line");
      end
      if (keyword == "end") begin
        break;
      end else if (keyword == "group") begin
        int known;
        group = new();
        code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", group.tag, group.mode,
                       group.beat_ready, group.trial_ready, group.groups, group.duration,
                       group.interleaved, group.bundle, group.interleaver, group.shift,
                       group.llr_base, group.row_stride, group.num_cces, group.count, known);
        if (code != 15) begin
          $fatal(1, "tb_llr_fetch: bad group line after group %0d", groups.size());
        end
        group.index = groups.size();
        group.known = known != 0;
        groups.push_back(group);
      end else if (keyword == "cand") begin
        int runs;
        cand = new();
        code = $fscanf(fd, "%d %d %d", cand.first_cce, cand.al_log2, runs);
        if (code != 3 || group == null) begin
          $fatal(1, "tb_llr_fetch: bad cand line in group %0d", groups.size() - 1);
        end
        for (int r = 0; r < runs; r++) begin
          int beat_address;
          int lane;
          int length;
          code = $fscanf(fd, " run %d %d %d", beat_address, lane, length);
          if (code != 3) begin
            $fatal(1, "tb_llr_fetch: bad run line in group %0d", groups.size() - 1);
          end
          cand.run_beat.push_back(beat_address);
          cand.run_lane.push_back(lane);
          cand.run_length.push_back(length);
        end
        group.cands.push_back(cand);
      end else begin
        $fatal(1, "tb_llr_fetch: unknown keyword %s", keyword);
      end
    end
    $fclose(fd);
    foreach (groups[g]) begin
      if (groups[g].cands.size() != groups[g].count) begin
        $fatal(1, "tb_llr_fetch: group %0d has %0d candidates, its line gives %0d", g,
               groups[g].cands.size(), groups[g].count);
      end
      candidates_expected += groups[g].cands.size();
    end
    $display("tb_llr_fetch: loaded %0d groups, %0d candidates from %s", groups.size(),
             candidates_expected, path);
  endtask

  // Build the trial descriptor as the skip controller sends it
  function automatic plw_trial_t make_trial(group_case group, int cand, bit release_only);
    logic [$bits(plw_trial_t)-1:0] raw;
    plw_trial_t trial;
    for (int b = 0; b < $bits(raw); b += 32) begin
      raw[b+:32] = $urandom();
    end
    trial = plw_trial_t'(raw);
    trial.release_only = release_only;
    trial.occ_tag = occ_tag_t'(group.tag);
    trial.llr_base = llr_addr_t'(group.llr_base);
    trial.geom.num_groups = 6'(group.groups);
    trial.geom.duration = 2'(group.duration);
    trial.geom.interleaved = group.interleaved != 0;
    trial.geom.bundle_size = 3'(group.bundle);
    trial.geom.interleaver_size = 3'(group.interleaver);
    trial.geom.shift_index = 9'(group.shift);
    trial.geom.row_stride = 10'(group.row_stride);
    trial.geom.num_cces = cce_t'(group.num_cces);
    if (!release_only) begin
      trial.first_cce = cce_t'(group.cands[cand].first_cce);
      trial.al_log2 = al_log2_t'(group.cands[cand].al_log2);
    end
    return trial;
  endfunction

  function automatic open_trial open_entry(group_case group, int cand, plw_trial_t trial);
    open_trial entry = new();
    entry.group = group;
    entry.cand = cand;
    entry.release_only = trial.release_only;
    entry.trial = trial;
    entry.accept_cycle = cycle;
    entry.footprint_low = group.llr_base;
    entry.footprint_high = group.llr_base + group.duration * group.row_stride;
    if (!trial.release_only) begin
      cand_case c = group.cands[cand];
      foreach (c.run_beat[r]) begin
        for (int i = 0; i < c.run_length[r]; i++) begin
          int position = c.run_beat[r] * LLRS_PER_BEAT + c.run_lane[r] + i;
          entry.position.push_back(position);
          entry.first_read[position/LLRS_PER_BEAT] = 0;
        end
      end
      if (entry.position.size() != E_PER_CCE << c.al_log2) begin
        $fatal(1, "tb_llr_fetch: vector gives %0d LLRs for AL%0d", entry.position.size(),
               1 << c.al_log2);
      end
    end
    return entry;
  endfunction

  // Trial input handshake
  task automatic monitor_trial_in();
    group_case group;
    open_trial entry;
    if (!(trial_valid_in && trial_ready_in)) begin
      return;
    end
    group = groups[group_index];
    entry = open_entry(group, trial_index, trial_in);
    if (trace) begin
      $display("tb_llr_fetch: cycle %0d: trial accepted, %s", cycle, entry.describe());
    end
    if (group.mode == MODE_RESET && trial_index == 0) begin
      reset_due = cycle + longint'($urandom_range(1, RESET_DELAY_MAX));
    end
    if (entry.release_only) begin
      releases.push_back(entry);
    end else begin
      open_trials.push_back(entry);
      expected_out.push_back(trial_in);
      total_needed_reads += entry.first_read.num();
    end
    last_progress = cycle;
    presenting = 1'b0;
    advance();
  endtask

  function automatic void advance();
    trial_index++;
    if (trial_index > groups[group_index].cands.size()) begin
      trial_index = 0;
      group_index++;
    end
  endfunction

  // Reads: every read must lie in the footprint of an open trial of an unreleased command
  task automatic monitor_reads();
    int beat_address;
    bit in_open;
    bit in_unreleased;
    if (!llr_req.en) begin
      return;
    end
    beat_address = int'(llr_req.addr);
    total_reads++;
    if (trace) begin
      $display("tb_llr_fetch: cycle %0d: read %0d", cycle, beat_address);
    end
    in_open = 1'b0;
    in_unreleased = 1'b0;
    foreach (open_trials[t]) begin
      open_trial entry = open_trials[t];
      if (entry.in_footprint(beat_address)) begin
        in_open = 1'b1;
        if (!command_released(entry)) begin
          in_unreleased = 1'b1;
        end
      end
      if (entry.first_read.exists(beat_address)) begin
        if (entry.first_read[beat_address] == 0) begin
          entry.first_read[beat_address] = cycle;
        end else begin
          repeated_reads++;
        end
      end
      if (open_trials.size() == 1) begin
        entry.reads++;
        if (!entry.first_read.exists(beat_address)) begin
          entry.extra_reads++;
        end
      end
    end
    if (!in_open) begin
      other_error($sformatf("read of beat %0d outside the footprint of every open trial",
                            beat_address));
    end else if (!in_unreleased) begin
      other_error($sformatf("read of beat %0d after its command was released", beat_address));
    end
    if (open_trials.size() == 1 && !open_trials[0].first_read.exists(beat_address)) begin
      total_extra_reads++;
    end
  endtask

  function automatic bit command_released(open_trial entry);
    foreach (releases[r]) begin
      if (releases[r].group == entry.group) begin
        return 1'b0;
      end
    end
    return !(group_index <= entry.group.index);
  endfunction

  // Beats: the model's LLRs in transmit order, sixteen per beat, the last one short
  task automatic monitor_beats();
    open_trial entry;
    int remaining;
    int count;
    if (!(beat_valid && beat_ready)) begin
      return;
    end
    last_progress = cycle;
    if (trace) begin
      $display("tb_llr_fetch: cycle %0d: beat count %0d last %b", cycle, beat.count, beat.last);
    end
    if (open_trials.size() == 0) begin
      other_error("beat with no trial open");
      return;
    end
    entry = open_trials[0];
    remaining = entry.position.size() - entry.next;
    count = remaining < LLRS_PER_BEAT ? remaining : LLRS_PER_BEAT;
    if (int'(beat.count) != count) begin
      trial_error(entry, $sformatf("beat at LLR %0d has count %0d, expected %0d", entry.next,
                                   beat.count, count));
    end
    if (beat.last != (remaining <= LLRS_PER_BEAT)) begin
      trial_error(entry, $sformatf("beat at LLR %0d has last %b, expected %b", entry.next,
                                   beat.last, remaining <= LLRS_PER_BEAT));
    end
    for (int lane = 0; lane < count; lane++) begin
      int position = entry.position[entry.next+lane];
      llr_t expected = image_llr(position / LLRS_PER_BEAT, position % LLRS_PER_BEAT);
      llr_t got = beat.llr[lane];
      // The descrambler reads -128 as -127, so either is the same soft bit here
      if (got != expected && !(expected == -8'sd128 && got == -8'sd127)) begin
        trial_error(entry, $sformatf(
                    "LLR %0d is %0d, expected %0d from beat %0d lane %0d", entry.next + lane,
                    got, expected, position / LLRS_PER_BEAT, position % LLRS_PER_BEAT));
      end
    end
    entry.next += LLRS_PER_BEAT;
    if (beat.last || entry.next >= entry.position.size()) begin
      close_trial(entry);
      void'(open_trials.pop_front());
    end
  endtask

  // Every beat the candidate covers must have been read while it was open
  task automatic close_trial(open_trial entry);
    int missing = 0;
    int first_missing = -1;
    foreach (entry.first_read[beat_address]) begin
      if (entry.first_read[beat_address] == 0) begin
        if (missing == 0) begin
          first_missing = beat_address;
        end
        missing++;
      end
    end
    if (missing != 0) begin
      trial_error(entry, $sformatf("%0d covered beats never read, first %0d", missing,
                                   first_missing));
    end
    if (entry.group.mode == MODE_SERIAL && entry.group.cands[entry.cand].al_log2 == 4) begin
      longint unsigned cycles = cycle - entry.accept_cycle;
      measured++;
      $display("tb_llr_fetch: measured %s: %0d reads (%0d covered beats, %0d extra), %0d cycles",
               entry.describe(), entry.reads, entry.first_read.num(), entry.extra_reads, cycles);
      if (cycles > al16_worst_cycles) begin
        al16_worst_cycles = cycles;
        al16_worst_cycles_what = entry.describe();
      end
      if (entry.reads > al16_worst_reads) begin
        al16_worst_reads = entry.reads;
        al16_worst_needed = entry.first_read.num();
        al16_worst_reads_what = entry.describe();
      end
    end
    finish_trial(entry);
  endtask

  // Trial output: the descriptors of the fetched trials, unchanged and in order
  task automatic monitor_trial_out();
    if (!(trial_valid_out && trial_ready_out)) begin
      return;
    end
    last_progress = cycle;
    if (trace) begin
      $display("tb_llr_fetch: cycle %0d: trial output tag %0d release-only %b", cycle,
               trial_out.occ_tag, trial_out.release_only);
    end
    if (trial_out.release_only) begin
      forwarded_release_only++;
      return;
    end
    if (expected_out.size() == 0) begin
      other_error("trial output with no trial fetched");
      return;
    end
    if (trial_out != expected_out[0]) begin
      other_error($sformatf("trial output differs from the trial sent: tag %0d first CCE %0d",
                            trial_out.occ_tag, trial_out.first_cce));
    end
    void'(expected_out.pop_front());
  endtask

  // Release: in order, after every covered beat of the command was read and returned
  task automatic monitor_release();
    open_trial entry;
    if (!release_valid) begin
      return;
    end
    last_progress = cycle;
    if (trace) begin
      $display("tb_llr_fetch: cycle %0d: release tag %0d", cycle, release_tag);
    end
    if (releases.size() == 0) begin
      other_error($sformatf("release of tag %0d with no release-only trial sent", release_tag));
      return;
    end
    entry = releases.pop_front();
    if (int'(release_tag) != entry.group.tag) begin
      trial_error(entry, $sformatf("release tag %0d, expected %0d", release_tag, entry.group.tag));
    end
    foreach (open_trials[t]) begin
      open_trial other = open_trials[t];
      if (other.group == entry.group) begin
        foreach (other.first_read[beat_address]) begin
          if (other.first_read[beat_address] == 0 ||
              other.first_read[beat_address] + LLR_READ_LATENCY > cycle) begin
            trial_error(entry, $sformatf("released before beat %0d of %s was read and returned",
                                         beat_address, other.describe()));
            break;
          end
        end
      end
    end
    finish_trial(entry);
  endtask

  // Outputs hold while valid and not taken
  logic beat_held = 1'b0;
  plw_llr_beat_t beat_last_seen;
  logic trial_held = 1'b0;
  plw_trial_t trial_last_seen;

  task automatic check_stability();
    if (beat_held && (!beat_valid || beat != beat_last_seen)) begin
      other_error("beat output changed while valid and not ready");
    end
    if (trial_held && (!trial_valid_out || trial_out != trial_last_seen)) begin
      other_error("trial output changed while valid and not ready");
    end
    beat_held = beat_valid && !beat_ready;
    beat_last_seen = beat;
    trial_held = trial_valid_out && !trial_ready_out;
    trial_last_seen = trial_out;
    if (beat_valid && !beat_ready) begin
      beat_stalls++;
    end
    if (trial_valid_out && !trial_ready_out) begin
      trial_stalls++;
    end
  endtask

  // No output is active while the unit is in reset
  function automatic void check_in_reset();
    if (trial_ready_in || llr_req.en || beat_valid || trial_valid_out || release_valid) begin
      other_error($sformatf(
                  "in reset: trial ready %b, read %b, beat valid %b, trial valid %b, release %b",
                  trial_ready_in, llr_req.en, beat_valid, trial_valid_out, release_valid));
    end
  endfunction

  function automatic bit drained();
    return open_trials.size() == 0 && releases.size() == 0 && expected_out.size() == 0;
  endfunction

  // Forget what is in flight and hold the reset
  function automatic void clear_in_flight();
    open_trials.delete();
    releases.delete();
    expected_out.delete();
    beat_held = 1'b0;
    trial_held = 1'b0;
    reset_count = RESET_CYCLES;
  endfunction

  // Give up on what is in flight and reset the unit
  task automatic start_reset(string why, bit drop_presented);
    if (why != "") begin
      $display("tb_llr_fetch: reset: %s", why);
    end
    foreach (open_trials[t]) begin
      trial_error(open_trials[t], "lost in reset");
      finish_trial(open_trials[t]);
    end
    foreach (releases[r]) begin
      trial_error(releases[r], "lost in reset");
      finish_trial(releases[r]);
    end
    clear_in_flight();
    resets++;

    // Give up on a trial the unit never took, or present it again after the reset
    if (presenting && drop_presented) begin
      open_trial entry;
      entry = open_entry(groups[group_index], trial_index, trial_in);
      trial_error(entry, "never accepted");
      finish_trial(entry);
      advance();
    end
    presenting = 1'b0;
  endtask

  // Reset in mid-traffic: what is in flight is dropped, the rest of the group is skipped
  task automatic deliberate_reset();
    group_case group;
    $display("tb_llr_fetch: cycle %0d: reset with %0d trials and %0d releases in flight", cycle,
             open_trials.size(), releases.size());
    discarded += open_trials.size();
    discarded_releases += releases.size();
    foreach (open_trials[t]) begin
      total_needed_reads -= open_trials[t].first_read.num();
    end
    clear_in_flight();
    reset_due = 0;
    deliberate_resets++;
    if (presenting) begin
      presenting = 1'b0;
    end
    if (trial_index != 0) begin
      group = groups[group_index];
      discarded += group.cands.size() - trial_index;
      discarded_releases++;
      trial_index = 0;
      group_index++;
    end
  endtask

  // Decide the next trial to present
  task automatic drive();
    group_case group;
    // Present the next trial in the first cycle after a reset
    if (reset_count != 0) begin
      reset_count--;
      if (reset_count != 0) begin
        return;
      end
    end
    if (presenting || done) begin
      return;
    end

    // Stop early once the unit is plainly broken
    if (failed + other_errors >= MAX_FAILURES) begin
      $display("tb_llr_fetch: stopping after %0d failures", failed + other_errors);
      done = 1'b1;
      return;
    end

    // Recover from a failure once the unit drains or stays stuck
    if (recovering) begin
      if (drained() || cycle - last_progress > DRAIN_CYCLES) begin
        recovering = 1'b0;
        start_reset("after a failure", 1'b0);
      end
      return;
    end

    if (reset_due != 0 && trial_index == 0) begin
      return;
    end

    if (group_index >= groups.size()) begin
      if (drained()) begin
        done = 1'b1;
      end
      return;
    end
    group = groups[group_index];

    // Isolate known-failing groups with a reset on each side
    if (trial_index == 0 && (group.known || known_active)) begin
      if (!drained()) begin
        return;
      end
      if (known_active) begin
        known_active = 1'b0;
        start_reset("", 1'b0);
        return;
      end
    end
    if (group.mode == MODE_SERIAL && !drained()) begin
      return;
    end
    if (gap != 0) begin
      gap--;
      return;
    end
    if (trial_index == 0 && group.index % PROGRESS_GROUPS == 0) begin
      $display("tb_llr_fetch: group %0d of %0d, %0d trials checked, %0d failed", group.index,
               groups.size(), passed + failed, failed);
      $fflush();
    end
    known_active = group.known;
    trial_next = make_trial(group, trial_index, trial_index == group.cands.size());
    presenting = 1'b1;
    if (group.mode != MODE_SERIAL && $urandom_range(0, 3) == 0) begin
      gap = $urandom_range(1, 4);
    end
  endtask

  function automatic group_case head_group();
    if (open_trials.size() != 0) begin
      return open_trials[0].group;
    end
    if (group_index < groups.size()) begin
      return groups[group_index];
    end
    return groups[groups.size()-1];
  endfunction

  // Cycle loop: sample on the rising edge, change inputs after it
  always @(posedge clk) begin
    if (active) begin
      step();
    end
  end

  task automatic step();
    cycle <= cycle + 1;
    if (rst_n && !done) begin
      monitor_trial_in();
      monitor_reads();
      monitor_beats();
      monitor_trial_out();
      monitor_release();
      check_stability();
      if (reset_due != 0 && cycle >= reset_due) begin
        deliberate_reset();
      end else if (!drained() || presenting) begin
        if (cycle - last_progress > WATCHDOG_CYCLES) begin
          other_error($sformatf("watchdog: no handshake for %0d cycles", WATCHDOG_CYCLES));
          recovering = 1'b0;
          start_reset("after the watchdog", 1'b1);
        end
      end else begin
        last_progress = cycle;
      end
    end else if (!rst_n && cycle > 1) begin
      check_in_reset();
    end
    drive();
    rst_n <= reset_count == 0;
    trial_valid_in <= presenting && reset_count == 0;
    trial_in <= trial_next;
    if (groups.size() != 0) begin
      beat_ready <= $urandom_range(0, 99) < head_group().beat_ready;
      trial_ready_out <= $urandom_range(0, 99) < head_group().trial_ready;
    end
  endtask

  initial begin
    string path;
    int latency;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "tb_llr_fetch: +vectors=<file> is required");
    end
    if (!$value$plusargs("latency=%d", latency)) begin
      $fatal(1, "tb_llr_fetch: +latency=<cycles> is required");
    end
    if (latency == LLR_READ_LATENCY) begin
      run(path);
    end
  end

  task automatic run(string path);
    active = 1'b1;
    trace = $test$plusargs("trace");
    load_vectors(path);
    $display("tb_llr_fetch: read latency %0d", LLR_READ_LATENCY);
    reset_count = RESET_CYCLES;
    wait (done);
    @(posedge clk);

    $display("tb_llr_fetch: %0d reads for %0d covered beats, %0d outside them with one trial open",
             total_reads, total_needed_reads, total_extra_reads);
    $display("tb_llr_fetch: %0d reads of a covered beat already read", repeated_reads);
    $display("tb_llr_fetch: %0d beat stalls, %0d trial output stalls, %0d resets, %0d cycles",
             beat_stalls, trial_stalls, resets, cycle);
    if (forwarded_release_only != 0) begin
      $display("tb_llr_fetch: %0d release-only trials passed on at the trial output",
               forwarded_release_only);
    end
    if (measured == 0) begin
      $display("tb_llr_fetch: no AL16 candidate was measured");
      other_errors++;
    end else begin
      $display("tb_llr_fetch: worst AL16 read beats %0d (%0d covered) for %s", al16_worst_reads,
               al16_worst_needed, al16_worst_reads_what);
      $display("tb_llr_fetch: worst AL16 cycles %0d, trial handshake to last beat, for %s",
               al16_worst_cycles, al16_worst_cycles_what);
    end
    if (beat_stalls == 0 || trial_stalls == 0) begin
      $display("tb_llr_fetch: backpressure was not exercised");
      other_errors++;
    end
    if (known_passed + known_failed + known_other_errors != 0) begin
      $display("tb_llr_fetch: known failing cases: %0d trials fail, %0d pass, %0d other errors",
               known_failed, known_passed, known_other_errors);
    end
    $display("tb_llr_fetch: %0d resets in mid-traffic dropped %0d candidates and %0d releases",
             deliberate_resets, discarded, discarded_releases);
    if (candidates_checked + discarded != candidates_expected ||
        releases_checked + discarded_releases != groups.size()) begin
      $display("tb_llr_fetch: %0d of %0d candidates and %0d of %0d releases were checked",
               candidates_checked, candidates_expected, releases_checked, groups.size());
      other_errors++;
    end
    $display("tb_llr_fetch: %0d candidates and %0d releases checked", candidates_checked,
             releases_checked);
    $display("tb_llr_fetch: %0d errors outside trials", other_errors);
    $display("%0d passed, %0d failed", passed, failed + other_errors);
    $finish;
  endtask

endmodule
