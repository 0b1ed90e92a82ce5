// Schedule walker length proof harness

module plw_list_dec_sched_formal
  import plw_pkg::*;
  import plw_dec_pkg::*;
#(
  // Largest code the walk may start on
  parameter  int unsigned N_LOG2_MAX  = N_MAX_LOG2,
  localparam int unsigned COUNT_BITS = N_MAX_LOG2 + 3
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   start_i,
  input logic                   stop_i,
  input logic       [      3:0] n_log2_i,
  input logic       [N_MAX-1:0] frozen_i,
  input logic                   instr_ready_i
);

  typedef logic [COUNT_BITS-1:0] count_t;

  // Walker states, numbered as in the walker
  localparam logic [1:0] WALK_IDLE = 2'd0;
  localparam logic [1:0] WALK_VISIT = 2'd1;
  localparam logic [1:0] WALK_RIGHT = 2'd2;
  localparam logic [1:0] WALK_END = 2'd3;

  // Hold the code of a walk until the next start, as the decoder holds its context
  logic             walking_q;
  logic [      3:0] n_log2_q;
  logic [N_MAX-1:0] frozen_q;
  logic [      3:0] n_log2;
  logic             start;

  assign start  = start_i && !walking_q;
  assign n_log2 = start ? n_log2_i : n_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_log2_q <= 4'(N_MIN_LOG2);
      frozen_q <= '1;
    end else if (start) begin
      n_log2_q <= n_log2_i;
      frozen_q <= frozen_i;
    end
  end

  // Unit under proof
  logic                 instr_valid;
  plw_dec_instr_t       instr;
  logic           [1:0] walk;
  stage_t               stage;
  logic [POS_WIDTH-1:0] lo;

  plw_list_dec_sched u_sched (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (start),
    .stop_i       (stop_i),
    .n_log2_i     (n_log2),
    .frozen_i     (frozen_q),
`ifdef FORMAL
    .walk_q       (walk),
    .stage_q      (stage),
    .lo_q         (lo),
`endif
    .instr_valid_o(instr_valid),
    .instr_o      (instr),
    .instr_ready_i(instr_ready_i)
  );

