// List decoder instruction cost proof harness

module plw_list_dec_step_formal
  import plw_pkg::*;
  import plw_dec_pkg::*;
#(
  parameter  int unsigned LIST_MAX   = LIST_SIZE_MAX,
  // Largest code a context may carry
  parameter  int unsigned N_LOG2_MAX = N_MAX_LOG2,
  localparam int unsigned CANDIDATES = 2 * LIST_MAX,
  localparam int unsigned LIST_LOG2  = $clog2(LIST_MAX)
) (
  input logic                                   clk_i,
  input logic                                   rst_ni,
  // Front and trial contexts
  input logic                [             1:0] ctx_fill_i,
  input plw_ctx_info_t       [             1:0] ctx_info_i,
  input llr_t                [LLRS_PER_BEAT-1:0] ctx_llr_rd_data_i,
  input logic                [             7:0] ctx_pi_rd_data_i,
  input logic                [NUM_OCC_BANKS-1:0] aborted_i,
  input logic                                   outcome_ready_i,
  // Sorter and CRC check
  input logic                                   sort_valid_i,
  input logic                [     LIST_MAX-1:0] sort_survivor_valid_i,
  input cand_t               [     LIST_MAX-1:0] sort_survivor_i,
  input pm_t                 [     LIST_MAX-1:0] sort_metric_i,
  input logic                                   crc_pi_rd_en_i,
  input logic                [             7:0] crc_pi_rd_addr_i,
  input logic                                   crc_event_ready_i,
  input logic                                   crc_early_stop_i,
  input logic                                   crc_result_valid_i,
  input plw_dec_crc_result_t                    crc_result_i
);

  typedef logic [7:0] cycles_t;

  // Hold each context until the decoder releases it, and hand the decoder the older one
  logic          [1:0] ctx_full_q;
  logic                ctx_release;
  logic          [1:0] ctx_release_mask;
  plw_ctx_info_t [1:0] ctx_info_q;
  logic                selected_q;

  assign ctx_release_mask = ctx_release ? (2'b01 << selected_q) : 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_full_q <= '0;
    end else begin
      ctx_full_q <= (ctx_full_q & ~ctx_release_mask) | (ctx_fill_i & ~ctx_full_q);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      if (ctx_fill_i[c] && !ctx_full_q[c]) begin
        ctx_info_q[c] <= ctx_info_i[c];
      end
    end
  end

  // Unit under proof
  logic                                   ctx_llr_rd_en;
  logic               [CTX_ROW_WIDTH-1:0] ctx_llr_rd_addr;
  logic                                   ctx_pi_rd_en;
  logic               [              7:0] ctx_pi_rd_addr;
  logic                                   outcome_valid;
  plw_outcome_t                           outcome;
  logic                                   busy;
  logic                                   sort_valid;
  logic               [   CANDIDATES-1:0] sort_cand_valid;
  pm_t                [   CANDIDATES-1:0] sort_metric;
  path_count_t                            sort_keep;
  logic                                   crc_start;
  logic                                   crc_clear;
  payload_len_t                           crc_payload_size;
  bit_idx_t                               crc_k;
  rnti_mask_t                             crc_rnti_mask;
  rnti_t              [    NUM_RNTIS-1:0] crc_rnti_value;
  logic               [              7:0] crc_pi_rd_data;
  logic                                   crc_event_valid;
  plw_dec_event_t                         crc_event;
  logic                                   instr_valid;
  logic                                   instr_ready;
  plw_dec_instr_t                         instr;
  logic               [              3:0] state;
  logic               [              5:0] phase;
  path_t                                  split;
  logic               [              4:0] split_end;
  plw_dec_instr_t                         running;
  logic               [              3:0] dec_n_log2;
  path_count_t                            dec_list_size;
  logic                                   root;

  plw_list_dec #(
`ifndef FORMAL
    .LIST_MAX(LIST_MAX)
`endif
  ) u_dec (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ctx_valid_i          (ctx_full_q[selected_q]),
    .ctx_info_i           (ctx_info_q[selected_q]),
    .ctx_release_o        (ctx_release),
    .ctx_llr_rd_en_o      (ctx_llr_rd_en),
    .ctx_llr_rd_addr_o    (ctx_llr_rd_addr),
    .ctx_llr_rd_data_i    (ctx_llr_rd_data_i),
    .ctx_pi_rd_en_o       (ctx_pi_rd_en),
    .ctx_pi_rd_addr_o     (ctx_pi_rd_addr),
    .ctx_pi_rd_data_i     (ctx_pi_rd_data_i),
    .aborted_i            (aborted_i),
    .outcome_valid_o      (outcome_valid),
    .outcome_o            (outcome),
    .outcome_ready_i      (outcome_ready_i),
    .busy_o               (busy),
    .sort_valid_o         (sort_valid),
    .sort_cand_valid_o    (sort_cand_valid),
    .sort_metric_o        (sort_metric),
    .sort_keep_o          (sort_keep),
    .sort_valid_i         (sort_valid_i),
    .sort_survivor_valid_i(sort_survivor_valid_i),
    .sort_survivor_i      (sort_survivor_i),
    .sort_metric_i        (sort_metric_i),
    .crc_start_o          (crc_start),
    .crc_clear_o          (crc_clear),
    .crc_payload_size_o   (crc_payload_size),
    .crc_k_o              (crc_k),
    .crc_rnti_mask_o      (crc_rnti_mask),
    .crc_rnti_value_o     (crc_rnti_value),
    .crc_pi_rd_en_i       (crc_pi_rd_en_i),
    .crc_pi_rd_addr_i     (crc_pi_rd_addr_i),
    .crc_pi_rd_data_o     (crc_pi_rd_data),
    .crc_event_valid_o    (crc_event_valid),
    .crc_event_o          (crc_event),
    .crc_event_ready_i    (crc_event_ready_i),
    .crc_early_stop_i     (crc_early_stop_i),
`ifdef FORMAL
    .instr_valid          (instr_valid),
    .instr_ready          (instr_ready),
    .instr                (instr),
    .state_q              (state),
    .phase_q              (phase),
    .split_q              (split),
    .split_end_q          (split_end),
    .instr_q              (running),
    .n_log2_q             (dec_n_log2),
    .list_size_q          (dec_list_size),
    .root_q               (root),
`endif
    .crc_result_valid_i   (crc_result_valid_i),
    .crc_result_i         (crc_result_i)
  );

  // Watch the walker to datapath handshake inside the decoder
