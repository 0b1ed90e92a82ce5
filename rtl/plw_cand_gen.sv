// Candidate generator

module plw_cand_gen
  import plw_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             queue_valid_i,
  input  plw_queue_entry_t queue_entry_i,
  output logic             queue_ready_o,
  input  plw_cfg_t         cfg_i,
  input  epoch_t           epoch_i,
  output logic             cand_valid_o,
  output plw_cand_t        cand_o,
  input  logic             cand_ready_i,
  output logic             occ_valid_o,
  output plw_occ_info_t    occ_o,
  input  logic             occ_ready_i
);

  localparam int unsigned ENTRY_RAW_WIDTH = 10;
  localparam int unsigned SET_RAW_WIDTH = 12;
  localparam int unsigned RAW_TOTAL_WIDTH = 16;
  localparam int unsigned COUNT_WIDTH = 4;
  localparam int unsigned FOOTPRINT_WIDTH = 12;
  localparam int unsigned PRB_WIDTH = 10;
  localparam int unsigned LLR_BUFFER_BEATS = 2 ** LLR_ADDR_BITS;
  localparam int unsigned SLOTS_PER_FRAME_MU0 = 10;
  localparam int unsigned NUM_RAW_PAIRS = NUM_SEARCH_SPACES / 2;
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned PRBS_PER_GROUP = 6;
  localparam int unsigned BEAT_ROUND = 7;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_BUILD,
    ST_STREAM,
    ST_INFO,
    ST_RESET
  } state_e;

  typedef logic [ENTRY_RAW_WIDTH-1:0] entry_raw_t;
  typedef logic [SET_RAW_WIDTH-1:0] set_raw_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [RAW_TOTAL_WIDTH-1:0] raw_total_t;

  state_e state_q;
  plw_occ_cmd_t cmd_q;
  logic flushed_q;
  logic hist_pending_q;
  logic hist_clear_q;
  logic [1:0] setup_count_q;
  plw_occ_status_e status_q;
  plw_cmd_error_e error_q;
  cand_idx_t raw_count_q;
  cand_idx_t distinct_count_q;

  logic pop;
  logic pop_command;
  logic hash_start;
  logic hash_done;
  cce_t [NUM_CELLS-1:0][NUM_LEVELS-1:0] hash_offset;
  n_ci_t [NUM_CELLS-1:0] n_ci;
  logic build_start;
  logic list_done;
  cand_idx_t list_distinct;
  logic enum_valid;
  plw_cand_t enum_cand;
  payload_len_t enum_payload_size;
  logic enum_last;
  payload_len_t [NUM_SIZE_CLASSES-1:0] payload_size;
  rnti_mask_t [NUM_SIZE_CLASSES-1:0] class_rnti;
  rnti_mask_t rnti_enable;

  // Setup stage one
  plw_coreset_cfg_t coreset;
  logic coreset_on;
  logic [PRB_WIDTH-1:0] num_prbs;
  ss_mask_t set_bad;
  logic cell_bad;
  plw_ss_cell_cfg_t [NUM_SEARCH_SPACES-1:0][NUM_CELLS-1:0] entry_cfg;
  entry_raw_t [NUM_SEARCH_SPACES-1:0][NUM_CELLS-1:0] entry_raw;
  count_t [NUM_SEARCH_SPACES-1:0][NUM_LEVELS-1:0] max_count;
  logic [15:0] scrambling_id;

  plw_geom_t geom_q;
  logic ue_scrambling_q;
  logic coreset_on_q;
  logic slot_bad_q;
  logic mask_empty_q;
  logic cell_bad_q;
  logic set_bad_q;
  entry_raw_t [NUM_SEARCH_SPACES-1:0][NUM_CELLS-1:0] entry_raw_q;
  count_t [NUM_SEARCH_SPACES-1:0][NUM_LEVELS-1:0] max_count_q;
  c_init_t c_init_common_q;
  c_init_t c_init_ue_q;
  logic [1:0] list_log2_q;

  // Setup stages two to four
  logic [FOOTPRINT_WIDTH-1:0] footprint_q;
  set_raw_t [NUM_SEARCH_SPACES-1:0] set_raw_q;
  raw_total_t [NUM_RAW_PAIRS-1:0] raw_pair_q;
  logic footprint_bad_q;
  raw_total_t raw_total_q;
  logic command_bad;
  plw_cmd_error_e command_error;

  // Stream buffer
  plw_cand_t [FIFO_DEPTH-1:0] fifo_q;
  logic [1:0] fifo_count_q;
  logic fifo_write_ptr_q;
  logic fifo_read_ptr_q;
  logic read_pending_q;
  cand_idx_t read_idx_q;
  logic read_issue;
  logic fifo_pop;
  plw_cand_t read_cand;
  logic stream_done;
  cand_idx_t sent_count_q;

  // Pop queue entries
  assign queue_ready_o = state_q == ST_IDLE;
  assign pop = queue_valid_i && queue_ready_o;
  assign pop_command = pop && !queue_entry_i.marker;

  always_ff @(posedge clk_i) begin
    if (pop_command) begin
      cmd_q <= queue_entry_i.cmd;
    end
  end

  // Remember history clears from markers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_pending_q <= 1'b0;
      hist_clear_q <= 1'b0;
      flushed_q <= 1'b0;
    end else if (pop_command) begin
      hist_pending_q <= 1'b0;
      hist_clear_q <= hist_pending_q;
      flushed_q <= queue_entry_i.flushed;
    end else if (pop && queue_entry_i.wake_changed) begin
      hist_pending_q <= 1'b1;
    end
  end

  // Select the command's CORESET
  always_comb begin
    coreset = '0;
    if (cmd_q.coreset < 2'(NUM_CORESETS)) begin
      coreset = cfg_i.coreset[cmd_q.coreset];
    end
  end

  assign coreset_on = coreset.enable;
  assign num_prbs = PRB_WIDTH'(coreset.num_groups) * PRB_WIDTH'(PRBS_PER_GROUP);
  assign scrambling_id = coreset.scrambling_id_valid ? coreset.scrambling_id : 16'(cfg_i.cell_id);

  // Check the masked sets
  always_comb begin
    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      set_bad[s] = cmd_q.search_space_mask[s]
        && (!cfg_i.search_space[s].enable || cfg_i.search_space[s].coreset != cmd_q.coreset);
    end
  end

  // Check the cell mask against the cell table
  always_comb begin
    cell_bad = cmd_q.cell_mask == '0;
    for (int unsigned c = 1; c < NUM_CELLS; c++) begin
      if (cmd_q.cell_mask[c] && !cfg_i.sched_cell[c].configured) begin
        cell_bad = 1'b1;
      end
    end
  end

  // Gather each set's entries, entry 0 being the set itself
  always_comb begin
    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      entry_cfg[s][0].configured = 1'b1;
      entry_cfg[s][0].class_mask = cfg_i.search_space[s].class_mask;
      entry_cfg[s][0].num_candidates = cfg_i.search_space[s].num_candidates;
      for (int unsigned c = 1; c < NUM_CELLS; c++) begin
        entry_cfg[s][c] = cfg_i.ss_cell[s][c];
      end
    end
  end

  // Count each masked entry's raw candidates
  always_comb begin
    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      for (int unsigned e = 0; e < NUM_CELLS; e++) begin
        automatic entry_raw_t levels = '0;
        automatic entry_raw_t classes = '0;
        for (int unsigned j = 0; j < NUM_LEVELS; j++) begin
          levels += entry_raw_t'(entry_cfg[s][e].num_candidates[j]);
        end
        for (int unsigned c = 0; c < NUM_SIZE_CLASSES; c++) begin
          classes += entry_raw_t'(entry_cfg[s][e].class_mask[c]);
        end
        entry_raw[s][e] = '0;
        if (cmd_q.search_space_mask[s] && cmd_q.cell_mask[e] && entry_cfg[s][e].configured) begin
          entry_raw[s][e] = levels * classes;
        end
      end
    end
  end

  // Take M_max over every configured entry, whatever the cell mask
  always_comb begin
    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      for (int unsigned j = 0; j < NUM_LEVELS; j++) begin
        max_count[s][j] = '0;
        for (int unsigned e = 0; e < NUM_CELLS; e++) begin
          if (entry_cfg[s][e].configured && entry_cfg[s][e].num_candidates[j] > max_count[s][j])
          begin
            max_count[s][j] = entry_cfg[s][e].num_candidates[j];
          end
        end
      end
    end
  end

  assign n_ci[0] = '0;
  for (genvar c = 1; c < NUM_CELLS; c++) begin : g_n_ci
    assign n_ci[c] = cfg_i.sched_cell[c].n_ci;
  end

  // Stage the setup values
  // These registers follow cfg_i and cmd_q every cycle with no enable. Both hold still from the
  // cycle after the pop, and the hash result comes well after the four setup stages settle.
  always_ff @(posedge clk_i) begin
    coreset_on_q <= coreset_on;
    ue_scrambling_q <= coreset.scrambling_id_valid;
    geom_q.num_groups <= coreset.num_groups;
    geom_q.duration <= coreset.duration;
    geom_q.interleaved <= coreset.interleaved;
    geom_q.bundle_size <= coreset.bundle_size;
    geom_q.interleaver_size <= coreset.interleaver_size;
    geom_q.shift_index <= coreset.shift_index;
    geom_q.row_stride <= num_prbs + ((num_prbs + PRB_WIDTH'(BEAT_ROUND)) >> 3);
    geom_q.num_cces <= cce_t'(coreset.num_groups) * cce_t'(coreset.duration);
    slot_bad_q <= cmd_q.slot >= slot_t'(SLOTS_PER_FRAME_MU0 << cfg_i.numerology);
    mask_empty_q <= cmd_q.search_space_mask == '0;
    cell_bad_q <= cell_bad;
    set_bad_q <= set_bad != '0;
    entry_raw_q <= entry_raw;
    max_count_q <= max_count;
    c_init_common_q <= c_init_t'(scrambling_id);
    c_init_ue_q <= c_init_t'(scrambling_id);
    // Drop the C-RNTI top bit, c_init is taken mod 2^31
    if (coreset.scrambling_id_valid) begin
      c_init_ue_q <= {cfg_i.c_rnti[14:0], scrambling_id};
    end
    case (cfg_i.list_size)
      4'd2: list_log2_q <= 2'd1;
      4'd4: list_log2_q <= 2'd2;
      4'd8: list_log2_q <= 2'd3;
      default: list_log2_q <= 2'd0;
    endcase
  end

  // Sum the footprint and raw count
  always_ff @(posedge clk_i) begin
    footprint_q <= FOOTPRINT_WIDTH'(cmd_q.llr_base)
      + FOOTPRINT_WIDTH'(geom_q.row_stride) * FOOTPRINT_WIDTH'(geom_q.duration);
    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      automatic set_raw_t total = '0;
      for (int unsigned e = 0; e < NUM_CELLS; e++) begin
        total += set_raw_t'(entry_raw_q[s][e]);
      end
      set_raw_q[s] <= total;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NUM_RAW_PAIRS; i++) begin
      raw_pair_q[i] <= raw_total_t'(set_raw_q[2*i]) + raw_total_t'(set_raw_q[2*i+1]);
    end
    footprint_bad_q <= footprint_q > FOOTPRINT_WIDTH'(LLR_BUFFER_BEATS);
  end

  always_ff @(posedge clk_i) begin
    automatic raw_total_t total = '0;
    for (int unsigned i = 0; i < NUM_RAW_PAIRS; i++) begin
      total += raw_pair_q[i];
    end
    raw_total_q <= total;
  end

  // Apply the command checks in order
  always_comb begin
    command_error = CMD_ERR_NONE;
    if (!coreset_on_q) begin
      command_error = CMD_ERR_CORESET_DISABLED;
    end else if (slot_bad_q) begin
      command_error = CMD_ERR_SLOT_RANGE;
    end else if (mask_empty_q) begin
      command_error = CMD_ERR_EMPTY_MASK;
    end else if (cell_bad_q) begin
      command_error = CMD_ERR_CELL_MASK;
    end else if (set_bad_q) begin
      command_error = CMD_ERR_SET_NOT_ON_CORESET;
    end else if (footprint_bad_q) begin
      command_error = CMD_ERR_FOOTPRINT;
    end else if (raw_total_q > raw_total_t'(MAX_RAW_CANDIDATES)) begin
      command_error = CMD_ERR_RAW_LIMIT;
    end
  end

  assign command_bad = command_error != CMD_ERR_NONE;

  // Hash the UE-specific offsets
  assign hash_start  = state_q == ST_SETUP && setup_count_q == 2'd1;

  plw_cand_gen_hash u_hash (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .start_i   (hash_start),
    .coreset_i (cmd_q.coreset),
    .slot_i    (cmd_q.slot),
    .c_rnti_i  (cfg_i.c_rnti),
    .num_cces_i(coreset_on_q ? geom_q.num_cces : cce_t'(0)),
    .n_ci_i    (n_ci),
    .done_o    (hash_done),
    .offset_o  (hash_offset)
  );

  // Enumerate and merge
  always_comb begin
    for (int unsigned c = 0; c < NUM_SIZE_CLASSES; c++) begin
      payload_size[c] = cfg_i.size_class[c].payload_size;
      class_rnti[c]   = cfg_i.size_class[c].rnti_mask;
    end
    for (int unsigned r = 0; r < NUM_RNTIS; r++) begin
      rnti_enable[r] = cfg_i.rnti[r].enable;
    end
  end

  assign build_start = state_q == ST_SETUP && hash_done && !flushed_q && !command_bad
    && raw_total_q != '0;

  plw_cand_gen_enum u_enum (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (build_start),
    .search_space_i (cfg_i.search_space),
    .entry_i        (entry_cfg),
    .max_count_i    (max_count_q),
    .payload_size_i (payload_size),
    .class_rnti_i   (class_rnti),
    .rnti_enable_i  (rnti_enable),
    .mask_i         (cmd_q.search_space_mask),
    .cell_mask_i    (cmd_q.cell_mask),
    .num_cces_i     (geom_q.num_cces),
    .offset_i       (hash_offset),
    .ue_scrambling_i(ue_scrambling_q),
    .wake_enable_i  (cmd_q.wake_occasion && cfg_i.wake.enable),
    .valid_o        (enum_valid),
    .cand_o         (enum_cand),
    .payload_size_o (enum_payload_size),
    .last_o         (enum_last)
  );

  plw_cand_gen_list u_list (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (build_start),
    .valid_i       (enum_valid),
    .cand_i        (enum_cand),
    .payload_size_i(enum_payload_size),
    .last_i        (enum_last),
    .done_o        (list_done),
    .distinct_o    (list_distinct),
    .read_i        (read_issue),
    .read_idx_i    (read_idx_q),
    .read_cand_o   (read_cand)
  );

  // Sequence the occasion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_RESET;
      setup_count_q <= '0;
      status_q <= OCC_OK;
      error_q <= CMD_ERR_NONE;
      raw_count_q <= '0;
      distinct_count_q <= '0;
    end else begin
      case (state_q)
        // Hold the queue ready low until one edge after release, with no reset net in logic
        ST_RESET: begin
          state_q <= ST_IDLE;
        end
        ST_IDLE: begin
          setup_count_q <= '0;
          if (pop_command) begin
            state_q <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          if (setup_count_q != 2'd3) begin
            setup_count_q <= setup_count_q + 1'b1;
          end
          if (hash_done) begin
            status_q <= OCC_OK;
            error_q <= CMD_ERR_NONE;
            raw_count_q <= '0;
            distinct_count_q <= '0;
            state_q <= ST_INFO;
            if (flushed_q) begin
              status_q <= OCC_FLUSHED;
            end else if (command_bad) begin
              status_q <= OCC_CMD_ERROR;
              error_q  <= command_error;
            end else if (raw_total_q != '0) begin
              raw_count_q <= cand_idx_t'(raw_total_q);
              state_q <= ST_BUILD;
            end
          end
        end
        ST_BUILD: begin
          if (list_done) begin
            if (list_distinct > cand_idx_t'(MAX_DECODES)) begin
              status_q <= OCC_CMD_ERROR;
              error_q <= CMD_ERR_CANDIDATE_LIMIT;
              raw_count_q <= '0;
              state_q <= ST_INFO;
            end else begin
              distinct_count_q <= list_distinct;
              state_q <= ST_STREAM;
            end
          end
        end
        ST_STREAM: begin
          if (stream_done) begin
            state_q <= ST_INFO;
          end
        end
        ST_INFO: begin
          if (occ_ready_i) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Read the list ahead of the output buffer
  assign fifo_pop = cand_valid_o && cand_ready_i;
  assign read_issue = state_q == ST_STREAM && read_idx_q != raw_count_q
    && (3'(fifo_count_q) + 3'(read_pending_q) < 3'(FIFO_DEPTH) + 3'(fifo_pop));
  assign stream_done = read_idx_q == raw_count_q && !read_pending_q && fifo_count_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_idx_q <= '0;
      read_pending_q <= 1'b0;
      fifo_count_q <= '0;
      fifo_write_ptr_q <= 1'b0;
      fifo_read_ptr_q <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
      if (state_q != ST_STREAM) begin
        read_idx_q <= '0;
      end else if (read_issue) begin
        read_idx_q <= read_idx_q + 1'b1;
      end
      if (read_pending_q) begin
        fifo_write_ptr_q <= !fifo_write_ptr_q;
      end
      if (fifo_pop) begin
        fifo_read_ptr_q <= !fifo_read_ptr_q;
      end
      fifo_count_q <= fifo_count_q + 2'(read_pending_q) - 2'(fifo_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      fifo_q[fifo_write_ptr_q] <= read_cand;
    end
  end

  assign cand_valid_o = fifo_count_q != '0;
  assign cand_o = fifo_q[fifo_read_ptr_q];

  // Count entries sent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_count_q <= '0;
    end else if (state_q != ST_STREAM) begin
      sent_count_q <= '0;
    end else if (fifo_pop) begin
      sent_count_q <= sent_count_q + 1'b1;
    end
  end

  // Describe the occasion
  always_comb begin
    occ_o = '0;
    occ_o.cmd = cmd_q;
    occ_o.epoch = epoch_i;
    occ_o.status = status_q;
    occ_o.error = error_q;
    occ_o.hist_clear = hist_clear_q;
    occ_o.raw_count = raw_count_q;
    occ_o.distinct_count = distinct_count_q;
    occ_o.geom = geom_q;
    occ_o.c_init_common = c_init_common_q;
    occ_o.c_init_ue = c_init_ue_q;
    occ_o.list_log2 = list_log2_q;
    occ_o.cores = cfg_i.cores;
    occ_o.n_ci = n_ci;
    occ_o.size_class = cfg_i.size_class;
    occ_o.rnti = cfg_i.rnti;
    occ_o.wake = cfg_i.wake;
  end

  assign occ_valid_o = state_q == ST_INFO;

  // Assertions
  // The formatter splits $stable calls across lines, so these stay as written.
  // verilog_format: off
  plw_cand_gen_cand_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && !cand_ready_i |=> cand_valid_o && $stable(cand_o));

  plw_cand_gen_occ_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    occ_valid_o && !occ_ready_i |=> occ_valid_o && $stable(occ_o));

  // A flush may mark the waiting head, so its flushed bit is left out
  plw_cand_gen_queue_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_valid_i && !queue_ready_o |=> queue_valid_i &&
        $stable({queue_entry_i.marker, queue_entry_i.wake_changed, queue_entry_i.cmd}));

  plw_cand_gen_cfg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q != ST_IDLE |-> $stable(cfg_i) && $stable(epoch_i));
  // verilog_format: on

  plw_cand_gen_streams_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cand_valid_o && occ_valid_o));

  plw_cand_gen_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_pending_q |-> fifo_count_q < 2'(FIFO_DEPTH) || fifo_pop);

  plw_cand_gen_fifo_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count_q <= 2'(FIFO_DEPTH));

  plw_cand_gen_raw_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_pop |-> cand_o.raw_idx == sent_count_q && sent_count_q < raw_count_q);

  plw_cand_gen_no_cand_outside_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_valid_o |-> state_q == ST_STREAM);

  plw_cand_gen_hash_in_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hash_done |-> state_q == ST_SETUP && setup_count_q == 2'd3);

  plw_cand_gen_decode_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    occ_valid_o && status_q == OCC_OK |-> distinct_count_q <= cand_idx_t'(MAX_DECODES)
      && distinct_count_q <= raw_count_q);

  plw_cand_gen_max_count_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) build_start |-> max_count_q == max_count);

  plw_cand_gen_cces_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    build_start |-> geom_q.num_cces <= cce_t'(MAX_CCES));

  // Idle in reset, past the power-up edge
  plw_cand_gen_idle_in_reset :
  assert property (@(posedge clk_i)
    ##1 !rst_ni |-> !queue_ready_o && !cand_valid_o && !occ_valid_o);

endmodule
