// Polar code parameters of a trial

module plw_rate_recover_params
  import plw_pkg::*;
  import plw_rate_recover_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         valid_i,
  input  logic         bank_i,
  input  plw_trial_t   trial_i,
  output logic         valid_o,
  output logic         bank_o,
  output plw_rr_code_t code_o
);

  localparam int unsigned WIDE_WIDTH = 15;
  localparam int unsigned SIZE_WIDTH = N_MAX_LOG2 + 1;

  typedef logic [WIDE_WIDTH-1:0] wide_t;
  typedef logic [SIZE_WIDTH-1:0] size_t;

  // Stage one: E and K
  logic [2:0] valid_q;
  logic [2:0] bank_q;
  plw_trial_t trial_one_q;
  logic [E_WIDTH-1:0] e_one_q;
  logic [K_WIDTH-1:0] k_one_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      trial_one_q <= trial_i;
      e_one_q <= E_WIDTH'(E_PER_CCE) << trial_i.al_log2;
      k_one_q <= K_WIDTH'(trial_i.payload_size) + K_WIDTH'(CRC_LENGTH);
    end
  end

  // Stage two: mother code length
  logic [3:0] n_limited;

  assign n_limited = rr_code_log2(e_one_q, k_one_q);

  plw_trial_t trial_two_q;
  logic [E_WIDTH-1:0] e_two_q;
  logic [K_WIDTH-1:0] k_two_q;
  logic [3:0] n_two_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      trial_two_q <= trial_one_q;
      e_two_q <= e_one_q;
      k_two_q <= k_one_q;
      n_two_q <= n_limited;
    end
  end

  // Stage three: rate-matching mode
  size_t size_two;
  plw_rr_mode_e mode_two;

  assign size_two = size_t'(1'b1) << n_two_q;
  assign mode_two = rr_mode(e_two_q, k_two_q, n_two_q);

  plw_trial_t trial_three_q;
  plw_rr_mode_e mode_three_q;
  logic [E_WIDTH-1:0] e_three_q;
  logic [K_WIDTH-1:0] k_three_q;
  logic [3:0] n_three_q;
  size_t size_three_q;
  position_t gap_three_q;
  logic wide_gap_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      trial_three_q <= trial_two_q;
      mode_three_q <= mode_two;
      e_three_q <= e_two_q;
      k_three_q <= k_two_q;
      n_three_q <= n_two_q;
      size_three_q <= size_two;
      gap_three_q <= position_t'(size_two - size_t'(e_two_q));
      wide_gap_q <= (wide_t'(e_two_q) << 2) >= wide_t'(3) * wide_t'(size_two);
    end
  end

  // Stage four: row counts and pre-frozen thresholds
  plw_rr_code_t code_four;
  position_t offset;
  logic [E_WIDTH-1:0] end_position;
  position_t low_wide;
  position_t low_narrow;
  position_t block_base;

  always_comb begin
    code_four = '0;
    code_four.trial = trial_three_q;
    code_four.mode = mode_three_q;
    code_four.n_log2 = n_three_q;
    code_four.k = k_three_q;
    code_four.e = e_three_q;

    offset = (mode_three_q == MODE_PUNCTURING) ? gap_three_q : '0;
    code_four.fill_rows = offset[4+:CTX_ROW_WIDTH];
    code_four.fill_lanes = offset[3:0];

    code_four.beats = ROW_COUNT_WIDTH'((e_three_q + E_WIDTH'(LLRS_PER_BEAT - 1)) >> 4);
    if (mode_three_q == MODE_REPETITION) begin
      code_four.rows = code_four.beats;
    end else begin
      code_four.rows = ROW_COUNT_WIDTH'(size_three_q >> 4);
    end

    end_position = (mode_three_q == MODE_PUNCTURING) ? E_WIDTH'(size_three_q) : e_three_q;
    code_four.end_row = ROW_COUNT_WIDTH'(end_position >> 4);
    code_four.end_lane = end_position[3:0];

    // Thresholds in the 512-position frame, so no compare depends on N
    block_base = (mode_three_q == MODE_PUNCTURING) ? gap_three_q : position_t'(e_three_q);
    code_four.block_threshold = block_base << (4'(N_MAX_LOG2) - n_three_q);

    low_wide = position_t'((wide_t'(3) * wide_t'(size_three_q) - (wide_t'(e_three_q) << 1)
        + wide_t'(3)) >> 2);
    low_narrow = position_t'((wide_t'(9) * wide_t'(size_three_q) - (wide_t'(e_three_q) << 2)
        + wide_t'(15)) >> 4);
    if (mode_three_q == MODE_PUNCTURING) begin
      code_four.low_threshold = wide_gap_q ? low_wide : low_narrow;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      code_o <= code_four;
    end
  end

  // Valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      bank_q  <= '0;
      valid_o <= 1'b0;
      bank_o  <= 1'b0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
      bank_q  <= {bank_q[1:0], bank_i};
      valid_o <= valid_q[2];
      bank_o  <= bank_q[2];
    end
  end

  // Assertions
  plw_rate_recover_params_payload_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_i |-> trial_i.payload_size >= 8'(PAYLOAD_MIN)
                   && trial_i.payload_size <= 8'(PAYLOAD_MAX));
  plw_rate_recover_params_k_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_q[0] |-> E_WIDTH'(k_one_q) <= e_one_q);
  plw_rate_recover_params_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o |-> 10'(code_o.rows) <= (10'd8 << (code_o.n_log2 - 4'd4)));
  // Idle in reset, past the power-up edge
  plw_rate_recover_params_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !valid_o);

endmodule
