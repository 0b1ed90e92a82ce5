// Decoder path types

package plw_dec_pkg;

  import plw_pkg::*;

  // Sizes
  localparam int unsigned STAGES = N_MAX_LOG2;
  localparam int unsigned LANES = LLRS_PER_BEAT;
  localparam int unsigned LANE_LOG2 = $clog2(LANES);
  localparam int unsigned PATH_WIDTH = $clog2(LIST_SIZE_MAX);
  localparam int unsigned COUNT_WIDTH = PATH_WIDTH + 1;
  localparam int unsigned CAND_WIDTH = PATH_WIDTH + 1;
  localparam int unsigned MAG_WIDTH = LLR_WIDTH - 1;
  localparam int unsigned SUM_WIDTH = MAG_WIDTH + N_MAX_LOG2 - 1;
  localparam int unsigned RANKED = LIST_SIZE_MAX;
  localparam int unsigned POS_WIDTH = N_MAX_LOG2 + 1;
  localparam int unsigned SPECIAL_MAX_LOG2 = 4;
  localparam int unsigned REP_MAX_LOG2 = 5;
  localparam int unsigned ROW_SELECT_WIDTH = N_MAX_LOG2 - 1 - LANE_LOG2;
  localparam int unsigned SYNDROME_WIDTH = CRC_LENGTH;

  typedef logic [3:0] stage_t;
  typedef logic [PATH_WIDTH-1:0] path_t;
  typedef logic [COUNT_WIDTH-1:0] path_count_t;
  typedef logic [CAND_WIDTH-1:0] cand_t;
  typedef logic [7:0] bit_idx_t;
  typedef logic [MAG_WIDTH-1:0] mag_t;
  typedef logic [SUM_WIDTH-1:0] sum_t;
  typedef logic [LANE_LOG2-1:0] lane_t;
  typedef logic [ROW_SELECT_WIDTH-1:0] row_t;
  typedef logic [LANES-1:0] lane_mask_t;
  typedef llr_t [LANES-1:0] llr_row_t;
  typedef logic [SYNDROME_WIDTH-1:0] syndrome_t;

  // Schedule instructions, one per step or node
  typedef enum logic [2:0] {
    OP_F = 3'd0,
    OP_G = 3'd1,
    OP_RATE0 = 3'd2,
    OP_RATE1 = 3'd3,
    OP_REP = 3'd4,
    OP_SPC = 3'd5,
    OP_END = 3'd6
  } plw_dec_op_e;

  typedef struct packed {
    plw_dec_op_e op;
    stage_t stage;
    stage_t up_stage;
    logic last;
    bit_idx_t k_start;
  } plw_dec_instr_t;

  // Decoder to CRC check events, in decode order
  typedef enum logic [1:0] {
    EV_PERM   = 2'd0,
    EV_BITS   = 2'd1,
    EV_FINISH = 2'd2
  } plw_dec_event_e;

  typedef struct packed {
    plw_dec_event_e kind;
    path_count_t paths;
    path_t [LIST_SIZE_MAX-1:0] parent;
    logic [LANE_LOG2:0] bit_count;
    bit_idx_t k_start;
    lane_mask_t [LIST_SIZE_MAX-1:0] bits;
  } plw_dec_event_t;

  typedef struct packed {
    plw_result_e result;
    path_t winner;
    rnti_idx_t rnti_idx;
  } plw_dec_crc_result_t;

endpackage
