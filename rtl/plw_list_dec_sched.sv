// Decoder node schedule

module plw_list_dec_sched
  import plw_pkg::*;
  import plw_dec_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       start_i,
  input  logic                       stop_i,
  input  logic           [      3:0] n_log2_i,
  input  logic           [N_MAX-1:0] frozen_i,
  output logic                       instr_valid_o,
  output plw_dec_instr_t             instr_o,
  input  logic                       instr_ready_i
);

  localparam int unsigned WINDOW = 1 << REP_MAX_LOG2;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_VISIT,
    WALK_RIGHT,
    WALK_END
  } walk_e;

  walk_e                    walk_q;
  stage_t                   stage_q;
  logic     [POS_WIDTH-1:0] lo_q;
  bit_idx_t                 k_count_q;
  logic                     advance;

  // Frozen-only flags of every node, by stage
  logic     [    N_MAX-1:0] all_frozen[STAGES+1];

  always_comb begin
    all_frozen[0] = frozen_i;
    for (int s = 1; s <= STAGES; s++) begin
      all_frozen[s] = '0;
      for (int j = 0; j < (N_MAX >> s); j++) begin
        all_frozen[s][j] = all_frozen[s-1][2*j] & all_frozen[s-1][2*j+1];
      end
    end
  end

  // Classify the node at stage_q, lo_q
  logic        [N_MAX_LOG2-1:0] node_index;
  logic                         node_rate0;
  logic        [    WINDOW-1:0] window;
  logic        [    WINDOW-1:0] segment;
  logic        [    WINDOW-1:0] size_mask;
  logic                         node_rate1;
  logic                         node_rep;
  logic                         node_spc;
  plw_dec_op_e                  node_op;
  bit_idx_t                     node_info;
  logic        [ POS_WIDTH-1:0] next_lo;
  stage_t                       next_up;
  logic                         node_last;

  assign node_index = N_MAX_LOG2'(lo_q >> stage_q);
  assign node_rate0 = all_frozen[stage_q][node_index];
  assign window = frozen_i[{lo_q[N_MAX_LOG2-1:REP_MAX_LOG2], REP_MAX_LOG2'(0)}+:WINDOW];
  assign segment = (window >> lo_q[REP_MAX_LOG2-1:0]) & size_mask;

  always_comb begin
    size_mask = '0;
    for (int i = 0; i < WINDOW; i++) begin
      size_mask[i] = (i < (1 << stage_q));
    end
  end

  assign node_rate1 = (stage_q <= stage_t'(SPECIAL_MAX_LOG2)) && (segment == '0);
  assign node_rep = (stage_q >= stage_t'(1)) && (stage_q <= stage_t'(REP_MAX_LOG2))
                    && (segment == (size_mask >> 1));
  assign node_spc = (stage_q >= stage_t'(2)) && (stage_q <= stage_t'(SPECIAL_MAX_LOG2))
                    && (segment == WINDOW'(1));

  always_comb begin
    node_op   = OP_F;
    node_info = '0;
    if (node_rate0) begin
      node_op = OP_RATE0;
    end else if (node_rate1) begin
      node_op   = OP_RATE1;
      node_info = bit_idx_t'(1) << stage_q;
    end else if (node_rep) begin
      node_op   = OP_REP;
      node_info = bit_idx_t'(1);
    end else if (node_spc) begin
      node_op   = OP_SPC;
      node_info = (bit_idx_t'(1) << stage_q) - bit_idx_t'(1);
    end
  end

  // Locate the right sibling that follows this node
  assign next_lo   = lo_q + (POS_WIDTH'(1) << stage_q);
  assign node_last = next_lo == (POS_WIDTH'(1) << n_log2_i);

  always_comb begin
    next_up = stage_t'(STAGES - 1);
    for (int s = STAGES - 1; s >= 0; s--) begin
      if (next_lo[s]) begin
        next_up = stage_t'(s);
      end
    end
  end

  // Emit one instruction per accepted slot
  assign advance = !instr_valid_o || instr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= WALK_IDLE;
      stage_q <= '0;
      lo_q <= '0;
      k_count_q <= '0;
      instr_valid_o <= 1'b0;
      instr_o <= '0;
    end else if (start_i) begin
      walk_q <= WALK_VISIT;
      stage_q <= n_log2_i;
      lo_q <= '0;
      k_count_q <= '0;
      instr_valid_o <= 1'b0;
    end else if (stop_i) begin
      walk_q <= WALK_IDLE;
      instr_valid_o <= 1'b0;
    end else if (advance) begin
      instr_valid_o <= 1'b0;
      case (walk_q)
        WALK_VISIT: begin
          instr_valid_o <= 1'b1;
          instr_o.op <= node_op;
          instr_o.k_start <= k_count_q;
          instr_o.last <= node_last;
          instr_o.up_stage <= next_up;
          if (node_op == OP_F) begin
            instr_o.stage <= stage_q - 1'b1;
            stage_q <= stage_q - 1'b1;
          end else begin
            instr_o.stage <= stage_q;
            k_count_q <= k_count_q + node_info;
            lo_q <= next_lo;
            stage_q <= next_up;
            walk_q <= node_last ? WALK_END : WALK_RIGHT;
          end
        end
        WALK_RIGHT: begin
          instr_valid_o <= 1'b1;
          instr_o.op <= OP_G;
          instr_o.stage <= stage_q;
          instr_o.last <= 1'b0;
          walk_q <= WALK_VISIT;
        end
        WALK_END: begin
          instr_valid_o <= 1'b1;
          instr_o.op <= OP_END;
          instr_o.last <= 1'b1;
          walk_q <= WALK_IDLE;
        end
        default: ;
      endcase
    end
  end

  // Assertions
  plw_sched_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    instr_valid_o && !instr_ready_i && !start_i && !stop_i |=> instr_valid_o && $stable(
      instr_o
  ))
  else $error("instruction changed while waiting");

  plw_sched_stage_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_q == WALK_VISIT |-> stage_q <= n_log2_i)
  else $error("walk left the tree");

  // Check from the second edge in reset, because a reset that is already low at power-up has
  // no falling edge in simulation and only the first edge clears the flops
  plw_sched_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !instr_valid_o)
  else $error("instruction valid in reset");

endmodule
