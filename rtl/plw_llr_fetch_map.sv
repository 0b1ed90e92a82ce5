// LLR fetch bundle map

module plw_llr_fetch_map
  import plw_pkg::*;
#(
  localparam int unsigned MAX_PRBS = 6 * MAX_GROUPS,
  localparam int unsigned PRB_WIDTH = $clog2(MAX_PRBS)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                trial_valid_i,
  input  plw_trial_t          trial_i,
  output logic                trial_ready_o,
  output logic                map_valid_o,
  output plw_trial_t          map_trial_o,
  output logic [MAX_PRBS-1:0] map_prbs_o,
  input  logic                map_ready_i
);

  localparam int unsigned BUNDLE_WIDTH = PRB_WIDTH;
  localparam int unsigned COUNT_WIDTH = 6;
  localparam int unsigned STEP_WIDTH = 4;
  localparam int unsigned MODULO_STEPS = 9;
  localparam int unsigned WIDE_WIDTH = BUNDLE_WIDTH + MODULO_STEPS;
  localparam int unsigned SPAN_MAX = 6;

  typedef logic [BUNDLE_WIDTH-1:0] bundle_t;
  typedef logic [PRB_WIDTH-1:0] prb_t;

  typedef enum logic [2:0] {
    MAP_IDLE,
    MAP_MODULO,
    MAP_MARK,
    MAP_FLUSH,
    MAP_HOLD,
    MAP_RESET
  } map_state_e;

  // Quotient by an interleaver size of 1, 2, 3 or 6, exact below 512
  function automatic bundle_t divide_small(bundle_t value, logic [2:0] divisor);
    logic [BUNDLE_WIDTH+10:0] product;
    case (divisor)
      3'd2: return value >> 1;
      3'd3: begin
        product = (BUNDLE_WIDTH + 11)'(value) * 11'd683;
        return bundle_t'(product >> 11);
      end
      3'd6: begin
        product = (BUNDLE_WIDTH + 11)'(value >> 1) * 11'd683;
        return bundle_t'(product >> 11);
      end
      default: return value;
    endcase
  endfunction

  // Multiply by a small factor of 1, 2, 3 or 6
  function automatic bundle_t times_small(bundle_t value, logic [2:0] factor);
    case (factor)
      3'd2: return value << 1;
      3'd3: return (value << 1) + value;
      3'd6: return (value << 2) + (value << 1);
      default: return value;
    endcase
  endfunction

  map_state_e state_q;
  plw_trial_t trial_q;
  logic [MAX_PRBS-1:0] prbs_q;

  logic [2:0] prbs_per_bundle_q;
  bundle_t num_bundles_q;
  bundle_t shift_q;
  logic [STEP_WIDTH-1:0] step_q;
  logic [COUNT_WIDTH-1:0] remaining_q;
  bundle_t position_q;
  bundle_t columns_q;
  logic [2:0] row_q;
  bundle_t column_q;
  bundle_t row_offset_q;
  logic mark_valid_q;
  bundle_t mark_bundle_q;

  logic [2:0] bundles_per_cce;
  logic [2:0] prbs_per_bundle;
  logic [2:0] interleaver_size;
  logic trial_take;
  logic [WIDE_WIDTH-1:0] modulus_step;
  bundle_t first_quotient;
  bundle_t first_row;
  logic [BUNDLE_WIDTH:0] interleaved_sum;
  bundle_t interleaved_bundle;
  prb_t mark_start;
  logic [MAX_PRBS-1:0] mark_one_hot;
  logic [MAX_PRBS-1:0] mark_span;

  assign interleaver_size = trial_q.geom.interleaver_size;

  // Bundle shape of the incoming trial
  always_comb begin
    case (trial_i.geom.bundle_size)
      3'd2: bundles_per_cce = 3'd3;
      3'd3: bundles_per_cce = 3'd2;
      default: bundles_per_cce = 3'd1;
    endcase
    case ({trial_i.geom.bundle_size, trial_i.geom.duration})
      {3'd2, 2'd1}: prbs_per_bundle = 3'd2;
      {3'd2, 2'd2}: prbs_per_bundle = 3'd1;
      {3'd3, 2'd3}: prbs_per_bundle = 3'd1;
      {3'd6, 2'd2}: prbs_per_bundle = 3'd3;
      {3'd6, 2'd3}: prbs_per_bundle = 3'd2;
      default: prbs_per_bundle = 3'd6;
    endcase
  end

  // Accept a trial in idle
  assign trial_ready_o = (state_q == MAP_IDLE);
  assign trial_take = trial_valid_i && trial_ready_o;

  // Reduce the shift index one quotient bit per cycle
  assign modulus_step = WIDE_WIDTH'(num_bundles_q) << step_q;

  // Split the first bundle into interleaver column and row
  assign first_quotient = divide_small(position_q, interleaver_size);
  assign first_row = position_q - times_small(first_quotient, interleaver_size);

  // Interleave the bundle
  always_comb begin
    interleaved_sum = (BUNDLE_WIDTH + 1)'(row_offset_q) + (BUNDLE_WIDTH + 1)'(column_q)
        + (BUNDLE_WIDTH + 1)'(shift_q);
    if (interleaved_sum >= (BUNDLE_WIDTH + 1)'(num_bundles_q)) begin
      interleaved_bundle = bundle_t'(interleaved_sum - (BUNDLE_WIDTH + 1)'(num_bundles_q));
    end else begin
      interleaved_bundle = bundle_t'(interleaved_sum);
    end
  end

  // Mark the PRBs of one bundle
  assign mark_start = times_small(mark_bundle_q, prbs_per_bundle_q);

  always_comb begin
    mark_one_hot = '0;
    mark_one_hot[mark_start] = 1'b1;
    mark_span = '0;
    for (int unsigned k = 0; k < SPAN_MAX; k++) begin
      if (k < 32'(prbs_per_bundle_q)) begin
        mark_span = mark_span | (mark_one_hot << k);
      end
    end
  end

  // Setup and walk of the candidate bundles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MAP_RESET;
      prbs_q <= '0;
      mark_valid_q <= 1'b0;
    end else begin
      mark_valid_q <= 1'b0;
      if (mark_valid_q) begin
        prbs_q <= prbs_q | mark_span;
      end

      case (state_q)
        // Hold the trial ready low until one edge after release, with no reset net in logic
        MAP_RESET: begin
          state_q <= MAP_IDLE;
        end

        MAP_IDLE: begin
          if (trial_take) begin
            if (trial_i.release_only) begin
              state_q <= MAP_HOLD;
            end else if (trial_i.geom.interleaved) begin
              state_q <= MAP_MODULO;
            end else begin
              state_q <= MAP_MARK;
            end
          end
        end

        MAP_MODULO: begin
          if (step_q == '0) begin
            state_q <= MAP_MARK;
          end
        end

        MAP_MARK: begin
          mark_valid_q <= 1'b1;
          if (remaining_q == COUNT_WIDTH'(1'b1)) begin
            state_q <= MAP_FLUSH;
          end
        end

        MAP_FLUSH: begin
          state_q <= MAP_HOLD;
        end

        MAP_HOLD: begin
          if (map_ready_i) begin
            state_q <= MAP_IDLE;
            prbs_q <= '0;
          end
        end

        default: state_q <= MAP_IDLE;
      endcase
    end
  end

  // Per-trial constants and bundle counters
  always_ff @(posedge clk_i) begin
    case (state_q)
      MAP_IDLE: begin
        if (trial_take) begin
          trial_q <= trial_i;
          prbs_per_bundle_q <= prbs_per_bundle;
          num_bundles_q <= times_small(bundle_t'(trial_i.geom.num_cces), bundles_per_cce);
          position_q <= times_small(bundle_t'(trial_i.first_cce), bundles_per_cce);
          remaining_q <= COUNT_WIDTH'(times_small(bundle_t'(1'b1) << trial_i.al_log2,
                                                  bundles_per_cce));
          shift_q <= trial_i.geom.shift_index;
          step_q <= STEP_WIDTH'(MODULO_STEPS - 1);
        end
      end

      MAP_MODULO: begin
        if (WIDE_WIDTH'(shift_q) >= modulus_step) begin
          shift_q <= shift_q - bundle_t'(modulus_step);
        end
        step_q <= step_q - STEP_WIDTH'(1'b1);
        columns_q <= divide_small(num_bundles_q, interleaver_size);
        column_q <= first_quotient;
        row_q <= 3'(first_row);

        // Multiply registered operands, valid from the third cycle of the
        // reduction, to keep the quotient and the product in separate cycles
        row_offset_q <= bundle_t'(row_q) * columns_q;
      end

      MAP_MARK: begin
        mark_bundle_q <= trial_q.geom.interleaved ? interleaved_bundle : position_q;
        position_q <= position_q + bundle_t'(1'b1);
        remaining_q <= remaining_q - COUNT_WIDTH'(1'b1);
        if (row_q == interleaver_size - 3'd1) begin
          row_q <= '0;
          row_offset_q <= '0;
          column_q <= column_q + bundle_t'(1'b1);
        end else begin
          row_q <= row_q + 3'd1;
          row_offset_q <= row_offset_q + columns_q;
        end
      end

      MAP_FLUSH, MAP_HOLD: ;
      default: ;
    endcase
  end

  assign map_valid_o = (state_q == MAP_HOLD);
  assign map_trial_o = trial_q;
  assign map_prbs_o = prbs_q;

  // Assertions
  plw_fetch_map_hold_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    map_valid_o && !map_ready_i |=> map_valid_o && $stable(map_prbs_o));

  plw_fetch_map_bundle_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mark_valid_q |-> mark_bundle_q < num_bundles_q);

  plw_fetch_map_prb_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mark_valid_q |-> 32'(mark_start) + 32'(prbs_per_bundle_q) <= MAX_PRBS);

  plw_fetch_map_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mark_valid_q |-> (prbs_q & mark_span) == '0);

  plw_fetch_map_split_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == MAP_MODULO |-> first_row < 9'(interleaver_size));

  plw_fetch_map_shift_reduced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == MAP_MARK && trial_q.geom.interleaved |-> shift_q < num_bundles_q);

  plw_fetch_map_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    map_valid_o && !map_trial_o.release_only |-> map_prbs_o != '0);

  // Idle in reset, past the power-up edge
  plw_fetch_map_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !trial_ready_o && !map_valid_o);

endmodule
