// Rate recovery internal types

package plw_rate_recover_pkg;

  import plw_pkg::*;

  // Sizes
  localparam int unsigned ACC_WIDTH = LLR_WIDTH + 3;
  localparam int unsigned E_WIDTH = 11;
  localparam int unsigned ROW_COUNT_WIDTH = 7;
  localparam int unsigned POSITION_WIDTH = N_MAX_LOG2;
  localparam int unsigned BLOCK_WIDTH = 5;
  localparam int unsigned K_WIDTH = 9;
  localparam int unsigned CTX_ADDR_WIDTH = CTX_IDX_WIDTH + CTX_ROW_WIDTH;
  localparam int unsigned PI_WIDTH = 8;
  localparam int unsigned PI_ADDR_WIDTH = 8;
  localparam logic signed [LLR_WIDTH-1:0] LLR_MAX = 8'sd127;
  localparam logic signed [LLR_WIDTH-1:0] LLR_MIN = -8'sd127;

  typedef logic signed [ACC_WIDTH-1:0] acc_t;
  typedef acc_t [LLRS_PER_BEAT-1:0] acc_row_t;
  typedef llr_t [LLRS_PER_BEAT-1:0] llr_row_t;
  typedef logic [POSITION_WIDTH-1:0] position_t;

  typedef enum logic [1:0] {
    MODE_REPETITION = 2'd0,
    MODE_PUNCTURING = 2'd1,
    MODE_SHORTENING = 2'd2
  } plw_rr_mode_e;

  // Code parameters of one trial
  typedef struct packed {
    plw_trial_t trial;
    plw_rr_mode_e mode;
    logic [3:0] n_log2;
    logic [K_WIDTH-1:0] k;
    logic [E_WIDTH-1:0] e;
    logic [CTX_ROW_WIDTH-1:0] fill_rows;
    logic [3:0] fill_lanes;
    logic [ROW_COUNT_WIDTH-1:0] rows;
    logic [ROW_COUNT_WIDTH-1:0] beats;
    logic [ROW_COUNT_WIDTH-1:0] end_row;
    logic [3:0] end_lane;
    position_t block_threshold;
    position_t low_threshold;
  } plw_rr_code_t;

  localparam int unsigned CODE_WIDTH = 15;

  typedef logic [CODE_WIDTH-1:0] code_wide_t;

  function automatic logic [3:0] rr_bit_length(code_wide_t value);
    logic [3:0] length;
    length = '0;
    for (int unsigned i = 0; i < CODE_WIDTH; i++) begin
      if (value[i]) begin
        length = 4'(i + 1);
      end
    end
    return length;
  endfunction

  // Mother code length, TS 38.212 section 5.3.1
  function automatic logic [3:0] rr_code_log2(logic [E_WIDTH-1:0] e, logic [K_WIDTH-1:0] k);
    logic [3:0] ceil_log2_e;
    logic [3:0] n_first;
    logic [3:0] n_second;
    logic [3:0] n_limited;
    code_wide_t e_eight;
    code_wide_t e_nine;
    code_wide_t half_power_nine;
    logic near_power;

    ceil_log2_e = rr_bit_length(code_wide_t'(e) - code_wide_t'(1'b1));
    e_eight = code_wide_t'(e) << 3;
    e_nine = e_eight + code_wide_t'(e);
    half_power_nine = (code_wide_t'(4'd9) << ceil_log2_e) >> 1;
    near_power = (e_eight <= half_power_nine) && ((code_wide_t'(k) << 4) < e_nine);
    n_first = near_power ? ceil_log2_e - 4'd1 : ceil_log2_e;
    n_second = rr_bit_length(code_wide_t'(k) - code_wide_t'(1'b1)) + 4'd3;
    n_limited = 4'(N_MAX_LOG2);
    if (n_first < n_limited) begin
      n_limited = n_first;
    end
    if (n_second < n_limited) begin
      n_limited = n_second;
    end
    if (n_limited < 4'(N_MIN_LOG2)) begin
      n_limited = 4'(N_MIN_LOG2);
    end
    return n_limited;
  endfunction

  // Rate-matching mode, TS 38.212 section 5.4.1
  function automatic plw_rr_mode_e rr_mode(logic [E_WIDTH-1:0] e, logic [K_WIDTH-1:0] k,
                                           logic [3:0] n_log2);
    code_wide_t size;
    size = code_wide_t'(1'b1) << n_log2;
    if (code_wide_t'(e) >= size) begin
      return MODE_REPETITION;
    end
    if ((code_wide_t'(k) << 4) <= (code_wide_t'(e) << 3) - code_wide_t'(e)) begin
      return MODE_PUNCTURING;
    end
    return MODE_SHORTENING;
  endfunction

  // Clip an accumulator to the LLR range
  function automatic llr_t rr_clip(acc_t value);
    if (value > acc_t'(LLR_MAX)) begin
      return LLR_MAX;
    end
    if (value < acc_t'(LLR_MIN)) begin
      return LLR_MIN;
    end
    return llr_t'(value);
  endfunction

endpackage