`ifndef FORMAL
  assign walk  = u_sched.walk_q;
  assign stage = u_sched.stage_q;
  assign lo    = u_sched.lo_q;
`endif

  // Count the instructions of the walk by kind, and the code positions its nodes cover
  logic   accept;
  logic   node_op;
  logic   fresh_q;
  count_t f_q;
  count_t g_q;
  count_t node_q;
  count_t covered_q;

  assign accept  = instr_valid && instr_ready_i;
  assign node_op = (instr.op != OP_F) && (instr.op != OP_G) && (instr.op != OP_END);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= 1'b0;
      fresh_q   <= 1'b0;
      f_q       <= '0;
      g_q       <= '0;
      node_q    <= '0;
      covered_q <= '0;
    end else begin
      fresh_q <= start;
      if (start) begin
        walking_q <= 1'b1;
        f_q       <= '0;
        g_q       <= '0;
        node_q    <= '0;
        covered_q <= '0;
      end else if (stop_i) begin
        walking_q <= 1'b0;
      end else if (accept && walking_q) begin
        if (instr.op == OP_END) begin
          walking_q <= 1'b0;
        end
        if (instr.op == OP_F) begin
          f_q <= f_q + 1'b1;
        end
        if (instr.op == OP_G) begin
          g_q <= g_q + 1'b1;
        end
        if (node_op) begin
          node_q    <= node_q + 1'b1;
          covered_q <= covered_q + (count_t'(1) << instr.stage);
        end
      end
    end
  end

  // Include the instruction on offer, because the walker moves on when it offers one
  count_t f_made;
  count_t g_made;
  count_t node_made;
  count_t covered_made;
  count_t code_size;
  count_t open_left;
  count_t full_tree;
  logic   end_offered;

  assign end_offered = instr_valid && (instr.op == OP_END);
  assign f_made      = f_q + count_t'(instr_valid && instr.op == OP_F);
  assign g_made      = g_q + count_t'(instr_valid && instr.op == OP_G);
  assign node_made   = node_q + count_t'(instr_valid && node_op);
  assign covered_made = covered_q + ((instr_valid && node_op) ? count_t'(1) << instr.stage : '0);
  assign code_size   = count_t'(1) << n_log2_q;

  // Left turns on the way from the root to the node at lo and stage
  assign open_left   = count_t'(n_log2_q) - count_t'(stage) - count_t'($countones(lo));

  // Instructions of the all-split tree up to the same point
  assign full_tree   = 3 * count_t'(lo) + open_left;

  // Count whole walks
  int unsigned checks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_q <= 0;
    end else if (walking_q && accept && instr.op == OP_END) begin
      checks_q <= checks_q + 1;
    end
  end

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Every legal code size up to the task's largest
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume (n_log2_i >= 4'(N_MIN_LOG2) && n_log2_i <= 4'(N_LOG2_MAX));
  end
`endif

  // Assertions
  // verible-verilog-format: off
  plw_formal_walk_split_bound :
  assert property (@(posedge clk_i) !rst_ni || !walking_q || f_made < code_size);

  plw_formal_walk_length :
  assert property (@(posedge clk_i) !rst_ni || !walking_q
    || f_made + g_made + node_made <= 3 * code_size - 2);

  plw_formal_walk_end_counts :
  assert property (@(posedge clk_i) !rst_ni || !walking_q || !end_offered
    || (g_made == f_made && node_made == f_made + 1'b1 && covered_q == code_size));

  plw_formal_walk_offers :
  assert property (@(posedge clk_i) !rst_ni || !walking_q || instr_valid || fresh_q);

  plw_formal_walk_instr_range :
  assert property (@(posedge clk_i) !rst_ni || !walking_q || !instr_valid || instr.op == OP_END
    || ((instr.op == OP_F || instr.op == OP_G) ? instr.stage < stage_t'(n_log2_q)
        : instr.stage <= stage_t'(n_log2_q) && (instr.last || instr.up_stage < stage_t'(n_log2_q))));

  plw_formal_walk_quiet :
  assert property (@(posedge clk_i) !rst_ni || walking_q || (!instr_valid && walk == WALK_IDLE));

  // Reach the end of a walk with splits
  plw_formal_walk_cover_end :
  cover property (@(posedge clk_i) rst_ni && walking_q && end_offered && f_made >= count_t'(3));

  // Lemmas that make the walk's position inductive
  plw_formal_walk_visit :
  assert property (@(posedge clk_i) !rst_ni || !walking_q || walk != WALK_VISIT
    || (stage <= stage_t'(n_log2_q) && lo < POS_WIDTH'(code_size)
        && (lo & ((POS_WIDTH'(1) << stage) - 1'b1)) == '0
        && node_made == g_made && f_made == g_made + open_left
        && node_made <= count_t'(lo) && covered_made == count_t'(lo)
        && f_made + g_made + node_made <= full_tree));

  plw_formal_walk_right :
  assert property (@(posedge clk_i) !rst_ni || !walking_q || walk != WALK_RIGHT
    || (stage < stage_t'(n_log2_q) && lo < POS_WIDTH'(code_size) && lo[stage]
        && (lo & ((POS_WIDTH'(1) << stage) - 1'b1)) == '0
        && node_made == g_made + 1'b1 && f_made == g_made + open_left + 1'b1
        && node_made <= count_t'(lo) && covered_made == count_t'(lo)));

  plw_formal_walk_done :
  assert property (@(posedge clk_i) !rst_ni || !walking_q
    || walk == WALK_VISIT || walk == WALK_RIGHT
    || (lo == POS_WIDTH'(code_size) && node_made == g_made + 1'b1 && f_made == g_made
        && covered_made == code_size));

  plw_formal_walk_end_last :
  assert property (@(posedge clk_i) !rst_ni || !walking_q || (walk == WALK_IDLE) == end_offered);

`ifndef FORMAL
  // The walk issues at most 3N - 2 node and step instructions, then its end, and offers an
  // instruction in every cycle from the second after its start
  plw_walk_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walking_q |-> f_made < code_size && f_made + g_made + node_made <= 3 * code_size - 2);

  plw_walk_end_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walking_q && end_offered |-> g_made == f_made && node_made == f_made + 1'b1
        && covered_q == code_size);

  plw_walk_offers_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start |=> ##1 (instr_valid || !walking_q));

  plw_walk_offers_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walking_q && instr_valid && instr.op != OP_END |=> instr_valid || !walking_q);

  plw_walk_instr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walking_q && instr_valid && (instr.op == OP_F || instr.op == OP_G)
    |-> instr.stage < stage_t'(n_log2_q));

  plw_walk_node_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walking_q && instr_valid && node_op
    |-> instr.stage <= stage_t'(n_log2_q) && (instr.last || instr.up_stage < stage_t'(n_log2_q)));

  plw_walk_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && instr.op == OP_END |=> !instr_valid && !walking_q);
`endif
  // verible-verilog-format: on

endmodule
