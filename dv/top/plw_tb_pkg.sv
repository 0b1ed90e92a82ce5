// Top-level testbench classes

package plw_tb_pkg;
  import plw_pkg::*;

  localparam int unsigned SETTLE = 200;
  localparam int unsigned LLR_BEATS = 1 << LLR_ADDR_BITS;
  localparam int unsigned AXI_RESP_OKAY = 0;

  longint unsigned cycle;
  longint unsigned progress_cycle;
  int unsigned checks_passed;
  int unsigned checks_failed;
  localparam int unsigned MAX_FAILURES = 20;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $display("[%0d] FAIL: %s", cycle, what);
      // Stop a run whose failures repeat every cycle
      if (checks_failed >= MAX_FAILURES) begin
        $display("%0d passed, %0d failed", checks_passed, checks_failed);
        $fatal(1, "stopping after %0d failures", checks_failed);
      end
    end
  endfunction

  // Protocol checks that run all the time count only when they fail
  function automatic void assure(bit ok, string what);
    if (!ok) check(0, what);
  endfunction

  function automatic void progress();
    progress_cycle = cycle;
  endfunction

  function automatic logic [127:0] random_beat();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Decoder clock gate activity of each core, per segment of the program and in all
  localparam int unsigned CORES_MAX = plw_pkg::DEC_CORES_MAX;

  typedef struct {
    longint unsigned open_cycles;
    longint unsigned closed_cycles;
    longint unsigned forced_cycles;
    int unsigned closings;
    int unsigned expiries;
    int unsigned reopens;
    int unsigned changes;
    longint unsigned scan_idle_cycles;
    longint unsigned scan_busy_cycles;
    longint unsigned scan_alone_cycles;
    int unsigned scan_busy_changes;
  } gate_activity_t;

  gate_activity_t gate_segment[CORES_MAX];
  gate_activity_t gate_total[CORES_MAX];
  int unsigned gate_cores;

  // Work of each core in the cycle of the last abort written, without the abort term
  bit abort_seen;
  bit abort_work[CORES_MAX];
  longint unsigned abort_cycle;

  // Decode of each core running when the last abort took effect, and the cycles it ran on
  // after that (-1 while it runs)
  bit abort_running[CORES_MAX];
  longint abort_ran_on[CORES_MAX];
  longint unsigned abort_effect_cycle;

  // Contexts handed to each core, the longest decode from hand-over to outcome, and the
  // outcomes that a core gave while the other core still decoded an older trial
  int unsigned core_contexts[CORES_MAX];
  int unsigned core_decodes[CORES_MAX];
  longint unsigned core_longest[CORES_MAX];
  longint unsigned core_longest_total[CORES_MAX];
  bit core_timing[CORES_MAX];
  longint unsigned core_handed_over[CORES_MAX];
  int unsigned core_overtakes[CORES_MAX];

  // Trials that each command can hand to the cores, in command order, with the GLOBAL.CORES
  // of its epoch, and the hand-overs of the current segment
  typedef struct {
    int unsigned segment;
    int unsigned tag;
    int unsigned cores;
    int unsigned most;
    int unsigned first_low;
    int unsigned last_high;
  } trial_span_t;

  trial_span_t trial_spans[$];
  int unsigned trial_segment;
  int unsigned trial_handovers;
  bit trial_handed[CORES_MAX];
  int unsigned trial_core_checked;
  int unsigned trial_core_failed;

  // Read trials.txt: per command its earliest first hand-over and its latest last one
  function automatic bit load_trial_spans(string dir);
    int fd;
    string line;
    string op;
    int segment;
    int unsigned tag;
    int unsigned cores;
    int unsigned low;
    int unsigned high;
    int unsigned low_sum;
    int unsigned high_sum;

    segment = -1;
    fd = $fopen({dir, "/trials.txt"}, "r");
    if (fd == 0) return 0;
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%s", op) != 1) continue;
      if (op == "seg") begin
        segment++;
        low_sum = 0;
        high_sum = 0;
      end else if (op == "cmd" && segment >= 0 &&
                   $sscanf(line, "cmd %h %d %d %d", tag, cores, low, high) == 4 && low <= high) begin
        trial_spans.push_back('{segment, tag, cores, high, low_sum, high_sum + high});
        low_sum += low;
        high_sum += high;
      end else begin
        $fclose(fd);
        return 0;
      end
    end
    $fclose(fd);
    return segment >= 0;
  endfunction

  // A context handed to core 1 or above as hand-over number first to last of the segment
  // must belong to a command of a two-core epoch. Returns the tags of the commands it may
  // belong to, or an empty string when one of them had two cores.
  function automatic string trial_one_core(int unsigned first, int unsigned last);
    string tags = "";
    foreach (trial_spans[i]) begin
      if (trial_spans[i].segment == trial_segment && trial_spans[i].most != 0 &&
          trial_spans[i].first_low <= last && first < trial_spans[i].last_high) begin
        if (trial_spans[i].cores > 1) return "";
        tags = {tags, $sformatf(" %02x", trial_spans[i].tag)};
      end
    end
    return tags == "" ? " none" : tags;
  endfunction

  function automatic gate_activity_t gate_sum(gate_activity_t activity[CORES_MAX]);
    gate_activity_t sum = '{default: 0};
    for (int unsigned core = 0; core < gate_cores; core++) begin
      sum.open_cycles += activity[core].open_cycles;
      sum.closed_cycles += activity[core].closed_cycles;
      sum.forced_cycles += activity[core].forced_cycles;
      sum.closings += activity[core].closings;
      sum.expiries += activity[core].expiries;
      sum.reopens += activity[core].reopens;
      sum.changes += activity[core].changes;
      sum.scan_idle_cycles += activity[core].scan_idle_cycles;
      sum.scan_busy_cycles += activity[core].scan_busy_cycles;
      sum.scan_alone_cycles += activity[core].scan_alone_cycles;
      sum.scan_busy_changes += activity[core].scan_busy_changes;
    end
    return sum;
  endfunction

  function automatic string gate_describe(gate_activity_t activity);
    return $sformatf(
        "%0d open, %0d closed, %0d forced, %0d closings, %0d after hold-off, %0d reopened in hold-off, %0d HOLDOFF changes in hold-off, test_enable_i high in %0d idle and %0d busy cycles, %0d open for it alone, %0d changes of it in busy cycles",
        activity.open_cycles, activity.closed_cycles, activity.forced_cycles, activity.closings,
        activity.expiries, activity.reopens, activity.changes, activity.scan_idle_cycles,
        activity.scan_busy_cycles, activity.scan_alone_cycles, activity.scan_busy_changes);
  endfunction

  // Program check: the gates of all cores together were seen working since the last one
  function automatic void gate_expect_activity(int unsigned line, int unsigned closings,
                                               int unsigned expiries, int unsigned reopens,
                                               int unsigned forced, int unsigned changes,
                                               int unsigned scan_idle, int unsigned scan_busy,
                                               int unsigned scan_alone,
                                               int unsigned scan_changes);
    gate_activity_t sum;
    sum = gate_sum(gate_segment);
    for (int unsigned core = 0; core < gate_cores; core++) begin
      $display("[%0d] clock gate of core %0d: %s", cycle, core, gate_describe(gate_segment[core]));
    end

    // Only restart the count when no minimum is given, because a check of zeros cannot fail
    if ((closings | expiries | reopens | forced | changes | scan_idle | scan_busy | scan_alone |
         scan_changes) != 0) begin
      check(
          sum.closings >= closings && sum.expiries >= expiries && sum.reopens >= reopens &&
              sum.forced_cycles >= forced && sum.changes >= changes &&
              sum.scan_idle_cycles >= scan_idle && sum.scan_busy_cycles >= scan_busy &&
              sum.scan_alone_cycles >= scan_alone && sum.scan_busy_changes >= scan_changes,
          $sformatf(
          "line %0d: clock gate activity of all cores below %0d closings, %0d after hold-off, %0d reopened, %0d forced, %0d changes, %0d idle and %0d busy cycles with test_enable_i high, %0d open for it alone, %0d changes of it in busy cycles",
          line,
          closings,
          expiries,
          reopens,
          forced,
          changes,
          scan_idle,
          scan_busy,
          scan_alone,
          scan_changes
          ));
    end
    foreach (gate_segment[core]) gate_segment[core] = '{default: 0};
  endfunction

  // Program check: some core had work, or none had, when the last abort was written
  function automatic void gate_expect_abort_work(int unsigned line, bit expected);
    string state;
    bit work;
    work = 1'b0;
    state = "";
    for (int unsigned core = 0; core < gate_cores; core++) begin
      work |= abort_work[core];
      state = {state, $sformatf(" %0b", abort_work[core])};
    end
    $display("[%0d] abort written at cycle %0d, %s, work of each core:%s", cycle, abort_cycle,
             abort_seen ? "seen" : "not seen", state);
    check(abort_seen && work == expected, $sformatf(
          "line %0d: the decoder cores had %s work when the abort was written", line,
          expected ? "no" : "some"));
    abort_seen = 1'b0;
  endfunction

  function automatic void gate_report();
    for (int unsigned core = 0; core < gate_cores; core++) begin
      $display("clock gate of core %0d checked every cycle: %s", core,
               gate_describe(gate_total[core]));
      $display("core %0d: %0d contexts handed over, %0d outcomes, %0d ahead of an older trial, longest decode %0d cycles",
               core, core_contexts[core], core_decodes[core], core_overtakes[core],
               core_longest_total[core]);
    end
  endfunction

  // Expected results, one segment per reset
  class scoreboard;
    localparam int DROPPED = -1;

    logic [511:0] exp_record[$];
    int exp_record_segment[$];
    int exp_record_group[$];
    int exp_record_index[$];
    int exp_record_key[$];
    int exp_record_key_high[$];
    logic [31:0] exp_record_value[$];
    logic [511:0] alternatives[int][$];
    int alternative_key[int][$];
    int alternative_key_high[int][$];
    logic [31:0] alternative_value[int][$];
    logic [31:0] observed[int];

    // Names of a record and its alternatives, and how often each name was matched
    string record_sides[int][$];
    int unsigned side_count[string];

    // A record or alternative that depends on an observation: equal to observation key, or with
    // key_high, from observation key to observation key_high, or with NO_HIGH_KEY, from
    // observation key upward
    localparam int NO_HIGH_KEY = -2;
    function bit allowed(int key, int key_high, logic [31:0] value);
      if (key < 0) return 1;
      if (key_high == NO_HIGH_KEY) return observed.exists(key) && observed[key] <= value;
      if (key_high < 0) return observed.exists(key) && observed[key] == value;
      return observed.exists(key) && observed.exists(key_high) && observed[key] <= value &&
          value <= observed[key_high];
    endfunction
    int record_pos;
    logic [16:0] exp_decision[$];
    int exp_decision_segment[$];
    int decision_pos;
    logic [7:0] exp_release[$];
    int exp_release_segment[$];
    int exp_release_group[$];
    int exp_release_index[$];
    int release_pos;
    bit segment_prefix[$];
    int segment;

    int unsigned records_seen;
    int unsigned decisions_seen;
    int unsigned releases_seen;
    int unsigned wake_occasions;
    int unsigned wake_decodes;

    // Count the entries of this segment from a position on
    function int remaining(int segment_of[$], int from);
      int count = 0;
      for (int i = from; i < segment_of.size(); i++) begin
        if (segment_of[i] == segment) count++;
      end
      return count;
    endfunction

    function int remaining_records();
      return remaining(exp_record_segment, record_pos);
    endfunction

    function int remaining_decisions();
      return remaining(exp_decision_segment, decision_pos);
    endfunction

    function int remaining_releases();
      return remaining(exp_release_segment, release_pos);
    endfunction

    function int pending();
      return remaining_records() + remaining_decisions() + remaining_releases();
    endfunction

    // Records of this segment that the block must write, seen or not
    function int segment_records();
      return remaining(exp_record_segment, 0);
    endfunction

    function bit segment_is_prefix();
      return segment < segment_prefix.size() && segment_prefix[segment];
    endfunction

    // A queue fill made fewer pushes than the model: drop the surplus before the last tail
    function void drop_group(int group, int accepted, int tail, int limit);
      int first = accepted - tail;
      int last = limit - tail;
      foreach (exp_record[i]) begin
        if (exp_record_group[i] == group && exp_record_index[i] >= first &&
            exp_record_index[i] < last) begin
          exp_record_segment[i] = DROPPED;
        end
      end
      foreach (exp_release[i]) begin
        if (exp_release_group[i] == group && exp_release_index[i] >= first &&
            exp_release_index[i] < last) begin
          exp_release_segment[i] = DROPPED;
        end
      end
    endfunction

    // Every expected entry before these positions was seen or dropped
    function bit reached(int records, int decisions, int releases);
      skip_dropped();
      return record_pos >= records && decision_pos >= decisions && release_pos >= releases;
    endfunction

    function void skip_dropped();
      while (record_pos < exp_record.size() && exp_record_segment[record_pos] == DROPPED) begin
        record_pos++;
      end
      while (release_pos < exp_release.size() && exp_release_segment[release_pos] == DROPPED) begin
        release_pos++;
      end
    endfunction

    function void check_record(logic [511:0] seen);
      logic [511:0] expected;
      bit match;
      int choice;
      string side;
      records_seen++;
      progress();

      // Collect wake-up statistics from the summaries seen
      if (seen[7:0] == REC_SUMMARY && seen[64+8]) begin
        wake_occasions++;
        wake_decodes += seen[54:48];
      end

      skip_dropped();
      if (record_pos >= exp_record.size() || exp_record_segment[record_pos] != segment) begin
        check(0, $sformatf("unexpected record %0d: %0128h", records_seen - 1, seen));
        return;
      end
      expected = exp_record[record_pos];
      match = seen === expected && allowed(
          exp_record_key[record_pos], exp_record_key_high[record_pos], exp_record_value[record_pos]
      );
      choice = 0;
      if (!match && alternatives.exists(record_pos)) begin
        foreach (alternatives[record_pos][a]) begin
          if (!match && seen === alternatives[record_pos][a] && allowed(
                  alternative_key[record_pos][a],
                  alternative_key_high[record_pos][a],
                  alternative_value[record_pos][a]
              )) begin
            $display("[%0d] record %0d (tag %02h) matches alternative %0d", cycle,
                     records_seen - 1, seen[15:8], a + 1);
            match = 1;
            choice = a + 1;
            expected = seen;
          end
        end
      end

      // Count the side of a crossing that the record shows
      if (match && record_sides.exists(record_pos)) begin
        side = record_sides[record_pos][choice];
        side_count[side] = side_count.exists(side) ? side_count[side] + 1 : 1;
        $display("[%0d] record %0d (tag %02h) shows side %s", cycle, records_seen - 1,
                 seen[15:8], side);
      end
      record_pos++;
      if (!match && alternatives.exists(record_pos - 1)) begin
        $display("  record %0d: %0d alternatives, none allowed by the observations and equal",
                 records_seen - 1, alternatives[record_pos-1].size());
      end
      if (!match && seen === expected) begin
        $display("  record %0d: observation %0d does not allow the expected record",
                 records_seen - 1, exp_record_key[record_pos-1]);
      end
      if (!match) begin
        for (int w = 0; w < RECORD_BEATS; w++) begin
          if (seen[64*w+:64] !== expected[64*w+:64]) begin
            $display("  record %0d word %0d: seen %016h expected %016h", records_seen - 1, w,
                     seen[64*w+:64], expected[64*w+:64]);
          end
        end
      end
      check(match, $sformatf(
            "record %0d (type %0d, tag %02h)", records_seen - 1, expected[7:0], expected[15:8]));
    endfunction

    function void check_decision(logic [16:0] seen);
      decisions_seen++;
      progress();
      if (decision_pos >= exp_decision.size() ||
          exp_decision_segment[decision_pos] != segment) begin
        check(0, $sformatf("unexpected power decision %05h", seen));
        return;
      end
      check(seen === exp_decision[decision_pos], $sformatf(
            "power decision %0d: seen %05h expected %05h",
            decisions_seen - 1,
            seen,
            exp_decision[decision_pos]
            ));
      decision_pos++;
    endfunction

    // Releases are polled, so only the count and the newest tag are visible
    function void check_releases(int unsigned count, logic [7:0] last_tag);
      if (count == 0) return;
      releases_seen += count;
      progress();
      if (remaining_releases() < int'(count)) begin
        check(0, $sformatf("%0d releases seen, %0d expected", count, remaining_releases()));
        release_pos = exp_release.size();
        return;
      end
      for (int i = 0; i < int'(count); i++) begin
        skip_dropped();
        release_pos++;
      end
      check(exp_release[release_pos-1] == last_tag, $sformatf(
            "LLR release %0d: tag %02h expected %02h",
            releases_seen - 1,
            last_tag,
            exp_release[release_pos-1]
            ));
    endfunction

    // Times the records checked so far showed any of the named sides
    function int unsigned sides_seen(string labels[$]);
      int unsigned total = 0;
      foreach (labels[i]) begin
        if (side_count.exists(labels[i])) total += side_count[labels[i]];
      end
      return total;
    endfunction

    // Close the segment at a reset
    function void next_segment();
      if (segment < segment_prefix.size() && !segment_prefix[segment]) begin
        check(pending() == 0, $sformatf(
              "segment %0d ended with %0d expected items unseen", segment, pending()));
      end
      segment++;
      while (record_pos < exp_record.size() && exp_record_segment[record_pos] < segment) begin
        record_pos++;
      end
      while (decision_pos < exp_decision.size() &&
             exp_decision_segment[decision_pos] < segment) begin
        decision_pos++;
      end
      while (release_pos < exp_release.size() && exp_release_segment[release_pos] < segment) begin
        release_pos++;
      end
    endfunction

    // Skip the leading fields of a vector line
    function string after_fields(string line, int count);
      int pos = 0;
      repeat (count) begin
        while (pos < line.len() && line.getc(pos) inside {" ", "\t"}) pos++;
        while (pos < line.len() && !(line.getc(pos) inside {" ", "\t"})) pos++;
      end
      return line.substr(pos, line.len() - 1);
    endfunction

    // Read the expected files
    function bit load(string dir);
      int fd;
      string line;
      string op;
      int seg;
      int group;
      int index;
      logic [63:0] word[8];
      logic [31:0] value[5];
      int key;
      int key_high;
      string words;
      string label;
      int last;
      int names;

      seg = -1;
      fd  = $fopen({dir, "/records.txt"}, "r");
      if (fd == 0) return 0;
      while ($fgets(
          line, fd
      )) begin
        if ($sscanf(line, "%s", op) != 1) continue;
        group = -1;
        index = 0;
        key = -1;
        key_high = -1;
        value[0] = '0;
        if (op == "seg") begin
          seg++;
          segment_prefix.push_back(line.substr(4, 9) == "prefix");
          continue;
        end else if (op == "side") begin
          // Name the record just read and then each of its alternatives
          last = exp_record.size() - 1;
          if (last < 0) return 0;
          for (int i = 1; $sscanf(after_fields(line, i), "%s", label) == 1; i++) begin
            record_sides[last].push_back(label);
          end
          names = 1 + (alternatives.exists(last) ? alternatives[last].size() : 0);
          if (record_sides[last].size() != names) return 0;
          continue;
        end else if (op inside {"rec", "recif", "recin", "orec", "alt", "altif", "altin"}) begin
          // Read the condition or the fill position, then the words after it
          if (op inside {"recif", "altif"}) begin
            if ($sscanf(line, "%s %d %h", op, key, value[0]) != 3) return 0;
            words = after_fields(line, 3);
          end else if (op inside {"recin", "altin"}) begin
            if ($sscanf(line, "%s %d %d %h", op, key, key_high, value[0]) != 4) return 0;
            words = after_fields(line, 4);
          end else if (op == "orec") begin
            if ($sscanf(line, "%s %d %d", op, group, index) != 3) return 0;
            words = after_fields(line, 3);
          end else begin
            words = after_fields(line, 1);
          end
          if ($sscanf(
              words,
              "%h %h %h %h %h %h %h %h",
              word[0],
              word[1],
              word[2],
              word[3],
              word[4],
              word[5],
              word[6],
              word[7]
          ) != RECORD_BEATS) begin
            return 0;
          end
          if (op inside {"alt", "altif", "altin"}) begin
            alternatives[exp_record.size()-1].push_back(
                {word[7], word[6], word[5], word[4], word[3], word[2], word[1], word[0]});
            alternative_key[exp_record.size()-1].push_back(key);
            alternative_key_high[exp_record.size()-1].push_back(key_high);
            alternative_value[exp_record.size()-1].push_back(value[0]);
            continue;
          end
        end else begin
          return 0;
        end
        exp_record.push_back({word[7], word[6], word[5], word[4], word[3], word[2], word[1], word[0]
                             });
        exp_record_segment.push_back(seg);
        exp_record_group.push_back(group);
        exp_record_index.push_back(index);
        exp_record_key.push_back(key);
        exp_record_key_high.push_back(key_high);
        exp_record_value.push_back(value[0]);
      end
      $fclose(fd);

      seg = -1;
      fd  = $fopen({dir, "/decisions.txt"}, "r");
      if (fd == 0) return 0;
      while ($fgets(
          line, fd
      )) begin
        if ($sscanf(line, "%s", op) != 1) continue;
        if (op == "seg") begin
          seg++;
        end else if (op == "dec") begin
          if ($sscanf(
                  line, "dec %h %h %h %h %h", value[0], value[1], value[2], value[3], value[4]
              ) != 5) begin
            return 0;
          end
          exp_decision.push_back(
              {value[0][0], value[1][4:0], value[2][0], value[3][7:0], value[4][0]});
          exp_decision_segment.push_back(seg);
        end else begin
          return 0;
        end
      end
      $fclose(fd);

      seg = -1;
      fd  = $fopen({dir, "/releases.txt"}, "r");
      if (fd == 0) return 0;
      while ($fgets(
          line, fd
      )) begin
        if ($sscanf(line, "%s", op) != 1) continue;
        group = -1;
        index = 0;
        if (op == "seg") begin
          seg++;
          continue;
        end else if (op == "rel") begin
          if ($sscanf(line, "rel %h", value[0]) != 1) return 0;
        end else if (op == "orel") begin
          if ($sscanf(line, "orel %d %d %h", group, index, value[0]) != 3) return 0;
        end else begin
          return 0;
        end
        exp_release.push_back(value[0][7:0]);
        exp_release_segment.push_back(seg);
        exp_release_group.push_back(group);
        exp_release_index.push_back(index);
      end
      $fclose(fd);
      $display("expected: %0d records, %0d decisions, %0d releases in %0d segments",
               exp_record.size(), exp_decision.size(), exp_release.size(), segment_prefix.size());
      return 1;
    endfunction
  endclass

  // APB4 master
  class apb_item;
    bit write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    logic [31:0] rdata;
    bit slverr;
    bit done;
    bit setup_in_reset;
    int unsigned waits;
    longint unsigned at_cycle;
    longint unsigned done_cycle;
  endclass

  class apb_driver;
    virtual plw_tb_if vif;
    mailbox #(apb_item) requests;
    semaphore bus;
    logic [31:0] int_enable;
    logic [31:0] ring_base;
    logic [31:0] ring_size;
    bit ring_changed;
    int unsigned pushes;
    longint unsigned last_done;
    longint unsigned next_at;
    bit trace;
    bit irq_check;
    bit irq_expected;
    bit irq_seen;
    bit irq_setup;
    bit irq_setup_seen;
    int unsigned commit_waits_max;

    function new(virtual plw_tb_if vif);
      this.vif = vif;
      requests = new();
      bus = new(1);
      reset_state();
    endfunction

    function void reset_state();
      int_enable = '0;
      ring_base = '0;
      ring_size = '0;
      ring_changed = 1'b1;
      pushes = 0;
      next_at = 0;
      irq_check = 1'b0;
    endfunction

    function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
      logic [31:0] result = old;
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) result[8*b+:8] = data[8*b+:8];
      end
      return result;
    endfunction

    // Only a commit that is checked may wait, for at most 16 cycles. An access whose setup
    // phase fell in reset takes one more, counted from the end of the reset.
    function void check_waits(apb_item item);
      bit commit;
      int unsigned extra;
      commit = item.write && item.addr == REG_CTRL && item.strb[0] && item.wdata[0];
      extra  = item.setup_in_reset ? 1 : 0;
      if (item.setup_in_reset) begin
        check(item.waits >= extra, $sformatf(
              "APB %s %03h with its setup phase in reset took %0d wait states after the reset",
              item.write ? "write" : "read",
              item.addr,
              item.waits
              ));
      end
      if (commit && !item.slverr) begin
        if (item.waits > commit_waits_max + extra) commit_waits_max = item.waits - extra;
        assure(item.waits <= 16 + extra, $sformatf("commit took %0d APB wait states",
                                                   item.waits));
      end else begin
        assure(item.waits == extra, $sformatf(
               "APB %s %03h%s took %0d wait states, %0d expected",
               item.write ? "write" : "read",
               item.addr,
               commit ? " (refused commit)" : "",
               item.waits,
               extra
               ));
      end
    endfunction

    // Track what software knows about the block
    function void snoop(apb_item item);
      if (item.slverr) return;
      if (item.write) begin
        case (item.addr)
          REG_INT_ENABLE: int_enable = merge(int_enable, item.wdata, item.strb) & 32'h7f;
          REG_RING_BASE: begin
            ring_base = merge(ring_base, item.wdata, item.strb) & 32'hffff_ffc0;
            ring_changed = 1'b1;
          end
          REG_RING_SIZE: begin
            ring_size = merge(ring_size, item.wdata, item.strb) & 32'hf;
            ring_changed = 1'b1;
          end
          REG_CMD_PUSH: if (item.strb[0] && item.wdata[0]) pushes++;
          default: ;
        endcase
      end else if (item.addr == REG_INT_STATUS) begin
        irq_expected = |(item.rdata & int_enable & 32'h7f);
        irq_seen = vif.irq;
        irq_setup_seen = irq_setup;
        irq_check = 1'b1;
      end
    endfunction

    task run();
      apb_item current;
      bit setup;
      bit access;
      setup = 0;
      access = 0;
      vif.apb_req = '0;
      forever begin
        @(negedge vif.clk);
        if (access) begin
          // hold the access phase
        end else if (setup) begin
          vif.apb_req.penable = 1'b1;
          setup = 0;
          access = 1;
        end else if (requests.try_peek(
                current
            ) && (current.at_cycle == 0 || cycle + 1 >= current.at_cycle)) begin
          // A timed transfer starts its setup phase one cycle before its access cycle
          void'(requests.try_get(current));
          vif.apb_req.psel = 1'b1;
          vif.apb_req.penable = 1'b0;
          vif.apb_req.pwrite = current.write;
          vif.apb_req.paddr = current.addr;
          vif.apb_req.pwdata = current.write ? current.wdata : $urandom();
          vif.apb_req.pstrb = current.write ? current.strb : 4'h0;
          vif.apb_req.pprot = 3'($urandom());
          current.setup_in_reset = vif.in_reset;
          setup = 1;
        end else begin
          vif.apb_req.psel = 1'b0;
          vif.apb_req.penable = 1'b0;
        end
        #(SETTLE);

        // Keep irq_o of the setup phase, because the read is decoded there and its data can be
        // a cycle older than irq_o in the access phase
        if (setup) irq_setup = vif.irq;

        // Interrupt follows INT_STATUS & INT_ENABLE within a cycle
        if (irq_check && !access) begin
          assure(irq_setup_seen == irq_expected || irq_seen == irq_expected ||
                 vif.irq == irq_expected, $sformatf(
                 "irq_o %0b does not follow INT_STATUS & INT_ENABLE (%0b)", vif.irq, irq_expected));
          irq_check = 1'b0;
        end

        if (access && !vif.apb_rsp.pready && !vif.in_reset) current.waits++;
        if (access && vif.apb_rsp.pready) begin
          current.rdata = vif.apb_rsp.prdata;
          current.slverr = vif.apb_rsp.pslverr;
          current.done_cycle = cycle;
          current.done = 1'b1;
          access = 0;
          snoop(current);
          check_waits(current);
          if (trace) begin
            $display("[%0d] APB %s %03h %08h%s", cycle, current.write ? "write" : "read ",
                     current.addr, current.write ? current.wdata : current.rdata,
                     current.slverr ? " PSLVERR" : "");
          end
        end
      end
    endtask

    task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
      apb_item item = new();
      item.write = write;
      item.addr  = addr;
      item.wdata = wdata;
      item.strb  = strb;
      bus.get(1);
      item.at_cycle = next_at;
      next_at = 0;
      requests.put(item);
      while (!item.done) @(posedge vif.clk);
      bus.put(1);
      last_done = item.done_cycle;
      rdata = item.rdata;
      slverr = item.slverr;
      if (item.at_cycle != 0) begin
        check(item.done_cycle == item.at_cycle, $sformatf(
              "APB transfer to %03h in cycle %0d, placed for cycle %0d",
              addr,
              item.done_cycle,
              item.at_cycle
              ));
      end
    endtask

    task automatic write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf,
                         bit expect_error = 0);
      logic [31:0] rdata;
      bit slverr;
      transfer(1, addr, data, strb, rdata, slverr);
      check(slverr == expect_error, $sformatf(
            "write %03h <- %08h strb %0h: PSLVERR %0b expected %0b",
            addr,
            data,
            strb,
            slverr,
            expect_error
            ));
    endtask

    task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
      transfer(0, addr, '0, 4'h0, data, slverr);
    endtask
  endclass

  // Demodulator: LLR buffer, image loading and release tracking
  class llr_image;
    int id;
    int base;
    int beats;
    int release_index;
    logic [127:0] data[];
  endclass

  class llr_demod;
    virtual plw_tb_if vif;
    int unsigned latency;
    logic [127:0] mem[LLR_BEATS];
    int owner[LLR_BEATS];
    llr_image images[int];
    llr_image live[$];
    int unsigned releases;
    longint unsigned reads;
    bit pipe_en[$];
    int pipe_addr[$];

    function new(virtual plw_tb_if vif, int unsigned latency);
      this.vif = vif;
      this.latency = latency;
      for (int a = 0; a < LLR_BEATS; a++) begin
        mem[a]   = random_beat();
        owner[a] = -1;
      end
    endfunction

    function bit load_images(string dir);
      int fd;
      string line;
      int id;
      int base;
      int beats;
      int address;
      logic [127:0] data;
      llr_image image;
      string word;
      int rows = 0;
      fd = $fopen({dir, "/images.txt"}, "r");
      if (fd == 0) return 0;
      while ($fgets(
          line, fd
      )) begin
        if ($sscanf(line, "image %d %d %d", id, base, beats) == 3) begin
          image = new();
          image.id = id;
          image.base = base;
          image.beats = beats;
          image.release_index = -1;
          image.data = new[beats];
          images[id] = image;
        end else if (image != null && $sscanf(line, "%d %h", address, data) == 2 &&
                     address >= image.base && address < image.base + image.beats) begin
          image.data[address-image.base] = data;
          rows++;
        end else if ($sscanf(line, "%s", word) == 1) begin
          $display("unparsed image line: %s", line);
          return 0;
        end
      end
      $fclose(fd);
      foreach (images[i]) rows -= images[i].beats;
      $display("loaded %0d LLR buffer images", images.size());
      return rows == 0;
    endfunction

    function bit overlaps(llr_image a, llr_image b);
      return a.base < b.base + b.beats && b.base < a.base + a.beats;
    endfunction

    function bit is_released(llr_image image);
      return image.release_index < 0 || releases > image.release_index;
    endfunction

    // Poison a released region so that a late read decodes garbage
    function void note_releases(int unsigned total);
      llr_image still[$];
      releases = total;
      foreach (live[i]) begin
        if (is_released(live[i])) begin
          for (int b = 0; b < live[i].beats; b++) begin
            int a = (live[i].base + b) % LLR_BEATS;
            if (owner[a] == live[i].id) begin
              mem[a]   = random_beat();
              owner[a] = -1;
            end
          end
        end else begin
          still.push_back(live[i]);
        end
      end
      live = still;
    endfunction

    // Write an occasion only after every earlier occupant of its region was released. The
    // region stays in use until the release of the last of the share pushes from push_index.
    task automatic load(int id, int unsigned push_index, int unsigned share);
      llr_image image;
      bit busy;
      if (!images.exists(id)) begin
        check(0, $sformatf("image %0d missing from the vectors", id));
        return;
      end
      image = images[id];
      forever begin
        busy = 0;
        foreach (live[i]) begin
          if (overlaps(live[i], image) && !is_released(live[i])) busy = 1;
        end
        if (!busy) break;
        @(posedge vif.clk);
      end
      image.release_index = push_index + share - 1;
      for (int b = 0; b < image.beats; b++) begin
        mem[(image.base+b)%LLR_BEATS]   = image.data[b];
        owner[(image.base+b)%LLR_BEATS] = id;
      end
      live.push_back(image);
    endtask

    function void reset_state();
      live.delete();
      foreach (owner[a]) owner[a] = -1;
      releases = 0;
      pipe_en.delete();
      pipe_addr.delete();
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_ni) begin
          pipe_en.delete();
          pipe_addr.delete();
        end
        pipe_en.push_back(vif.rst_ni && vif.llr_req.en === 1'b1);
        pipe_addr.push_back(int'(vif.llr_req.addr));
        if (vif.rst_ni && vif.llr_req.en === 1'b1) begin
          reads++;

          // Every read must fall in an occasion that is loaded and not yet released
          assure(owner[int'(vif.llr_req.addr)] >= 0, $sformatf(
                 "LLR read of beat %0d, which holds no occasion waiting for its release",
                 vif.llr_req.addr
                 ));
        end
        if (pipe_en.size() > latency) begin
          bit en = pipe_en.pop_front();
          int addr = pipe_addr.pop_front();
          vif.llr_rsp.data = en ? mem[addr] : random_beat();
        end else begin
          vif.llr_rsp.data = random_beat();
        end
      end
    endtask
  endclass

  // AXI4 write slave with stalls and injected error responses
  class axi_slave;
    virtual plw_tb_if vif;
    apb_driver apb;
    int unsigned max_outstanding;
    logic [AXI_ID_BITS-1:0] id;
    logic [63:0] mem[longint unsigned];
    int unsigned aw_stall;
    int unsigned w_stall;
    int unsigned b_stall;
    int unsigned b_gather;
    int unsigned error_resp[int unsigned];
    int unsigned bursts;
    int unsigned segment_bursts;
    int unsigned segment_errors;
    int unsigned placed_errors;
    int unsigned outstanding;
    int unsigned okay_count;
    longint unsigned okay_cycle[$];

    logic [31:0] aw_addr[$];
    int unsigned aw_number[$];
    logic [63:0] w_data[$];
    bit w_last[$];
    int unsigned beat;
    int unsigned b_number[$];
    int unsigned b_resp[$];
    longint unsigned b_time[$];
    bit b_active;

    function new(virtual plw_tb_if vif, apb_driver apb, int unsigned max_outstanding,
                 logic [AXI_ID_BITS-1:0] id);
      this.vif = vif;
      this.apb = apb;
      this.max_outstanding = max_outstanding;
      this.id = id;
      aw_stall = 0;
      w_stall = 0;
      b_stall = 0;
      b_gather = 1;
    endfunction

    function void reset_state();
      aw_addr.delete();
      aw_number.delete();
      w_data.delete();
      w_last.delete();
      b_number.delete();
      b_resp.delete();
      b_time.delete();
      beat = 0;
      outstanding = 0;
      b_active = 0;
    endfunction

    // Place an error response on the burst offset places after the last one accepted
    function void place_error(int unsigned offset, int unsigned resp);
      error_resp[bursts+offset] = resp;
      placed_errors++;
    endfunction

    // Compare the bursts of a segment with its records and the rewrites of its failed bursts.
    // Each failed burst is written once more after the clear, so a segment that ran to its end
    // takes exactly one burst per record and per placed error, and a segment cut short by a
    // reset takes no more.
    function void close_segment(int records, bit prefix);
      int unsigned expected = records + placed_errors;
      $display("[%0d] AXI bursts of the segment: %0d, %0d records and %0d error responses placed",
               cycle, segment_bursts, records, placed_errors);
      if (prefix) begin
        check(segment_bursts <= expected, $sformatf(
              "%0d AXI bursts before the reset, at most %0d expected", segment_bursts, expected));
      end else begin
        check(segment_errors == placed_errors, $sformatf(
              "%0d error responses given, %0d placed", segment_errors, placed_errors));
        check(segment_bursts == expected, $sformatf(
              "%0d AXI bursts, %0d expected", segment_bursts, expected));
      end
      segment_bursts = 0;
      segment_errors = 0;
      placed_errors  = 0;
    endfunction

    function logic [63:0] read_word(longint unsigned address);
      longint unsigned index = address >> 3;
      return mem.exists(index) ? mem[index] : 64'hdead_beef_dead_beef;
    endfunction

    function logic [511:0] read_record(longint unsigned address);
      logic [511:0] record;
      for (int w = 0; w < RECORD_BEATS; w++) record[64*w+:64] = read_word(address + 8 * w);
      return record;
    endfunction

    // Pair W beats with addresses in order
    function void assemble();
      while (aw_addr.size() > 0 && w_data.size() > 0) begin
        logic [63:0] data = w_data.pop_front();
        bit last = w_last.pop_front();
        int unsigned number = aw_number[0];
        bit error = error_resp.exists(number);
        assure(last == (beat == RECORD_BEATS - 1), $sformatf(
               "burst %0d: WLAST %0b on beat %0d", number, last, beat));
        mem[(longint'(aw_addr[0])>>3)+beat] = error ? 64'hbad0_bad0_bad0_bad0 : data;
        beat++;
        if (last || beat == RECORD_BEATS) begin
          void'(aw_addr.pop_front());
          void'(aw_number.pop_front());
          b_number.push_back(number);
          b_resp.push_back(error ? error_resp[number] : AXI_RESP_OKAY);
          b_time.push_back(cycle + (b_stall > 0 ? $urandom_range(b_stall) : 0));
          beat = 0;
        end
      end
    endfunction

    task run();
      vif.axi_rsp = '0;
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_ni) begin
          reset_state();
          vif.axi_rsp = '0;
          continue;
        end
        vif.axi_rsp.aw_ready = $urandom_range(99) >= aw_stall;
        vif.axi_rsp.w_ready  = $urandom_range(99) >= w_stall;

        // Present the oldest response once its delay and the gathering allow
        if (!b_active && b_number.size() > 0 && b_time[0] <= cycle &&
            (b_number.size() >= b_gather || cycle - b_time[0] > 400 || aw_addr.size() == 0 &&
             outstanding < b_gather && cycle - b_time[0] > 200)) begin
          b_active = 1;
        end
        vif.axi_rsp.b_valid = b_active;
        vif.axi_rsp.b.id = id;
        vif.axi_rsp.b.resp = b_active ? 2'(b_resp[0]) : 2'($urandom());
        #(SETTLE);

        if (vif.axi_req.aw_valid && vif.axi_rsp.aw_ready) begin
          // Every burst must land in a slot of the ring that software has set up
          assure(32'(vif.axi_req.aw.addr - apb.ring_base) < 32'(64) << apb.ring_size[3:0],
                 $sformatf("burst %0d to %08h, outside the ring of %0d slots at %08h", bursts,
                           vif.axi_req.aw.addr, 1 << apb.ring_size[3:0], apb.ring_base));
          aw_addr.push_back(vif.axi_req.aw.addr);
          aw_number.push_back(bursts);
          if (error_resp.exists(bursts)) segment_errors++;
          bursts++;
          segment_bursts++;
          outstanding++;
          assure(outstanding <= max_outstanding, $sformatf(
                 "%0d bursts outstanding, limit %0d", outstanding, max_outstanding));
        end
        if (vif.axi_req.w_valid && vif.axi_rsp.w_ready) begin
          w_data.push_back(vif.axi_req.w.data);
          w_last.push_back(vif.axi_req.w.last);
        end
        if (b_active && vif.axi_req.b_ready) begin
          if (b_resp[0] == AXI_RESP_OKAY) begin
            okay_count++;
            okay_cycle.push_back(cycle + 1);
          end
          void'(b_number.pop_front());
          void'(b_resp.pop_front());
          void'(b_time.pop_front());
          outstanding--;
          b_active = 0;
          progress();
        end
        assemble();
      end
    endtask
  endclass

  // Power controller
  class power_ctrl;
    virtual plw_tb_if vif;
    scoreboard board;
    int unsigned mode;
    int unsigned ready_percent;

    function new(virtual plw_tb_if vif, scoreboard board);
      this.vif = vif;
      this.board = board;
      mode = 0;
      ready_percent = 50;
    endfunction

    task run();
      vif.pwr_rsp = '0;
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_ni) begin
          vif.pwr_rsp.ready = 1'b0;
          continue;
        end
        case (mode)
          1: vif.pwr_rsp.ready = 1'b0;
          2: vif.pwr_rsp.ready = 1'b1;
          default: vif.pwr_rsp.ready = $urandom_range(99) < ready_percent;
        endcase
        #(SETTLE);
        if (vif.pwr_req.valid && vif.pwr_rsp.ready) begin
          board.check_decision({
                               vif.pwr_req.wake,
                               vif.pwr_req.dormancy,
                               vif.pwr_req.dormancy_valid,
                               vif.pwr_req.window_tag,
                               vif.pwr_req.from_hit
                               });
        end
      end
    endtask
  endclass

  // Software: release polling and ring reading
  class software;
    apb_driver apb;
    axi_slave axi;
    llr_demod demod;
    scoreboard board;
    bit polling;
    bit reading;
    bit busy;
    longint unsigned resume_cycle;
    logic [15:0] read_ptr;
    logic [7:0] release_count;
    int unsigned release_total;

    function new(apb_driver apb, axi_slave axi, llr_demod demod, scoreboard board);
      this.apb = apb;
      this.axi = axi;
      this.demod = demod;
      this.board = board;
      polling = 0;
      reading = 1;
      reset_state();
    endfunction

    function void reset_state();
      read_ptr = '0;
      release_count = '0;
      release_total = 0;
    endfunction

    task automatic poll_once();
      logic [31:0] data;
      bit slverr;
      logic [15:0] write_ptr;
      logic [7:0] delta;
      int unsigned slots;
      logic [15:0] start_ptr;

      // Collect releases
      apb.read(REG_LLR_RELEASE, data, slverr);
      assure(!slverr, "LLR_RELEASE read PSLVERR");
      delta = data[15:8] - release_count;
      if (delta != 0) begin
        board.check_releases(delta, data[7:0]);
        release_count = data[15:8];
        release_total += delta;
        demod.note_releases(release_total);
      end
      if (!reading || cycle < resume_cycle) return;

      // Read new records. Take the ring change after the pointer read, because a ring write
      // from the program can complete between the two and has already zeroed the pointers.
      apb.read(REG_RING_WR_PTR, data, slverr);
      assure(!slverr, "RING_WR_PTR read PSLVERR");
      if (apb.ring_changed) begin
        read_ptr = '0;
        apb.ring_changed = 0;
      end
      write_ptr = data[15:0];
      slots = 1 << apb.ring_size[3:0];
      if (32'(16'(write_ptr - read_ptr)) > slots) begin
        check(0, $sformatf(
              "RING_WR_PTR %0d more than %0d slots past RING_RD_PTR %0d", write_ptr, slots, read_ptr
              ));
        read_ptr = write_ptr;
      end
      start_ptr = read_ptr;
      while (read_ptr != write_ptr) begin
        longint unsigned address;
        address = longint'(apb.ring_base) + 64 * longint'(read_ptr % slots);
        board.check_record(axi.read_record(address));
        read_ptr++;
      end
      if (read_ptr != start_ptr) apb.write(REG_RING_RD_PTR, {16'h0, read_ptr});
    endtask

    task run(virtual plw_tb_if vif);
      forever begin
        if (polling && vif.rst_ni) begin
          busy = 1;
          poll_once();
          busy = 0;
        end
        repeat (8) @(posedge vif.clk);
      end
    endtask
  endclass

endpackage