`ifndef FORMAL
  assign instr_valid   = u_dec.instr_valid;
  assign instr_ready   = u_dec.instr_ready;
  assign instr         = u_dec.instr;
  assign state         = u_dec.state_q;
  assign phase         = u_dec.phase_q;
  assign split         = u_dec.split_q;
  assign split_end     = u_dec.split_end_q;
  assign running       = u_dec.instr_q;
  assign dec_n_log2    = u_dec.n_log2_q;
  assign dec_list_size = u_dec.list_size_q;
  assign root          = u_dec.root_q;
`endif

  // Follow the running trial and its code
  logic        start;
  logic        dispatch;
  logic        outcome_fire;
  logic        finish_sent_q;
  logic        crc_wait;
  logic        walk_wait;
  logic [3:0]  n_log2_q;
  path_count_t list_size_q;

  assign start        = !busy && ctx_full_q[selected_q];
  assign dispatch     = instr_valid && instr_ready;
  assign outcome_fire = outcome_valid && outcome_ready_i;

  // Leave out the cycles in which the CRC check holds the decoder
  assign crc_wait     = (crc_event_valid && !crc_event_ready_i)
                        || (finish_sent_q && !crc_result_valid_i);

  // Leave out the cycles in which the walker has no instruction ready
  assign walk_wait    = instr_ready && !instr_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      selected_q    <= 1'b0;
      finish_sent_q <= 1'b0;
      n_log2_q      <= 4'(N_MIN_LOG2);
      list_size_q   <= path_count_t'(1);
    end else begin
      if (start) begin
        n_log2_q    <= ctx_info_q[selected_q].n_log2;
        list_size_q <= path_count_t'(1) << ctx_info_q[selected_q].trial.list_log2;
      end
      if (crc_event_valid && crc_event_ready_i && crc_event.kind == EV_FINISH) begin
        finish_sent_q <= 1'b1;
      end
      if (outcome_valid || start) begin
        finish_sent_q <= 1'b0;
      end
      if (outcome_fire) begin
        selected_q <= !selected_q;
      end
    end
  end

  // Count the cycles of each instruction from its dispatch, and of the trial start
  logic           in_instr_q;
  logic           first_q;
  plw_dec_instr_t current_q;
  cycles_t        spent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_instr_q <= 1'b0;
      first_q    <= 1'b0;
      current_q  <= '0;
      spent_q    <= '0;
    end else if (start) begin
      in_instr_q <= 1'b1;
      first_q    <= 1'b1;
      spent_q    <= cycles_t'(1);
    end else if (dispatch) begin
      in_instr_q <= 1'b1;
      first_q    <= 1'b0;
      current_q  <= instr;
      spent_q    <= cycles_t'(1);
    end else if (outcome_valid || !busy) begin
      in_instr_q <= 1'b0;
    end else if (!crc_wait && !walk_wait && spent_q != '1) begin
      spent_q <= spent_q + 1'b1;
    end
  end

  // Cost of the current instruction from the decoder specification
  logic       step_op;
  logic       node_op;

  assign step_op = (current_q.op == OP_F) || (current_q.op == OP_G);
  assign node_op = !step_op && (current_q.op != OP_END);

  logic [9:0] node_size;
  cycles_t    rows;
  cycles_t    return_rows;
  cycles_t    selections;
  cycles_t    cost;

  assign node_size = 10'(1) << current_q.stage;

  always_comb begin
    rows = (current_q.stage > stage_t'(LANE_LOG2)) ? cycles_t'(node_size >> LANE_LOG2) : 8'd1;
    return_rows = 8'd1;
    if (!current_q.last && current_q.up_stage > stage_t'(LANE_LOG2)) begin
      return_rows = cycles_t'(10'(1) << (current_q.up_stage - stage_t'(LANE_LOG2)));
    end
    case (current_q.op)
      OP_REP:   selections = 8'd1;
      OP_RATE1: selections = cycles_t'((10'(list_size_q) - 1'b1 < node_size)
                                       ? 10'(list_size_q) - 1'b1 : node_size);
      OP_SPC:   selections = cycles_t'(((10'(list_size_q) < node_size)
                                        ? 10'(list_size_q) : node_size) - 1'b1);
      default:  selections = 8'd0;
    endcase
    if (first_q) begin
      cost = 8'd1;
    end else if (current_q.op == OP_END) begin
      cost = 8'd3;
    end else if ((current_q.op == OP_F || current_q.op == OP_G)
                 && current_q.stage + 1'b1 == stage_t'(n_log2_q)) begin
      cost = 8'd2 + cycles_t'(9'(1) << (n_log2_q - 4'(LANE_LOG2)));
    end else if (current_q.op == OP_F || current_q.op == OP_G) begin
      cost = 8'd1 + rows;
    end else begin
      cost = 8'd4 + rows + 8'd3 * selections + return_rows;
    end
  end

  // Instruction fields that the walker proof guarantees for the code of the trial
  logic offered_step;
  logic offered_in_range;
  logic current_in_range;

  assign offered_step = (instr.op == OP_F) || (instr.op == OP_G);
  assign offered_in_range = (instr.op == OP_END)
                            || (offered_step ? instr.stage < stage_t'(n_log2_q)
                                : instr.stage <= stage_t'(n_log2_q)
                                  && (instr.last || instr.up_stage < stage_t'(n_log2_q)));
  assign current_in_range = (current_q.op == OP_END)
                            || (step_op ? current_q.stage < stage_t'(n_log2_q)
                                : current_q.stage <= stage_t'(n_log2_q)
                                  && (current_q.last || current_q.up_stage < stage_t'(n_log2_q)));

  // Count dispatched instructions and finished decodes
  int unsigned checks_q;
  int unsigned decodes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_q  <= 0;
      decodes_q <= 0;
    end else begin
      if (dispatch) begin
        checks_q <= checks_q + 1;
      end
      if (outcome_fire) begin
        decodes_q <= decodes_q + 1;
      end
    end
  end

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Every legal code up to the task's largest and every list size up to the paths built
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    for (int c = 0; c < 2; c++) begin
      assume (ctx_info_i[c].n_log2 >= 4'(N_MIN_LOG2) && ctx_info_i[c].n_log2 <= 4'(N_LOG2_MAX));
      assume (ctx_info_i[c].trial.list_log2 <= 2'(LIST_LOG2));
    end

    // Take the walker's instruction ranges as proved by the walker proof
    assume (!dispatch || offered_in_range);
  end
`else
  plw_dec_walker_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch |-> offered_in_range);
`endif

  // Decoder states, numbered as in the decoder
  localparam logic [3:0] DEC_IDLE = 4'd0;
  localparam logic [3:0] DEC_DISPATCH = 4'd1;
  localparam logic [3:0] DEC_STEP = 4'd2;
  localparam logic [3:0] DEC_NODE_READ = 4'd3;
  localparam logic [3:0] DEC_NODE_WAIT = 4'd4;
  localparam logic [3:0] DEC_NODE_LOAD = 4'd5;
  localparam logic [3:0] DEC_SPLIT_ISSUE = 4'd6;
  localparam logic [3:0] DEC_SPLIT_SORT = 4'd7;
  localparam logic [3:0] DEC_SPLIT_COMMIT = 4'd8;
  localparam logic [3:0] DEC_NODE_END = 4'd9;
  localparam logic [3:0] DEC_FINISH = 4'd10;
  localparam logic [3:0] DEC_RESULT = 4'd11;
  localparam logic [3:0] DEC_OUTCOME = 4'd12;

  // Cycles spent so far in each state of the decoder, for the lemmas
  cycles_t read_rows;
  cycles_t step_rows;
  cycles_t end_rows;
  cycles_t split_base;
  cycles_t split_done;
  cycles_t analysed;

  always_comb begin
    read_rows = '0;
    if (current_q.stage >= stage_t'(LANE_LOG2)) begin
      read_rows = cycles_t'(row_t'((10'(1) << (current_q.stage - stage_t'(LANE_LOG2))) - 1'b1));
    end
    step_rows = root ? 8'd2 * read_rows + 8'd2 : read_rows;
    end_rows  = return_rows - 1'b1;
    split_base = (current_q.op == OP_SPC) ? 8'd1 : 8'd0;
    split_done = cycles_t'(split) - split_base;
    analysed   = 8'd5 + read_rows;
  end

  // Assertions
  // verible-verilog-format: off
  plw_formal_dec_instr_cost :
  assert property (@(posedge clk_i) !rst_ni || !in_instr_q || spent_q <= cost);

  // Reach a node with a selection and a root step that each take their whole cost
  plw_formal_dec_cover_node :
  cover property (@(posedge clk_i) rst_ni && in_instr_q && dispatch && !first_q && node_op
    && selections != '0 && spent_q == cost);

  plw_formal_dec_cover_root :
  cover property (@(posedge clk_i) rst_ni && in_instr_q && dispatch && !first_q && step_op
    && current_q.stage + 1'b1 == stage_t'(n_log2_q) && spent_q == cost);

  // Lemmas that tie the cycle count to the decoder state
  plw_formal_dec_cost_state :
  assert property (@(posedge clk_i) !rst_ni || (state <= DEC_OUTCOME
    && n_log2_q >= 4'(N_MIN_LOG2) && n_log2_q <= 4'(N_LOG2_MAX)
    && list_size_q <= path_count_t'(LIST_MAX) && $countones(list_size_q) == 1
    && (!ctx_full_q[0] || (ctx_info_q[0].n_log2 >= 4'(N_MIN_LOG2) && ctx_info_q[0].n_log2 <= 4'(N_LOG2_MAX)
                           && ctx_info_q[0].trial.list_log2 <= 2'(LIST_LOG2)))
    && (!ctx_full_q[1] || (ctx_info_q[1].n_log2 >= 4'(N_MIN_LOG2) && ctx_info_q[1].n_log2 <= 4'(N_LOG2_MAX)
                           && ctx_info_q[1].trial.list_log2 <= 2'(LIST_LOG2)))));

  plw_formal_dec_cost_trial :
  assert property (@(posedge clk_i) !rst_ni || state == DEC_IDLE || state == DEC_OUTCOME
    || (in_instr_q && (first_q || current_in_range) && dec_n_log2 == n_log2_q && dec_list_size == list_size_q
        && (state == DEC_DISPATCH || (!first_q && running == current_q))
        && (state != DEC_DISPATCH || !first_q || spent_q == 8'd1)
        && (!finish_sent_q || state == DEC_RESULT)));

  plw_formal_dec_cost_step :
  assert property (@(posedge clk_i) !rst_ni || state != DEC_STEP
    || (step_op && root == (current_q.stage + 1'b1 == stage_t'(n_log2_q))
        && cycles_t'(phase) <= step_rows && spent_q == 8'd1 + cycles_t'(phase)));

  plw_formal_dec_cost_read :
  assert property (@(posedge clk_i) !rst_ni
    || (state != DEC_NODE_READ && state != DEC_NODE_WAIT && state != DEC_NODE_LOAD)
    || (node_op
        && (state != DEC_NODE_READ || (cycles_t'(phase) <= read_rows
                                       && spent_q == 8'd1 + cycles_t'(phase)))
        && (state != DEC_NODE_WAIT || (phase <= 6'd1 && spent_q == 8'd2 + read_rows + cycles_t'(phase)))
        && (state != DEC_NODE_LOAD || spent_q == 8'd4 + read_rows)));

  plw_formal_dec_cost_split :
  assert property (@(posedge clk_i) !rst_ni
    || (state != DEC_SPLIT_ISSUE && state != DEC_SPLIT_SORT && state != DEC_SPLIT_COMMIT)
    || (node_op && phase == '0 && cycles_t'(split_end) == split_base + selections
        && cycles_t'(split) >= split_base && cycles_t'(split) < cycles_t'(split_end)
        && spent_q == analysed + 8'd3 * split_done + (state == DEC_SPLIT_SORT ? 8'd1 : 8'd0)
                      + (state == DEC_SPLIT_COMMIT ? 8'd2 : 8'd0)));

  plw_formal_dec_cost_end :
  assert property (@(posedge clk_i) !rst_ni || state != DEC_NODE_END
    || (node_op && cycles_t'(phase) <= end_rows
        && spent_q == analysed + 8'd3 * selections + cycles_t'(phase)));

  plw_formal_dec_cost_finish :
  assert property (@(posedge clk_i) !rst_ni || (state != DEC_FINISH && state != DEC_RESULT)
    || (current_q.op == OP_END && spent_q == (state == DEC_FINISH ? 8'd1 : 8'd2)));

`ifndef FORMAL
  // A cycle that neither the CRC check nor the walker holds, in which the instruction still runs,
  // must stay within its cost
  plw_dec_instr_cost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_instr_q && busy && !outcome_valid && !dispatch && !crc_wait && !walk_wait
    |-> spent_q < cost);
`endif
  // verible-verilog-format: on

endmodule
