// Configuration check at commit

module plw_regs_check
  import plw_pkg::*;
#(
  parameter  int unsigned LIST_MAX    = LIST_SIZE_MAX,
  parameter  int unsigned DEC_CORES   = DEC_CORES_MAX,
  localparam int unsigned INDEX_WIDTH = 4
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             start_i,
  input  plw_cfg_t                         shadow_i,
  input  plw_cfg_t                         active_i,
  output logic                             finishing_o,
  output logic                             done_o,
  output plw_cfg_error_e                   code_o,
  output logic           [INDEX_WIDTH-1:0] index_o,
  output logic                             wake_changed_o
);

  localparam int unsigned NUM_CHECKS = 22;
  localparam int unsigned MAX_ENTRIES = NUM_SIZE_CLASSES;
  localparam int unsigned NUM_STAGES = 4;

  typedef logic [INDEX_WIDTH-1:0] index_t;
  typedef logic [NUM_SEARCH_SPACES-1:0][NUM_CELLS-1:1] set_cell_bits_t;

  // Codes in check order. Code 15 is the pending refusal and has no check.
  localparam plw_cfg_error_e [NUM_CHECKS-1:0] CHECK_CODE = {
    CFG_ERR_SET_CELL_WAKE,
    CFG_ERR_CORES,
    CFG_ERR_CIF_POSITION,
    CFG_ERR_CELL_CLASS,
    CFG_ERR_SET_CELL_UNCONFIGURED,
    CFG_ERR_SET_CELL_COMMON,
    CFG_ERR_CELL_NCI_DUP,
    CFG_ERR_CELL_NCI_ZERO,
    CFG_ERR_WAKE_POSITION,
    CFG_ERR_FIELD,
    CFG_ERR_PS_RNTI,
    CFG_ERR_CLASS_RNTI,
    CFG_ERR_PAYLOAD_SIZE,
    CFG_ERR_CANDIDATE_COUNT,
    CFG_ERR_SET_CORESET,
    CFG_ERR_SHIFT_INDEX,
    CFG_ERR_INTERLEAVER_C,
    CFG_ERR_INTERLEAVER_SIZE,
    CFG_ERR_BUNDLE_SIZE,
    CFG_ERR_DURATION,
    CFG_ERR_CORESET_EMPTY,
    CFG_ERR_LIST_SIZE
  };

  // Results of each entry on its own, before monitoring is known
  typedef struct packed {
    logic                                               list_size;
    logic [NUM_CORESETS-1:0]                            coreset_empty;
    logic [NUM_CORESETS-1:0]                            duration;
    logic [NUM_CORESETS-1:0]                            bundle_size;
    logic [NUM_CORESETS-1:0]                            interleaver_size;
    logic [NUM_CORESETS-1:0]                            interleaver_c;
    logic [NUM_CORESETS-1:0]                            shift_index;
    logic [NUM_SEARCH_SPACES-1:0]                       set_coreset;
    logic [NUM_SEARCH_SPACES-1:0]                       set_count;
    set_cell_bits_t                                     cell_count;
    logic [NUM_SEARCH_SPACES-1:0][NUM_SIZE_CLASSES-1:0] no_shared_rnti;
    logic [NUM_SIZE_CLASSES-1:0]                        payload_bad;
    logic [NUM_RNTIS-1:0]                               ps_rnti;
    logic [NUM_SIZE_CLASSES-1:0]                        field_bad;
    logic [NUM_SIZE_CLASSES-1:0]                        wake_bad;
    logic [NUM_CELLS-1:1]                               nci_zero;
    logic [NUM_CELLS-1:1]                               nci_dup;
    logic [NUM_SIZE_CLASSES-1:0]                        cif_bad;
    logic                                               cores;
    logic                                               wake_ctrl_changed;
    logic [NUM_RNTIS-1:0]                               rnti_changed;
    logic [NUM_SEARCH_SPACES-1:0]                       set_changed;
  } entry_check_t;

  // Per-entry results, in check order
  typedef struct packed {
    logic                         list_size;
    logic [NUM_CORESETS-1:0]      coreset_empty;
    logic [NUM_CORESETS-1:0]      duration;
    logic [NUM_CORESETS-1:0]      bundle_size;
    logic [NUM_CORESETS-1:0]      interleaver_size;
    logic [NUM_CORESETS-1:0]      interleaver_c;
    logic [NUM_CORESETS-1:0]      shift_index;
    logic [NUM_SEARCH_SPACES-1:0] set_coreset;
    logic [NUM_SEARCH_SPACES-1:0] candidate_count;
    logic [NUM_SIZE_CLASSES-1:0]  payload_size;
    logic [NUM_SEARCH_SPACES-1:0] class_rnti;
    logic [NUM_RNTIS-1:0]         ps_rnti;
    logic [NUM_SIZE_CLASSES-1:0]  field;
    logic [NUM_SIZE_CLASSES-1:0]  wake_position;
    logic [NUM_CELLS-1:0]         cell_nci_zero;
    logic [NUM_CELLS-1:0]         cell_nci_dup;
    logic [NUM_SEARCH_SPACES-1:0] set_cell_common;
    logic [NUM_SEARCH_SPACES-1:0] set_cell_unconfigured;
    logic [NUM_SEARCH_SPACES-1:0] cell_class;
    logic [NUM_SIZE_CLASSES-1:0]  cif_position;
    logic                         cores;
    logic [NUM_SEARCH_SPACES-1:0] set_cell_wake;
    logic                         wake_changed;
  } entry_fail_t;

  logic           [NUM_STAGES-1:0]                  stage_valid_q;

  entry_check_t                                     entry_check_d;
  entry_check_t                                     entry_check_q;
  entry_fail_t                                      entry_fail_d;
  entry_fail_t                                      entry_fail_q;

  logic           [NUM_CHECKS-1:0][MAX_ENTRIES-1:0] fail_matrix;
  logic           [NUM_CHECKS-1:0]                  check_fail_d;
  logic           [NUM_CHECKS-1:0]                  check_fail_q;
  index_t         [NUM_CHECKS-1:0]                  check_index_d;
  index_t         [NUM_CHECKS-1:0]                  check_index_q;
  logic                                             wake_changed_q;

  plw_cfg_error_e                                   code_d;
  plw_cfg_error_e                                   code_q;
  index_t                                           index_d;
  index_t                                           index_q;
  logic                                             result_wake_changed_q;

  // Cross-carrier entries that take part, set enable included
  set_cell_bits_t                                   entry_on;

  // Lowest set bit of an entry vector
  function automatic index_t first_one(logic [MAX_ENTRIES-1:0] vector);
    index_t index;
    logic   found;
    index = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < MAX_ENTRIES; i++) begin
      if (vector[i] && !found) begin
        index = index_t'(i);
        found = 1'b1;
      end
    end
    return index;
  endfunction

  // Test for a multiple of 3 by the base-4 digit sum
  function automatic logic multiple_of_three(logic [5:0] value);
    logic [3:0] digit_sum;
    digit_sum = 4'(value[1:0]) + 4'(value[3:2]) + 4'(value[5:4]);
    return digit_sum inside {4'd0, 4'd3, 4'd6, 4'd9};
  endfunction

  // Test candidate counts against the per-level limit
  function automatic logic count_too_large(logic [NUM_LEVELS-1:0][3:0] counts);
    logic too_large;
    too_large = 1'b0;
    for (int unsigned j = 0; j < NUM_LEVELS; j++) begin
      too_large |= counts[j] > 4'(MAX_CANDIDATES_PER_LEVEL);
    end
    return too_large;
  endfunction

  always_comb begin
    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      for (int unsigned c = 1; c < NUM_CELLS; c++) begin
        entry_on[s][c] = shadow_i.search_space[s].enable && shadow_i.ss_cell[s][c].configured;
      end
    end
  end

  // Stage 1: evaluate every entry on its own
  always_comb begin
    logic [NUM_RNTIS-1:0] rnti_enabled;
    logic [NUM_RNTIS-1:0] ps_enabled;
    logic                 ps_seen;

    entry_check_d = '0;

    entry_check_d.list_size = !(shadow_i.list_size inside {4'd1, 4'd2, 4'd4, 4'd8}) ||
        shadow_i.list_size > 4'(LIST_MAX);
    entry_check_d.cores = shadow_i.cores == '0 || 32'(shadow_i.cores) > DEC_CORES;

    // CORESET geometry
    for (int unsigned p = 0; p < NUM_CORESETS; p++) begin
      logic       enable;
      logic       interleaved;
      logic [5:0] groups;
      logic [1:0] duration;
      logic [2:0] bundle;
      logic [2:0] interleaver;
      logic       odd_cces;
      logic       cces_multiple_of_three;
      logic       need_even;
      logic       need_three;

      enable                         = shadow_i.coreset[p].enable;
      interleaved                    = shadow_i.coreset[p].interleaved;
      groups                         = shadow_i.coreset[p].num_groups;
      duration                       = shadow_i.coreset[p].duration;
      bundle                         = shadow_i.coreset[p].bundle_size;
      interleaver                    = shadow_i.coreset[p].interleaver_size;

      entry_check_d.coreset_empty[p] = enable && (groups == '0 || groups > 6'(MAX_GROUPS));
      entry_check_d.duration[p]      = enable && duration == '0;

      if (!interleaved) begin
        entry_check_d.bundle_size[p] = enable && bundle != 3'd6;
      end else if (duration == 2'd3) begin
        entry_check_d.bundle_size[p] = enable && !(bundle inside {3'd3, 3'd6});
      end else begin
        entry_check_d.bundle_size[p] = enable && !(bundle inside {3'd2, 3'd6});
      end

      entry_check_d.interleaver_size[p] = enable && interleaved &&
          !(interleaver inside {3'd2, 3'd3, 3'd6});

      // 6 x groups x duration must divide by bundle x interleaver size. With both
      // sizes legal that needs only the parity and the residue mod 3 of
      // groups x duration, so no divider is built.
      odd_cces = groups[0] && duration[0];
      cces_multiple_of_three = multiple_of_three(groups) || duration == 2'd3;
      need_even = (bundle inside {3'd2, 3'd6}) && (interleaver inside {3'd2, 3'd6});
      need_three = (bundle inside {3'd3, 3'd6}) && (interleaver inside {3'd3, 3'd6});
      entry_check_d.interleaver_c[p] = enable && interleaved &&
          ((need_even && odd_cces) || (need_three && !cces_multiple_of_three));

      entry_check_d.shift_index[p] = enable && interleaved &&
          shadow_i.coreset[p].shift_index > 9'(MAX_SHIFT_INDEX);
    end

    // RNTI entries
    for (int unsigned r = 0; r < NUM_RNTIS; r++) begin
      rnti_enabled[r] = shadow_i.rnti[r].enable;
      ps_enabled[r]   = shadow_i.rnti[r].enable && shadow_i.rnti[r].ps_rnti;
    end
    ps_seen = 1'b0;
    for (int unsigned r = 0; r < NUM_RNTIS; r++) begin
      entry_check_d.ps_rnti[r] = ps_enabled[r] && ps_seen;
      ps_seen |= ps_enabled[r];
    end

    // Search space sets and their cross-carrier entries
    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      logic coreset_enabled;

      coreset_enabled = 1'b0;
      for (int unsigned p = 0; p < NUM_CORESETS; p++) begin
        if (shadow_i.search_space[s].coreset == 2'(p)) begin
          coreset_enabled = shadow_i.coreset[p].enable;
        end
      end
      entry_check_d.set_coreset[s] = shadow_i.search_space[s].enable && !coreset_enabled;
      entry_check_d.set_count[s]   = count_too_large(shadow_i.search_space[s].num_candidates);
      for (int unsigned c = 1; c < NUM_CELLS; c++) begin
        entry_check_d.cell_count[s][c] = count_too_large(shadow_i.ss_cell[s][c].num_candidates);
      end

      for (int unsigned k = 0; k < NUM_SIZE_CLASSES; k++) begin
        entry_check_d.no_shared_rnti[s][k] = (shadow_i.search_space[s].rnti_mask &
            shadow_i.size_class[k].rnti_mask & rnti_enabled) == '0;
      end
    end

    // Size classes
    for (int unsigned k = 0; k < NUM_SIZE_CLASSES; k++) begin
      logic [8:0] payload;
      logic [8:0] wake_end;
      logic [8:0] cif_end;
      logic [2:0] dormancy;

      payload = 9'(shadow_i.size_class[k].payload_size);
      dormancy = shadow_i.size_class[k].dormancy_bits;

      entry_check_d.payload_bad[k] = payload < 9'(PAYLOAD_MIN) || payload > 9'(PAYLOAD_MAX);

      for (int unsigned f = 0; f < NUM_FIELDS; f++) begin
        logic [5:0] width;
        logic [8:0] field_end;

        width     = shadow_i.size_class[k].fields[f].width;
        field_end = 9'(shadow_i.size_class[k].fields[f].offset) + 9'(width);
        if (width > 6'd32 || field_end > payload) begin
          entry_check_d.field_bad[k] = 1'b1;
        end
      end

      wake_end = 9'(shadow_i.size_class[k].wake_position) + 9'(dormancy) + 9'd1;
      entry_check_d.wake_bad[k] = dormancy > 3'd5 || wake_end > payload;

      cif_end = 9'(shadow_i.size_class[k].cif_position) + 9'd3;
      entry_check_d.cif_bad[k] = shadow_i.size_class[k].cif_valid && cif_end > payload;
    end

    // Fail a repeated n_CI at its later entry
    for (int unsigned c = 1; c < NUM_CELLS; c++) begin
      entry_check_d.nci_zero[c] = shadow_i.sched_cell[c].configured && shadow_i.sched_cell[c].n_ci == '0;
      for (int unsigned e = 1; e < c; e++) begin
        if (shadow_i.sched_cell[e].configured && shadow_i.sched_cell[e].n_ci == shadow_i.sched_cell[c].n_ci) begin
          entry_check_d.nci_dup[c] = shadow_i.sched_cell[c].configured;
        end
      end
    end

    // Wake-up configuration changes
    entry_check_d.wake_ctrl_changed = shadow_i.wake != active_i.wake;
    for (int unsigned r = 0; r < NUM_RNTIS; r++) begin
      entry_check_d.rnti_changed[r] =
          (shadow_i.rnti[r].ps_rnti != active_i.rnti[r].ps_rnti) ||
          (shadow_i.rnti[r].ps_rnti && shadow_i.rnti[r].value != active_i.rnti[r].value);
    end
    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      entry_check_d.set_changed[s] =
          (shadow_i.search_space[s].wake_up || active_i.search_space[s].wake_up) &&
          (shadow_i.search_space[s] != active_i.search_space[s] ||
           shadow_i.ss_cell[s] != active_i.ss_cell[s]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      entry_check_q <= entry_check_d;
    end
  end

  // Stage 2: qualify the entries by what enabled sets monitor. The masks are read from the
  // shadow again, which holds still until the check is done.
  always_comb begin
    logic [NUM_SIZE_CLASSES-1:0] own_monitored;
    logic [NUM_SIZE_CLASSES-1:0] monitored;
    logic [NUM_SIZE_CLASSES-1:0] wake_monitored;

    entry_fail_d   = '0;
    own_monitored  = '0;
    monitored      = '0;
    wake_monitored = '0;

    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      logic                        enable;
      logic [NUM_SIZE_CLASSES-1:0] set_classes;
      logic                        count_fail;
      logic                        rnti_fail;
      logic                        any_entry;
      logic                        unconfigured;
      logic                        class_fail;

      enable       = shadow_i.search_space[s].enable;
      set_classes  = enable ? shadow_i.search_space[s].class_mask : '0;
      count_fail   = entry_check_q.set_count[s];
      rnti_fail    = |(shadow_i.search_space[s].class_mask & entry_check_q.no_shared_rnti[s]);
      any_entry    = 1'b0;
      unconfigured = 1'b0;
      class_fail   = 1'b0;

      for (int unsigned c = 1; c < NUM_CELLS; c++) begin
        if (entry_on[s][c]) begin
          set_classes |= shadow_i.ss_cell[s][c].class_mask;
          count_fail |= entry_check_q.cell_count[s][c];
          rnti_fail |= |(shadow_i.ss_cell[s][c].class_mask & entry_check_q.no_shared_rnti[s]);
          any_entry = 1'b1;
          unconfigured |= !shadow_i.sched_cell[c].configured;
          class_fail |= |(shadow_i.ss_cell[s][c].class_mask & entry_check_q.payload_bad);
        end
      end

      if (enable) begin
        own_monitored |= shadow_i.search_space[s].class_mask;
      end
      monitored |= set_classes;
      if (shadow_i.search_space[s].wake_up) begin
        wake_monitored |= set_classes;
      end

      entry_fail_d.set_coreset[s]           = entry_check_q.set_coreset[s];
      entry_fail_d.candidate_count[s]       = enable && count_fail;
      entry_fail_d.class_rnti[s]            = enable && rnti_fail;
      entry_fail_d.set_cell_common[s]       = shadow_i.search_space[s].common && any_entry;
      entry_fail_d.set_cell_unconfigured[s] = unconfigured;
      entry_fail_d.cell_class[s]            = class_fail;
      entry_fail_d.set_cell_wake[s]         = shadow_i.search_space[s].wake_up && any_entry;
    end

    entry_fail_d.list_size = entry_check_q.list_size;
    entry_fail_d.coreset_empty = entry_check_q.coreset_empty;
    entry_fail_d.duration = entry_check_q.duration;
    entry_fail_d.bundle_size = entry_check_q.bundle_size;
    entry_fail_d.interleaver_size = entry_check_q.interleaver_size;
    entry_fail_d.interleaver_c = entry_check_q.interleaver_c;
    entry_fail_d.shift_index = entry_check_q.shift_index;
    entry_fail_d.ps_rnti = entry_check_q.ps_rnti;
    entry_fail_d.payload_size = own_monitored & entry_check_q.payload_bad;
    entry_fail_d.field = monitored & entry_check_q.field_bad;
    entry_fail_d.wake_position = wake_monitored & entry_check_q.wake_bad;
    entry_fail_d.cell_nci_zero = {entry_check_q.nci_zero, 1'b0};
    entry_fail_d.cell_nci_dup = {entry_check_q.nci_dup, 1'b0};
    entry_fail_d.cif_position = monitored & entry_check_q.cif_bad;
    entry_fail_d.cores = entry_check_q.cores;
    entry_fail_d.wake_changed     = entry_check_q.wake_ctrl_changed
                                  | (|entry_check_q.rnti_changed)
                                  | (|entry_check_q.set_changed);
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[0]) begin
      entry_fail_q <= entry_fail_d;
    end
  end

  // Stage 3: first failing entry of each check
  always_comb begin
    fail_matrix                            = '0;
    fail_matrix[0][0]                      = entry_fail_q.list_size;
    fail_matrix[1][NUM_CORESETS-1:0]       = entry_fail_q.coreset_empty;
    fail_matrix[2][NUM_CORESETS-1:0]       = entry_fail_q.duration;
    fail_matrix[3][NUM_CORESETS-1:0]       = entry_fail_q.bundle_size;
    fail_matrix[4][NUM_CORESETS-1:0]       = entry_fail_q.interleaver_size;
    fail_matrix[5][NUM_CORESETS-1:0]       = entry_fail_q.interleaver_c;
    fail_matrix[6][NUM_CORESETS-1:0]       = entry_fail_q.shift_index;
    fail_matrix[7][NUM_SEARCH_SPACES-1:0]  = entry_fail_q.set_coreset;
    fail_matrix[8][NUM_SEARCH_SPACES-1:0]  = entry_fail_q.candidate_count;
    fail_matrix[9][NUM_SIZE_CLASSES-1:0]   = entry_fail_q.payload_size;
    fail_matrix[10][NUM_SEARCH_SPACES-1:0] = entry_fail_q.class_rnti;
    fail_matrix[11][NUM_RNTIS-1:0]         = entry_fail_q.ps_rnti;
    fail_matrix[12][NUM_SIZE_CLASSES-1:0]  = entry_fail_q.field;
    fail_matrix[13][NUM_SIZE_CLASSES-1:0]  = entry_fail_q.wake_position;
    fail_matrix[14][NUM_CELLS-1:0]         = entry_fail_q.cell_nci_zero;
    fail_matrix[15][NUM_CELLS-1:0]         = entry_fail_q.cell_nci_dup;
    fail_matrix[16][NUM_SEARCH_SPACES-1:0] = entry_fail_q.set_cell_common;
    fail_matrix[17][NUM_SEARCH_SPACES-1:0] = entry_fail_q.set_cell_unconfigured;
    fail_matrix[18][NUM_SEARCH_SPACES-1:0] = entry_fail_q.cell_class;
    fail_matrix[19][NUM_SIZE_CLASSES-1:0]  = entry_fail_q.cif_position;
    fail_matrix[20][0]                     = entry_fail_q.cores;
    fail_matrix[21][NUM_SEARCH_SPACES-1:0] = entry_fail_q.set_cell_wake;

    for (int unsigned k = 0; k < NUM_CHECKS; k++) begin
      check_fail_d[k]  = |fail_matrix[k];
      check_index_d[k] = first_one(fail_matrix[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[1]) begin
      check_fail_q   <= check_fail_d;
      check_index_q  <= check_index_d;
      wake_changed_q <= entry_fail_q.wake_changed;
    end
  end

  // Stage 4: first failing check
  always_comb begin
    code_d  = CFG_ERR_NONE;
    index_d = '0;
    for (int unsigned k = 0; k < NUM_CHECKS; k++) begin
      if (check_fail_q[k] && code_d == CFG_ERR_NONE) begin
        code_d  = CHECK_CODE[k];
        index_d = check_index_q[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[2]) begin
      code_q                <= code_d;
      index_q               <= index_d;
      result_wake_changed_q <= wake_changed_q;
    end
  end

  // Track the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[NUM_STAGES-2:0], start_i};
    end
  end

  assign finishing_o    = stage_valid_q[NUM_STAGES-2];
  assign done_o         = stage_valid_q[NUM_STAGES-1];
  assign code_o         = code_q;
  assign index_o        = index_q;
  assign wake_changed_o = result_wake_changed_q;

  // Assertions
  if (!(LIST_MAX inside {1, 2, 4, 8}) || LIST_MAX > LIST_SIZE_MAX) begin : g_list_max_check
    $error("LIST_MAX must be 1, 2, 4 or 8 and at most LIST_SIZE_MAX");
  end

  if (DEC_CORES < 1 || DEC_CORES > DEC_CORES_MAX) begin : g_dec_cores_check
    $error("DEC_CORES must be 1 or 2");
  end

  // verible-verilog-format: off
  plw_regs_check_one_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> stage_valid_q == '0);

  plw_regs_check_inputs_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid_q != '0 |-> $stable(
      shadow_i
  ) && $stable(
      active_i
  ));

  plw_regs_check_code_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !$isunknown(
      code_o
  ) && code_o != CFG_ERR_PENDING);

  plw_regs_check_finishing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finishing_o |=> done_o);

  // Check that a passing configuration has a usable core count and cell table
  plw_regs_check_pass_cores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o && code_o == CFG_ERR_NONE |-> shadow_i.cores != '0 && 32'(shadow_i.cores) <= DEC_CORES);

  for (genvar c = 1; c < NUM_CELLS; c++) begin : g_cell_check
    plw_regs_check_pass_nci :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && code_o == CFG_ERR_NONE && shadow_i.sched_cell[c].configured |-> shadow_i.sched_cell[c].n_ci != '0);

    for (genvar e = 1; e < c; e++) begin : g_pair
      plw_regs_check_pass_nci_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        done_o && code_o == CFG_ERR_NONE && shadow_i.sched_cell[c].configured && shadow_i.sched_cell[e].configured
          |-> shadow_i.sched_cell[c].n_ci != shadow_i.sched_cell[e].n_ci);
    end
  end

  // Check that wake-up sets keep to the scheduling cell
  for (genvar s = 0; s < NUM_SEARCH_SPACES; s++) begin : g_wake_set_check
    logic [NUM_CELLS-1:1] entry_configured;

    for (genvar c = 1; c < NUM_CELLS; c++) begin : g_entry
      assign entry_configured[c] = shadow_i.ss_cell[s][c].configured;
    end

    plw_regs_check_pass_wake_cells :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && code_o == CFG_ERR_NONE && shadow_i.search_space[s].enable && shadow_i.search_space[s].wake_up
        |-> entry_configured == '0);

    plw_regs_check_wake_cells_index :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && code_o == CFG_ERR_SET_CELL_WAKE && 32'(index_o) == s |->
        shadow_i.search_space[s].enable && shadow_i.search_space[s].wake_up && entry_configured != '0);
  end

  // Check that a failing code carries an index inside its table
  plw_regs_check_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o && code_o inside {CFG_ERR_CELL_NCI_ZERO, CFG_ERR_CELL_NCI_DUP} |->
      index_o != '0 && 32'(index_o) < NUM_CELLS);

  plw_regs_check_wake_cells_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o && code_o == CFG_ERR_SET_CELL_WAKE |-> 32'(index_o) < NUM_SEARCH_SPACES);

  // Check in reset, so no disable. The first edge is skipped, because a reset that is
  // low from power-up has no falling edge to clear the flops before it.
  plw_regs_check_quiet_in_reset :
  assert property (@(posedge clk_i) 1'b1 ##1 !rst_ni |-> !finishing_o && !done_o);

  // verible-verilog-format: on

endmodule
