// Fast-SSCL list decoder

module plw_list_dec
  import plw_pkg::*;
  import plw_dec_pkg::*;
#(
  parameter  int unsigned LIST_MAX   = plw_pkg::LIST_SIZE_MAX,
  localparam int unsigned CANDIDATES = 2 * LIST_MAX
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic                                    ctx_valid_i,
  input  plw_ctx_info_t                           ctx_info_i,
  output logic                                    ctx_release_o,
  output logic                                    ctx_llr_rd_en_o,
  output logic                [CTX_ROW_WIDTH-1:0] ctx_llr_rd_addr_o,
  input  llr_t                [LLRS_PER_BEAT-1:0] ctx_llr_rd_data_i,
  output logic                                    ctx_pi_rd_en_o,
  output logic                [              7:0] ctx_pi_rd_addr_o,
  input  logic                [              7:0] ctx_pi_rd_data_i,
  input  logic                [NUM_OCC_BANKS-1:0] aborted_i,
  output logic                                    outcome_valid_o,
  output plw_outcome_t                            outcome_o,
  input  logic                                    outcome_ready_i,
  output logic                                    busy_o,
  // Path-metric sorter
  output logic                                    sort_valid_o,
  output logic                [   CANDIDATES-1:0] sort_cand_valid_o,
  output pm_t                 [   CANDIDATES-1:0] sort_metric_o,
  output path_count_t                             sort_keep_o,
  input  logic                                    sort_valid_i,
  input  logic                [     LIST_MAX-1:0] sort_survivor_valid_i,
  input  cand_t               [     LIST_MAX-1:0] sort_survivor_i,
  input  pm_t                 [     LIST_MAX-1:0] sort_metric_i,
  // CRC check
  output logic                                    crc_start_o,
  output logic                                    crc_clear_o,
  output payload_len_t                            crc_payload_size_o,
  output bit_idx_t                                crc_k_o,
  output rnti_mask_t                              crc_rnti_mask_o,
  output rnti_t               [    NUM_RNTIS-1:0] crc_rnti_value_o,
  input  logic                                    crc_pi_rd_en_i,
  input  logic                [              7:0] crc_pi_rd_addr_i,
  output logic                [              7:0] crc_pi_rd_data_o,
  output logic                                    crc_event_valid_o,
  output plw_dec_event_t                          crc_event_o,
  input  logic                                    crc_event_ready_i,
  input  logic                                    crc_early_stop_i,
  input  logic                                    crc_result_valid_i,
  input  plw_dec_crc_result_t                     crc_result_i
);

  typedef enum logic [3:0] {
    DEC_IDLE,
    DEC_DISPATCH,
    DEC_STEP,
    DEC_NODE_READ,
    DEC_NODE_WAIT,
    DEC_NODE_LOAD,
    DEC_SPLIT_ISSUE,
    DEC_SPLIT_SORT,
    DEC_SPLIT_COMMIT,
    DEC_NODE_END,
    DEC_FINISH,
    DEC_RESULT,
    DEC_OUTCOME
  } dec_state_e;

  localparam int unsigned PHASE_WIDTH = ROW_SELECT_WIDTH + 2;

  dec_state_e                       state_q;
  plw_dec_instr_t                   instr_q;
  logic           [PHASE_WIDTH-1:0] phase_q;
  logic           [ PATH_WIDTH-1:0] split_q;
  logic           [  COUNT_WIDTH:0] split_end_q;
  logic           [            3:0] n_log2_q;
  path_count_t                      list_size_q;
  occ_tag_t                         tag_q;
  occ_bank_t                        bank_q;
  cand_idx_t                        cand_idx_q;
  plw_outcome_t                     outcome_q;
  llr_row_t                         hold_q;

  plw_ctx_info_t                    ctx;
  logic                             start;
  logic                             abort_hit;
  logic                             abort_start;
  logic                             walk_start;
  logic                             running;
  logic                             stop;
  plw_outcome_t                     stop_outcome;

  assign ctx = ctx_info_i;
  assign start = (state_q == DEC_IDLE) && ctx_valid_i;
  assign running = (state_q != DEC_IDLE) && (state_q != DEC_OUTCOME);
  // Stop on the command's bank, never on the tag, because a tag can be shared
  assign abort_hit = aborted_i[bank_q];
  assign abort_start = aborted_i[ctx.trial.occ_bank];
  assign stop = running && (abort_hit || crc_early_stop_i);

  // Leave the walker idle for a trial that ends at once, so that no walk of
  // its context is left behind when the next context arrives
  assign walk_start = start && !abort_start;

  // Schedule
  logic           instr_valid;
  plw_dec_instr_t instr;
  logic           instr_ready;

  assign instr_ready = (state_q == DEC_DISPATCH);

  plw_list_dec_sched u_sched (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (walk_start),
    .stop_i       (stop),
    .n_log2_i     (ctx.n_log2),
    .frozen_i     (ctx.frozen),
    .instr_valid_o(instr_valid),
    .instr_o      (instr),
    .instr_ready_i(instr_ready)
  );

  // Bank read selects, registered at dispatch to keep them off the step path
  logic                          root_q;
  stage_t                        read_stage_q;
  logic   [ROW_SELECT_WIDTH-2:0] read_mask_q;
  path_t  [        LIST_MAX-1:0] read_bank_q;
  logic                          dispatch_step;
  stage_t                        dispatch_stage;

  assign dispatch_step  = (instr.op == OP_F) || (instr.op == OP_G);
  assign dispatch_stage = dispatch_step ? instr.stage + 1'b1 : instr.stage;

  // Step and node geometry
  stage_t     out_stage;
  stage_t     in_stage;
  logic       root;
  row_t       rows;
  row_t       row;
  lane_mask_t node_lanes;
  logic       last_row;

  assign out_stage = instr_q.stage;
  assign in_stage = instr_q.stage + 1'b1;
  assign root = (state_q == DEC_STEP) && root_q;

  always_comb begin
    rows = '0;
    if (out_stage >= stage_t'(LANE_LOG2)) begin
      rows = row_t'((1 << (out_stage - stage_t'(LANE_LOG2))) - 1);
    end
    for (int i = 0; i < LANES; i++) begin
      node_lanes[i] = (out_stage >= stage_t'(LANE_LOG2)) || (i < (1 << out_stage));
    end
  end

  assign row = root ? row_t'((phase_q >> 1) - 1'b1) : row_t'(phase_q);
  assign last_row = root ? (phase_q == {rows, 1'b0} + PHASE_WIDTH'(2)) : (row_t'(phase_q) == rows);

  // Channel rows for the root step, two reads per output row
  assign ctx_llr_rd_en_o = root && (phase_q < {rows, 1'b0} + PHASE_WIDTH'(2));
  assign ctx_llr_rd_addr_o = phase_q[0]
                             ? CTX_ROW_WIDTH'(phase_q >> 1) + CTX_ROW_WIDTH'(rows) + 1'b1
                             : CTX_ROW_WIDTH'(phase_q >> 1);

  always_ff @(posedge clk_i) begin
    if (root && phase_q[0]) begin
      hold_q <= ctx_llr_rd_data_i;
    end
  end

  // Path state
  path_t       [LIST_MAX-1:0][STAGES-1:0] ptr;
  lane_mask_t  [LIST_MAX-1:0]             psum_row;
  path_count_t                            active;
  pm_t         [LIST_MAX-1:0]             pm;
  info_bits_t  [LIST_MAX-1:0]             bits;
  lane_mask_t  [LIST_MAX-1:0]             node_bits;
  logic        [ LANE_LOG2:0]             node_bit_count;
  sum_t        [LIST_MAX-1:0]             neg_sum;
  sum_t        [LIST_MAX-1:0]             pos_sum;
  lane_mask_t  [LIST_MAX-1:0]             hard;
  logic        [LIST_MAX-1:0]             parity;
  lane_t       [LIST_MAX-1:0][RANKED-1:0] order;
  mag_t        [LIST_MAX-1:0][RANKED-1:0] mag;
  logic                                   claim;
  logic                                   node_load;
  logic                                   commit;
  logic                                   node_end;
  logic                                   return_write;
  row_t                                   return_rows;
  logic                                   return_last;

  assign claim = (state_q == DEC_STEP) && (phase_q == '0);
  assign node_load = (state_q == DEC_NODE_LOAD);
  assign commit = (state_q == DEC_SPLIT_COMMIT) && crc_event_ready_i && !stop;
  assign node_end = (state_q == DEC_NODE_END) && return_last && !stop
                    && (crc_event_ready_i || node_bit_count == '0);

  // Return a node to its ancestor one partial-sum row per cycle, the last row with the node end
  assign return_rows = (instr_q.up_stage > stage_t'(LANE_LOG2) && !instr_q.last)
                       ? row_t'((1 << (instr_q.up_stage - stage_t'(LANE_LOG2))) - 1) : '0;
  assign return_last = (row_t'(phase_q) == return_rows);
  assign return_write = (state_q == DEC_NODE_END) && !stop && !instr_q.last;

  plw_list_dec_paths #(
    .LIST_MAX(LIST_MAX)
  ) u_paths (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .list_size_i      (list_size_q),
    .init_i           (start),
    .claim_i          (claim),
    .claim_stage_i    (out_stage),
    .ptr_o            (ptr),
    .psum_stage_i     (out_stage),
    .psum_row_i       (row),
    .psum_row_o       (psum_row),
    .return_i         (return_write),
    .op_i             (instr_q.op),
    .stage_i          (instr_q.stage),
    .up_stage_i       (instr_q.up_stage),
    .k_start_i        (instr_q.k_start),
    .load_i           (node_load),
    .neg_sum_i        (neg_sum),
    .pos_sum_i        (pos_sum),
    .hard_i           (hard),
    .parity_i         (parity),
    .order_i          (order),
    .mag_i            (mag),
    .split_index_i    (split_q),
    .cand_valid_o     (sort_cand_valid_o),
    .cand_metric_o    (sort_metric_o),
    .keep_o           (sort_keep_o),
    .commit_i         (commit),
    .survivor_valid_i (sort_survivor_valid_i),
    .survivor_i       (sort_survivor_i),
    .survivor_metric_i(sort_metric_i),
    .node_end_i       (node_end),
    .node_bits_o      (node_bits),
    .node_bit_count_o (node_bit_count),
    .active_o         (active),
    .pm_o             (pm),
    .bits_o           (bits)
  );

  assign sort_valid_o = (state_q == DEC_SPLIT_ISSUE) && !stop;

  // LLR banks, one per path, all read at the same stage and row
  logic                            node_read;
  stage_t                          read_stage;
  logic     [ROW_SELECT_WIDTH-2:0] read_row;
  logic                            node_upper;
  llr_row_t [        LIST_MAX-1:0] bank_a;
  llr_row_t [        LIST_MAX-1:0] bank_b;
  logic                            bank_write;

  assign node_read = (state_q == DEC_NODE_READ);

  // Find the half that holds the node row
  always_comb begin
    node_upper = 1'b0;
    for (int s = LANE_LOG2 + 1; s < STAGES; s++) begin
      if (out_stage == stage_t'(s)) begin
        node_upper = phase_q[s-LANE_LOG2-1];
      end
    end
  end

  assign read_stage = read_stage_q;
  assign read_row   = phase_q[ROW_SELECT_WIDTH-2:0] & read_mask_q;

  // Name the bank of every path for the next step or node read; no pointer that these read
  // changes before it is used
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q <= 1'b0;
      read_stage_q <= '0;
      read_mask_q <= '0;
      read_bank_q <= '0;
    end else if (state_q == DEC_DISPATCH && instr_valid) begin
      root_q <= dispatch_step && (dispatch_stage == stage_t'(n_log2_q));
      read_stage_q <= dispatch_stage;
      read_mask_q <= '1;
      if (!dispatch_step) begin
        read_mask_q <= '0;
        for (int s = LANE_LOG2 + 1; s < STAGES; s++) begin
          if (instr.stage == stage_t'(s)) begin
            read_mask_q <= (ROW_SELECT_WIDTH - 1)'((1 << (s - LANE_LOG2 - 1)) - 1);
          end
        end
      end
      for (int p = 0; p < LIST_MAX; p++) begin
        read_bank_q[p] <= (dispatch_stage < stage_t'(STAGES)) ? ptr[p][dispatch_stage[3:0]] : '0;
      end
    end
  end
  assign bank_write = (state_q == DEC_STEP) && !stop && (!root || (phase_q != '0 && !phase_q[0]));

  llr_row_t [LIST_MAX-1:0] step_out;

  for (genvar p = 0; p < LIST_MAX; p++) begin : g_path
    path_t    read_bank;
    llr_row_t lower;
    llr_row_t upper;
    llr_row_t alpha_a;
    llr_row_t alpha_b;

    plw_list_dec_bank u_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (bank_write),
      .write_stage_i(out_stage),
      .write_row_i  (row),
      .write_data_i (step_out[p]),
      .read_stage_i (read_stage),
      .read_row_i   (read_row),
      .read_data_a_o(bank_a[p]),
      .read_data_b_o(bank_b[p])
    );

    // Read the bank that this path's pointer names for the stage
    assign read_bank = read_bank_q[p];
    assign lower = bank_a[read_bank];
    assign upper = bank_b[read_bank];

    // Select the parent LLRs of this path
    always_comb begin
      if (root) begin
        alpha_a = hold_q;
        alpha_b = ctx_llr_rd_data_i;
      end else if (out_stage >= stage_t'(LANE_LOG2)) begin
        alpha_a = lower;
        alpha_b = upper;
      end else begin
        alpha_a = lower;
        alpha_b = lower >> (LLR_WIDTH << out_stage);
      end
    end

    plw_list_dec_fg u_fg (
      .op_g_i   (instr_q.op == OP_G),
      .alpha_a_i(alpha_a),
      .alpha_b_i(alpha_b),
      .beta_i   (psum_row[p]),
      .alpha_o  (step_out[p])
    );

    plw_list_dec_leaf u_leaf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (node_read),
      .first_i     (phase_q == '0),
      .lane_valid_i(node_lanes),
      .alpha_i     (node_upper ? upper : lower),
      .neg_sum_o   (neg_sum[p]),
      .pos_sum_o   (pos_sum[p]),
      .hard_o      (hard[p]),
      .parity_o    (parity[p]),
      .order_o     (order[p]),
      .mag_o       (mag[p])
    );
  end

  // Splits of the current node
  logic [COUNT_WIDTH:0] node_size;
  logic [COUNT_WIDTH:0] rate1_splits;
  logic [COUNT_WIDTH:0] spc_splits;

  always_comb begin
    node_size = (out_stage > stage_t'(COUNT_WIDTH)) ? '1 : (COUNT_WIDTH + 1)'(1) << out_stage;
    rate1_splits = (COUNT_WIDTH + 1)'(list_size_q) - 1'b1;
    if (node_size < rate1_splits) begin
      rate1_splits = node_size;
    end
    spc_splits = (COUNT_WIDTH + 1)'(list_size_q);
    if (node_size < spc_splits) begin
      spc_splits = node_size;
    end
  end

  // Events to the CRC check
  always_comb begin
    crc_event_o = '0;
    crc_event_valid_o = 1'b0;
    case (state_q)
      DEC_SPLIT_COMMIT: begin
        crc_event_valid_o = !stop;
        crc_event_o.kind  = EV_PERM;
        crc_event_o.paths = path_count_t'($countones(sort_survivor_valid_i));
        for (int i = 0; i < LIST_MAX; i++) begin
          crc_event_o.parent[i] = sort_survivor_i[i][CAND_WIDTH-1:1];
        end
      end
      DEC_NODE_END: begin
        crc_event_valid_o = !stop && return_last && (node_bit_count != '0);
        crc_event_o.kind = EV_BITS;
        crc_event_o.bit_count = node_bit_count;
        crc_event_o.k_start = instr_q.k_start;
        crc_event_o.bits = $bits(crc_event_o.bits)'(node_bits);
      end
      DEC_FINISH: begin
        crc_event_valid_o = !stop;
        crc_event_o.kind  = EV_FINISH;
      end
      default: ;
    endcase
  end

  assign crc_start_o = start && !abort_start;
  assign crc_clear_o = stop;
  assign crc_payload_size_o = ctx.trial.payload_size;
  assign crc_k_o = ctx.k;
  assign crc_rnti_mask_o = ctx.trial.rnti_mask;
  assign crc_rnti_value_o = ctx.trial.rnti_value;
  assign ctx_pi_rd_en_o = crc_pi_rd_en_i;
  assign ctx_pi_rd_addr_o = crc_pi_rd_addr_i;
  assign crc_pi_rd_data_o = ctx_pi_rd_data_i;

  // Outcome of a stopped trial
  always_comb begin
    stop_outcome = '0;
    stop_outcome.occ_tag = tag_q;
    stop_outcome.cand_idx = cand_idx_q;
    stop_outcome.result = abort_hit ? RES_ABORTED : RES_EARLY_STOP;
  end

  // Trial control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DEC_IDLE;
      instr_q <= '0;
      phase_q <= '0;
      split_q <= '0;
      split_end_q <= '0;
      n_log2_q <= '0;
      list_size_q <= path_count_t'(1);
      tag_q <= '0;
      bank_q <= '0;
      cand_idx_q <= '0;
      outcome_q <= '0;
    end else if (stop) begin
      outcome_q <= stop_outcome;
      state_q   <= DEC_OUTCOME;
    end else begin
      case (state_q)
        DEC_IDLE: begin
          if (start) begin
            n_log2_q <= ctx.n_log2;
            list_size_q <= path_count_t'(1) << ctx.trial.list_log2;
            tag_q <= ctx.trial.occ_tag;
            bank_q <= ctx.trial.occ_bank;
            cand_idx_q <= ctx.trial.cand_idx;
            if (abort_start) begin
              outcome_q <= '0;
              outcome_q.occ_tag <= ctx.trial.occ_tag;
              outcome_q.cand_idx <= ctx.trial.cand_idx;
              outcome_q.result <= RES_ABORTED;
              state_q <= DEC_OUTCOME;
            end else begin
              state_q <= DEC_DISPATCH;
            end
          end
        end
        DEC_DISPATCH: begin
          if (instr_valid) begin
            instr_q <= instr;
            phase_q <= '0;
            case (instr.op)
              OP_F, OP_G: state_q <= DEC_STEP;
              OP_END: state_q <= DEC_FINISH;
              default: state_q <= DEC_NODE_READ;
            endcase
          end
        end
        DEC_STEP: begin
          phase_q <= phase_q + 1'b1;
          if (last_row) begin
            state_q <= DEC_DISPATCH;
          end
        end
        DEC_NODE_READ: begin
          phase_q <= phase_q + 1'b1;
          if (row_t'(phase_q) == rows) begin
            phase_q <= '0;
            state_q <= DEC_NODE_WAIT;
          end
        end
        DEC_NODE_WAIT: begin
          phase_q <= phase_q + 1'b1;
          if (phase_q == PHASE_WIDTH'(1)) begin
            state_q <= DEC_NODE_LOAD;
          end
        end
        DEC_NODE_LOAD: begin
          phase_q <= '0;
          case (instr_q.op)
            OP_REP: begin
              split_q <= '0;
              split_end_q <= (COUNT_WIDTH + 1)'(1);
              state_q <= DEC_SPLIT_ISSUE;
            end
            OP_RATE1: begin
              split_q <= '0;
              split_end_q <= rate1_splits;
              state_q <= (rate1_splits != '0) ? DEC_SPLIT_ISSUE : DEC_NODE_END;
            end
            OP_SPC: begin
              split_q <= PATH_WIDTH'(1);
              split_end_q <= spc_splits;
              state_q <= (spc_splits > (COUNT_WIDTH + 1)'(1)) ? DEC_SPLIT_ISSUE : DEC_NODE_END;
            end
            default: state_q <= DEC_NODE_END;
          endcase
        end
        DEC_SPLIT_ISSUE: state_q <= DEC_SPLIT_SORT;
        DEC_SPLIT_SORT: state_q <= DEC_SPLIT_COMMIT;
        DEC_SPLIT_COMMIT: begin
          if (commit) begin
            split_q <= split_q + 1'b1;
            if ((COUNT_WIDTH + 1)'(split_q) + 1'b1 >= split_end_q) begin
              state_q <= DEC_NODE_END;
            end else begin
              state_q <= DEC_SPLIT_ISSUE;
            end
          end
        end
        DEC_NODE_END: begin
          if (!return_last) begin
            phase_q <= phase_q + 1'b1;
          end
          if (node_end) begin
            state_q <= DEC_DISPATCH;
          end
        end
        DEC_FINISH: begin
          if (crc_event_ready_i) begin
            state_q <= DEC_RESULT;
          end
        end
        DEC_RESULT: begin
          if (crc_result_valid_i) begin
            outcome_q <= '0;
            outcome_q.occ_tag <= tag_q;
            outcome_q.cand_idx <= cand_idx_q;
            outcome_q.result <= crc_result_i.result;
            if (crc_result_i.result == RES_HIT) begin
              outcome_q.rnti_idx <= crc_result_i.rnti_idx;
              outcome_q.metric <= pm[crc_result_i.winner];
              outcome_q.bits <= bits[crc_result_i.winner];
            end
            state_q <= DEC_OUTCOME;
          end
        end
        DEC_OUTCOME: begin
          if (outcome_ready_i) begin
            state_q <= DEC_IDLE;
          end
        end
        default: state_q <= DEC_IDLE;
      endcase
    end
  end

  assign ctx_release_o = (state_q == DEC_OUTCOME) && outcome_ready_i;

  assign outcome_valid_o = (state_q == DEC_OUTCOME);
  assign outcome_o = outcome_q;
  assign busy_o = (state_q != DEC_IDLE);

  // Assertions
  plw_dec_outcome_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outcome_valid_o && !outcome_ready_i |=> outcome_valid_o && $stable(
      outcome_o
  ))
  else $error("outcome changed before it was accepted");

  plw_dec_release_after_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctx_release_o |-> outcome_valid_o && outcome_ready_i && ctx_valid_i)
  else $error("context released without an accepted outcome");

  plw_dec_context_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> ctx_valid_i)
  else $error("context withdrawn during its decode");

  // A stop withdraws a waiting event, because it clears the CRC check too
  plw_dec_event_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    crc_event_valid_o && !crc_event_ready_i && !stop |=>
        stop || (crc_event_valid_o && $stable(crc_event_o)))
  else $error("CRC event changed while waiting");

  plw_dec_abort_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running && abort_hit |=> outcome_valid_o)
  else $error("abort did not end the trial");

  plw_dec_sort_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == DEC_SPLIT_SORT && !stop |=> sort_valid_i)
  else $error("sorter result not on time");

  plw_dec_active_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    running |-> active != '0 && active <= list_size_q)
  else $error("active path count out of range");

  for (genvar p = 0; p < LIST_MAX; p++) begin : g_read_bank_check
    plw_dec_step_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == DEC_STEP && !root |-> read_bank_q[p] == ptr[p][in_stage[3:0]])
    else $error("stale step bank of path %0d", p);

    plw_dec_node_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      node_read |-> read_bank_q[p] == ptr[p][out_stage[3:0]])
    else $error("stale node bank of path %0d", p);
  end

  plw_dec_quiet_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outcome_valid_o && outcome_o.result != RES_HIT
    |-> outcome_o.metric == '0 && outcome_o.bits == '0)
  else $error("metric or bits on a non-hit outcome");

  // Check from the second edge in reset, because a reset that is already low at power-up has
  // no falling edge in simulation and only the first edge clears the flops
  plw_dec_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !outcome_valid_o && !sort_valid_o
      && !crc_event_valid_o && !ctx_release_o && !ctx_llr_rd_en_o)
  else $error("decoder output active in reset");

endmodule
