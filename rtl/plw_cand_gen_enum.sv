// Raw candidate enumeration

module plw_cand_gen_enum
  import plw_pkg::*;
(
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  logic                                          start_i,
  input  plw_search_space_cfg_t [NUM_SEARCH_SPACES-1:0] search_space_i,
  input  payload_len_t          [ NUM_SIZE_CLASSES-1:0] payload_size_i,
  input  rnti_mask_t            [ NUM_SIZE_CLASSES-1:0] class_rnti_i,
  input  rnti_mask_t                                    rnti_enable_i,
  input  ss_mask_t                                      mask_i,
  input  cce_t                                          num_cces_i,
  input  cce_t                  [       NUM_LEVELS-1:0] offset_i,
  input  logic                                          ue_scrambling_i,
  input  logic                                          wake_enable_i,
  output logic                                          valid_o,
  output plw_cand_t                                     cand_o,
  output logic                                          last_o
);

  localparam int unsigned CLASS_WIDTH = $bits(class_idx_t);
  localparam int unsigned SS_WIDTH = $bits(ss_idx_t);
  localparam int unsigned LEVEL_WIDTH = $bits(al_log2_t);
  localparam int unsigned REQUIRED_WIDTH = 9;
  localparam int unsigned AVAILABLE_WIDTH = 11;

  typedef logic [NUM_LEVELS-1:0] level_mask_t;
  typedef logic [NUM_SIZE_CLASSES-1:0] class_mask_t;

  typedef struct packed {
    plw_cand_t cand;
    logic last;
  } side_t;

  typedef enum logic [1:0] {
    ENUM_IDLE,
    ENUM_PRIME,
    ENUM_RUN
  } enum_state_e;

  enum_state_e state_q;
  ss_mask_t active_q;
  level_mask_t [NUM_SEARCH_SPACES-1:0] level_mask_q;
  class_mask_t [NUM_SEARCH_SPACES-1:0] class_mask_q;
  ss_idx_t set_q;
  al_log2_t level_q;
  class_idx_t class_q;
  logic [2:0] index_q;
  cand_idx_t raw_idx_q;

  logic [3:0] count;
  logic last_index;
  class_mask_t classes_above;
  level_mask_t levels_above;
  ss_mask_t sets_above;
  ss_idx_t first_set;
  ss_idx_t next_set;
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

  function automatic ss_idx_t lowest_set(ss_mask_t mask);
    logic found;
    found = 1'b0;
    lowest_set = '0;
    for (int unsigned i = 0; i < NUM_SEARCH_SPACES; i++) begin
      if (mask[i] && !found) begin
        found = 1'b1;
        lowest_set = SS_WIDTH'(i);
      end
    end
  endfunction

  function automatic al_log2_t lowest_level(level_mask_t mask);
    logic found;
    found = 1'b0;
    lowest_level = '0;
    for (int unsigned i = 0; i < NUM_LEVELS; i++) begin
      if (mask[i] && !found) begin
        found = 1'b1;
        lowest_level = LEVEL_WIDTH'(i);
      end
    end
  endfunction

  function automatic class_idx_t lowest_class(class_mask_t mask);
    logic found;
    found = 1'b0;
    lowest_class = '0;
    for (int unsigned i = 0; i < NUM_SIZE_CLASSES; i++) begin
      if (mask[i] && !found) begin
        found = 1'b1;
        lowest_class = CLASS_WIDTH'(i);
      end
    end
  endfunction

  // Capture the occasion's sets
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
        for (int unsigned j = 0; j < NUM_LEVELS; j++) begin
          level_mask_q[s][j] <= search_space_i[s].num_candidates[j] != '0;
        end
        class_mask_q[s] <= search_space_i[s].class_mask;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else if (start_i) begin
      for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
        active_q[s] <= mask_i[s] && search_space_i[s].class_mask != '0
          && search_space_i[s].num_candidates != '0;
      end
    end
  end

  // Find the next candidate
  assign count = search_space_i[set_q].num_candidates[level_q];
  assign last_index = 4'(index_q) + 4'd1 >= count;
  assign classes_above = class_mask_q[set_q] & ~class_mask_t'((2 << class_q) - 1);
  assign levels_above = level_mask_q[set_q] & ~level_mask_t'((2 << level_q) - 1);
  assign sets_above = active_q & ~ss_mask_t'((2 << set_q) - 1);
  assign first_set = lowest_set(active_q);
  assign next_set = lowest_set(sets_above);
  assign emit = state_q == ENUM_RUN;
  assign last = last_index && classes_above == '0 && levels_above == '0 && sets_above == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ENUM_IDLE;
      set_q <= '0;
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
          level_q <= lowest_level(level_mask_q[first_set]);
          class_q <= lowest_class(class_mask_q[first_set]);
          index_q <= '0;
          raw_idx_q <= '0;
        end
        ENUM_RUN: begin
          raw_idx_q <= raw_idx_q + 1'b1;
          index_q   <= index_q + 1'b1;
          if (last_index) begin
            index_q <= '0;
            if (classes_above != '0) begin
              class_q <= lowest_class(classes_above);
            end else if (levels_above != '0) begin
              level_q <= lowest_level(levels_above);
              class_q <= lowest_class(class_mask_q[set_q]);
            end else begin
              set_q   <= next_set;
              level_q <= lowest_level(level_mask_q[next_set]);
              class_q <= lowest_class(class_mask_q[next_set]);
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
    side.cand.raw_idx = raw_idx_q;
    side.cand.kind = feasible ? CAND_NORMAL : CAND_INFEASIBLE;
    side.cand.ss_idx = set_q;
    side.cand.ss_mask = ss_mask_t'(1) << set_q;
    side.cand.al_log2 = level_q;
    side.cand.m = index_q;
    side.cand.size_class = class_q;
    side.cand.rnti_mask = search_space_i[set_q].rnti_mask & class_rnti_i[class_q] & rnti_enable_i;
    side.cand.ue_scrambling = !search_space_i[set_q].common && ue_scrambling_i;
    side.cand.wake = search_space_i[set_q].wake_up && wake_enable_i;
  end

  // Place the candidate
  plw_cand_gen_cce #(
      .side_t(side_t)
  ) u_cce (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (emit),
    .index_i    (index_q),
    .count_i    (count),
    .level_i    (level_q),
    .num_cces_i (num_cces_i),
    .offset_i   (search_space_i[set_q].common ? cce_t'(0) : offset_i[level_q]),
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
  assign last_o  = cce_side.last;

  // Assertions
  plw_enum_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == ENUM_IDLE);

  plw_enum_set_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit |-> set_q < SS_WIDTH'(NUM_SEARCH_SPACES) && active_q[set_q]);

  plw_enum_raw_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit |-> raw_idx_q < cand_idx_t'(MAX_RAW_CANDIDATES));

  plw_enum_count_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit |-> count != '0 && class_mask_q[set_q][class_q]);

  // Idle in reset, past the power-up edge
  plw_enum_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !valid_o);

endmodule
