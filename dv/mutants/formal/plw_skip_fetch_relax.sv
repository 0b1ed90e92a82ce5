// Release-only trial relation of the skip controller and LLR fetch pair

module plw_skip_fetch_relax
  import plw_pkg::*;
#(
  localparam int unsigned BUNDLE_WIDTH = $clog2(6 * MAX_GROUPS),
  localparam int unsigned COUNT_WIDTH  = 6
) (
  input  plw_trial_t                         gold__u_skip_ctrl__trial_q,
  input  plw_trial_t                         gate__u_skip_ctrl__trial_q,
  input  logic       [$bits(plw_cand_t)+1:0] gold__u_skip_ctrl__trial_side_q,
  input  logic       [$bits(plw_cand_t)+1:0] gate__u_skip_ctrl__trial_side_q,
  input  plw_trial_t                         gold__u_llr_fetch__u_map__trial_q,
  input  plw_trial_t                         gate__u_llr_fetch__u_map__trial_q,
  input  logic       [     BUNDLE_WIDTH-1:0] gold__u_llr_fetch__u_map__position_q,
  input  logic       [     BUNDLE_WIDTH-1:0] gate__u_llr_fetch__u_map__position_q,
  input  logic       [      COUNT_WIDTH-1:0] gold__u_llr_fetch__u_map__remaining_q,
  input  logic       [      COUNT_WIDTH-1:0] gate__u_llr_fetch__u_map__remaining_q,
  input  logic       [                  2:0] both__u_llr_fetch__u_map__state_q,
  output logic                               holds
);

  // Map states that never read the bundle counters
  localparam logic [2:0] MAP_IDLE = 3'd0;
  localparam logic [2:0] MAP_HOLD = 3'd4;
  localparam logic [2:0] MAP_RESET = 3'd5;

  // Trial side record, bank and wake flags above the candidate
  typedef struct packed {
    logic      bank;
    logic      wake;
    plw_cand_t cand;
  } side_t;

  // Clear the fields that a trial takes from its candidate
  function automatic plw_trial_t shared_fields(plw_trial_t trial);
    plw_trial_t result;
    result = trial;
    result.cand_idx = '0;
    result.first_cce = '0;
    result.al_log2 = '0;
    result.c_init = '0;
    result.payload_size = '0;
    result.rnti_mask = '0;
    return result;
  endfunction

  // Release-only trials may differ in their candidate fields only
  function automatic logic same_trial(plw_trial_t gold, plw_trial_t gate);
    return (gold === gate) || (gold.release_only && (shared_fields(gold) === shared_fields(gate)));
  endfunction

  side_t gold_side;
  side_t gate_side;
  logic  skip_trial_same;
  logic  side_same;
  logic  map_trial_same;
  logic  counters_same;
  logic  counters_idle;

  assign gold_side = gold__u_skip_ctrl__trial_side_q;
  assign gate_side = gate__u_skip_ctrl__trial_side_q;
  assign skip_trial_same = same_trial(gold__u_skip_ctrl__trial_q, gate__u_skip_ctrl__trial_q);
  assign side_same = (gold_side.bank === gate_side.bank) && (gold_side.wake === gate_side.wake)
                     && ((gold_side.cand === gate_side.cand) || gold__u_skip_ctrl__trial_q.release_only);
  assign map_trial_same = same_trial(
      gold__u_llr_fetch__u_map__trial_q, gate__u_llr_fetch__u_map__trial_q
  );

  // Bundle counters of a release-only trial are reloaded before the next mark
  assign counters_idle = gold__u_llr_fetch__u_map__trial_q.release_only
                         && ((both__u_llr_fetch__u_map__state_q == MAP_IDLE)
                             || (both__u_llr_fetch__u_map__state_q == MAP_HOLD)
                             || (both__u_llr_fetch__u_map__state_q == MAP_RESET));
  assign counters_same = ((gold__u_llr_fetch__u_map__position_q === gate__u_llr_fetch__u_map__position_q)
                          && (gold__u_llr_fetch__u_map__remaining_q === gate__u_llr_fetch__u_map__remaining_q))
                         || counters_idle;

  assign holds = skip_trial_same && side_same && map_trial_same && counters_same;

endmodule
