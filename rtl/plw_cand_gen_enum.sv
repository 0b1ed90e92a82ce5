// Raw candidate enumeration

module plw_cand_gen_enum
  import plw_pkg::*;
#(
  localparam int unsigned COUNT_WIDTH = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic start_i,
  input plw_search_space_cfg_t [NUM_SEARCH_SPACES-1:0] search_space_i,
  input plw_ss_cell_cfg_t [NUM_SEARCH_SPACES-1:0][NUM_CELLS-1:0] entry_i,
  input logic [NUM_SEARCH_SPACES-1:0][NUM_LEVELS-1:0][COUNT_WIDTH-1:0] max_count_i,
  input payload_len_t [NUM_SIZE_CLASSES-1:0] payload_size_i,
  input rnti_mask_t [NUM_SIZE_CLASSES-1:0] class_rnti_i,
  input rnti_mask_t rnti_enable_i,
  input ss_mask_t mask_i,
  input cell_mask_t cell_mask_i,
  input cce_t num_cces_i,
  input cce_t [NUM_CELLS-1:0][NUM_LEVELS-1:0] offset_i,
  input logic ue_scrambling_i,
  input logic wake_enable_i,
  output logic valid_o,
  output plw_cand_t cand_o,
  output payload_len_t payload_size_o,
  output logic last_o
);

  localparam int unsigned SS_WIDTH = $bits(ss_idx_t);
  localparam int unsigned REQUIRED_WIDTH = 9;
  localparam int unsigned AVAILABLE_WIDTH = 11;
  // Widest mask searched for its lowest set bit
  localparam int unsigned SCAN_WIDTH = NUM_SIZE_CLASSES;
  localparam int unsigned SCAN_INDEX_WIDTH = $clog2(SCAN_WIDTH);

  typedef logic [NUM_LEVELS-1:0] level_mask_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [SCAN_WIDTH-1:0] scan_t;
  typedef logic [SCAN_INDEX_WIDTH-1:0] scan_idx_t;

  typedef struct packed {
    plw_cand_t cand;
    payload_len_t payload_size;
    logic last;
  } side_t;

  typedef enum logic [1:0] {
    ENUM_IDLE,
    ENUM_PRIME,
    ENUM_RUN
  } enum_state_e;

  enum_state_e state_q;
  ss_mask_t active_q;
  cell_mask_t [NUM_SEARCH_SPACES-1:0] entry_active_q;
  level_mask_t [NUM_SEARCH_SPACES-1:0][NUM_CELLS-1:0] level_mask_q;
  cell_idx_t [NUM_SEARCH_SPACES-1:0] first_entry_q;
  al_log2_t [NUM_SEARCH_SPACES-1:0][NUM_CELLS-1:0] first_level_q;
  class_idx_t [NUM_SEARCH_SPACES-1:0][NUM_CELLS-1:0] first_class_q;
  ss_idx_t set_q;
  cell_idx_t entry_q;
  al_log2_t level_q;
  class_idx_t class_q;
  logic [2:0] index_q;
  cand_idx_t raw_idx_q;

  cell_mask_t [NUM_SEARCH_SPACES-1:0] start_entries;
  level_mask_t [NUM_SEARCH_SPACES-1:0][NUM_CELLS-1:0] start_levels;
  cell_mask_t entry_active;
  class_mask_t entry_classes;
  count_t count;
  count_t max_count;
  logic last_index;
  class_mask_t classes_above;
  level_mask_t levels_above;
  cell_mask_t entries_above;
  ss_mask_t sets_above;
  ss_idx_t first_set;
  ss_idx_t next_set;
  cell_idx_t next_entry;
  logic emit;
  logic last;
  logic feasible;
  logic [REQUIRED_WIDTH-1:0] required_bits;
  logic [AVAILABLE_WIDTH-1:0] available_bits;
  cce_t span;
  side_t side;
  logic cce_valid;
  cce_t cce_first;
  side_t cce_side;

  function automatic scan_idx_t lowest_one(scan_t mask);
    logic found;
    found = 1'b0;
    lowest_one = '0;
    for (int unsigned i = 0; i < SCAN_WIDTH; i++) begin
      if (mask[i] && !found) begin
        found = 1'b1;
        lowest_one = SCAN_INDEX_WIDTH'(i);
      end
    end
  endfunction

  // Mark the entries that take part, those both masks name that have candidates
  always_comb begin
    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      for (int unsigned e = 0; e < NUM_CELLS; e++) begin
        for (int unsigned j = 0; j < NUM_LEVELS; j++) begin
          start_levels[s][e][j] = entry_i[s][e].num_candidates[j] != '0;
        end
        start_entries[s][e] = mask_i[s] && cell_mask_i[e] && entry_i[s][e].configured
          && entry_i[s][e].class_mask != '0 && start_levels[s][e] != '0;
      end
    end
  end

  // Capture the occasion's entries
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      level_mask_q <= start_levels;
      for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
        for (int unsigned e = 0; e < NUM_CELLS; e++) begin
          first_level_q[s][e] <= al_log2_t'(lowest_one(scan_t'(start_levels[s][e])));
          first_class_q[s][e] <= class_idx_t'(lowest_one(scan_t'(entry_i[s][e].class_mask)));
        end
        first_entry_q[s] <= cell_idx_t'(lowest_one(scan_t'(start_entries[s])));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      entry_active_q <= '0;
    end else if (start_i) begin
      entry_active_q <= start_entries;
      for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
        active_q[s] <= start_entries[s] != '0;
      end
    end
  end

  // Find the next candidate
  assign entry_active = entry_active_q[set_q];
  assign entry_classes = entry_i[set_q][entry_q].class_mask;
  assign count = entry_i[set_q][entry_q].num_candidates[level_q];
  assign max_count = max_count_i[set_q][level_q];
  assign last_index = COUNT_WIDTH'(index_q) + 1'b1 >= count;
  assign classes_above = entry_classes & ~class_mask_t'((2 << class_q) - 1);
  assign levels_above = level_mask_q[set_q][entry_q] & ~level_mask_t'((2 << level_q) - 1);
  assign entries_above = entry_active & ~cell_mask_t'((2 << entry_q) - 1);
  assign sets_above = active_q & ~ss_mask_t'((2 << set_q) - 1);
  assign first_set = ss_idx_t'(lowest_one(scan_t'(active_q)));
  assign next_set = ss_idx_t'(lowest_one(scan_t'(sets_above)));
  assign next_entry = cell_idx_t'(lowest_one(scan_t'(entries_above)));
  assign emit = state_q == ENUM_RUN;
  assign last = last_index && classes_above == '0 && levels_above == '0 && entries_above == '0
    && sets_above == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ENUM_IDLE;
      set_q <= '0;
      entry_q <= '0;
      level_q <= '0;
      class_q <= '0;
      index_q <= '0;
      raw_idx_q <= '0;
    end else begin
      case (state_q)
        ENUM_IDLE: begin
          if (start_i) begin
            state_q <= ENUM_PRIME;
          end
        end
        ENUM_PRIME: begin
          state_q <= (active_q != '0) ? ENUM_RUN : ENUM_IDLE;
          set_q <= first_set;
          entry_q <= first_entry_q[first_set];
          level_q <= first_level_q[first_set][first_entry_q[first_set]];
          class_q <= first_class_q[first_set][first_entry_q[first_set]];
          index_q <= '0;
          raw_idx_q <= '0;
        end
        ENUM_RUN: begin
          raw_idx_q <= raw_idx_q + 1'b1;
          index_q   <= index_q + 1'b1;
          if (last_index) begin
            index_q <= '0;
            if (classes_above != '0) begin
              class_q <= class_idx_t'(lowest_one(scan_t'(classes_above)));
            end else if (levels_above != '0) begin
              level_q <= al_log2_t'(lowest_one(scan_t'(levels_above)));
              class_q <= first_class_q[set_q][entry_q];
            end else if (entries_above != '0) begin
              entry_q <= next_entry;
              level_q <= first_level_q[set_q][next_entry];
              class_q <= first_class_q[set_q][next_entry];
            end else begin
              set_q   <= next_set;
              entry_q <= first_entry_q[next_set];
              level_q <= first_level_q[next_set][first_entry_q[next_set]];
              class_q <= first_class_q[next_set][first_entry_q[next_set]];
            end
          end
          if (last) begin
            state_q <= ENUM_IDLE;
          end
        end
        default: state_q <= ENUM_IDLE;
      endcase
    end
  end

  // Describe the candidate
  assign span = num_cces_i >> level_q;
  assign required_bits = REQUIRED_WIDTH'(payload_size_i[class_q]) + REQUIRED_WIDTH'(CRC_LENGTH);
  assign available_bits = AVAILABLE_WIDTH'(E_PER_CCE) << level_q;
  assign feasible = span != '0 && AVAILABLE_WIDTH'(required_bits) <= available_bits;

  always_comb begin
    side = '0;
    side.last = last;
    side.payload_size = payload_size_i[class_q];
    side.cand.raw_idx = raw_idx_q;
    side.cand.kind = feasible ? CAND_NORMAL : CAND_INFEASIBLE;
    side.cand.ss_idx = set_q;
    side.cand.ss_mask = ss_mask_t'(1) << set_q;
    side.cand.cell_entry = entry_q;
    side.cand.cell_mask = cell_mask_t'(1) << entry_q;
    side.cand.al_log2 = level_q;
    side.cand.m = index_q;
    side.cand.size_class = class_q;
    side.cand.rnti_mask = search_space_i[set_q].rnti_mask & class_rnti_i[class_q] & rnti_enable_i;
    side.cand.ue_scrambling = !search_space_i[set_q].common && ue_scrambling_i;
    side.cand.wake = search_space_i[set_q].wake_up && wake_enable_i;
  end

  // Place the candidate
  // Every entry of a set hashes with the set's M_max, so the step divides by max_count.
  plw_cand_gen_cce #(
    .side_t(side_t)
  ) u_cce (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (emit),
    .index_i    (index_q),
    .count_i    (max_count),
    .level_i    (level_q),
    .num_cces_i (num_cces_i),
    .offset_i   (search_space_i[set_q].common ? cce_t'(0) : offset_i[entry_q][level_q]),
    .side_i     (side),
    .valid_o    (cce_valid),
    .first_cce_o(cce_first),
    .side_o     (cce_side)
  );

  always_comb begin
    cand_o = cce_side.cand;
    if (cce_side.cand.kind == CAND_NORMAL) begin
      cand_o.first_cce = cce_first;
    end
  end

  assign valid_o = cce_valid;
  assign payload_size_o = cce_side.payload_size;
  assign last_o = cce_side.last;

  // Assertions
  if (SCAN_WIDTH < NUM_SEARCH_SPACES || SCAN_WIDTH < NUM_CELLS || SCAN_WIDTH < NUM_LEVELS)
  begin : g_scan_width_check
    $error("SCAN_WIDTH must cover every mask searched for its lowest set bit");
  end

  plw_enum_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == ENUM_IDLE);

  plw_enum_set_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit |-> set_q < SS_WIDTH'(NUM_SEARCH_SPACES) && active_q[set_q] && entry_active[entry_q]);

  plw_enum_raw_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit |-> raw_idx_q < cand_idx_t'(MAX_RAW_CANDIDATES));

  plw_enum_count_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit |-> count != '0 && count <= max_count && entry_classes[class_q]);

  // The commit check keeps cross-carrier entries off common sets, whose Y is 0 with n_CI 0
  plw_enum_common_entry_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit && search_space_i[set_q].common |-> entry_q == '0);

  // Idle in reset, past the power-up edge
  plw_enum_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !valid_o);

endmodule
