// Plaster-WUS shared definitions

package plw_pkg;

  // Block sizes
  localparam int unsigned NUM_CORESETS = 3;
  localparam int unsigned NUM_SEARCH_SPACES = 10;
  localparam int unsigned NUM_SIZE_CLASSES = 16;
  localparam int unsigned NUM_CELLS = 4;
  localparam int unsigned NUM_RNTIS = 8;
  localparam int unsigned NUM_FIELDS = 4;
  localparam int unsigned NUM_LEVELS = 5;
  localparam int unsigned MAX_DECODES = 64;
  localparam int unsigned MAX_RAW_CANDIDATES = 96;
  localparam int unsigned MAX_CANDIDATES_PER_LEVEL = 8;
  localparam int unsigned LIST_SIZE_MAX = 8;
  localparam int unsigned HISTORY_DEPTH = 4;
  localparam int unsigned WAKE_FIFO_DEPTH = 4;
  localparam int unsigned MAX_GROUPS = 45;
  localparam int unsigned MAX_CCES = 135;
  localparam int unsigned MAX_SHIFT_INDEX = 274;

  // Polar code sizes
  localparam int unsigned N_MAX_LOG2 = 9;
  localparam int unsigned N_MAX = 512;
  localparam int unsigned N_MIN_LOG2 = 5;
  localparam int unsigned CRC_LENGTH = 24;
  localparam int unsigned PAYLOAD_MIN = 12;
  localparam int unsigned PAYLOAD_MAX = 140;
  localparam int unsigned K_MAX = PAYLOAD_MAX + CRC_LENGTH;
  localparam int unsigned E_PER_CCE = 108;

  // Soft values
  localparam int unsigned LLR_WIDTH = 8;
  localparam int unsigned LLRS_PER_BEAT = 16;
  localparam int unsigned LLR_BEAT_WIDTH = LLR_WIDTH * LLRS_PER_BEAT;
  localparam int unsigned LLR_ADDR_BITS = 10;
  localparam int unsigned CTX_ROWS = N_MAX / LLRS_PER_BEAT;
  localparam int unsigned CTX_ROW_WIDTH = $clog2(CTX_ROWS);
  localparam int unsigned PM_WIDTH = 12;

  // Bus widths
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;
  localparam int unsigned AXI_ADDR_BITS = 32;
  localparam int unsigned AXI_DATA_WIDTH = 64;
  localparam int unsigned AXI_ID_BITS = 4;
  localparam int unsigned RECORD_BEATS = 8;
  localparam int unsigned RING_PTR_WIDTH = 16;

  // Decoder cores and the trial context pool
  localparam int unsigned DEC_CORES_MAX = 2;
  localparam int unsigned NUM_CONTEXTS = 4;
  localparam int unsigned CTX_IDX_WIDTH = $clog2(NUM_CONTEXTS);

  // Command banks of the skip controller
  localparam int unsigned NUM_OCC_BANKS = 2;
  localparam int unsigned OCC_BANK_WIDTH = $clog2(NUM_OCC_BANKS);

  // Scalar fields
  typedef logic [7:0] occ_tag_t;
  typedef logic [OCC_BANK_WIDTH-1:0] occ_bank_t;
  typedef logic [7:0] epoch_t;
  typedef logic [6:0] slot_t;
  typedef logic [6:0] cand_idx_t;
  typedef logic [7:0] cce_t;
  typedef logic [2:0] al_log2_t;
  typedef logic [3:0] class_idx_t;
  typedef logic [NUM_SIZE_CLASSES-1:0] class_mask_t;
  typedef logic [1:0] cell_idx_t;
  typedef logic [NUM_CELLS-1:0] cell_mask_t;
  typedef logic [2:0] n_ci_t;
  typedef logic [1:0] core_count_t;
  typedef logic [CTX_IDX_WIDTH-1:0] ctx_idx_t;
  typedef logic [3:0] ss_idx_t;
  typedef logic [NUM_SEARCH_SPACES-1:0] ss_mask_t;
  typedef logic [NUM_RNTIS-1:0] rnti_mask_t;
  typedef logic [2:0] rnti_idx_t;
  typedef logic [15:0] rnti_t;
  typedef logic [7:0] payload_len_t;
  typedef logic [30:0] c_init_t;
  typedef logic [PM_WIDTH-1:0] pm_t;
  typedef logic signed [LLR_WIDTH-1:0] llr_t;
  typedef logic [LLR_ADDR_BITS-1:0] llr_addr_t;
  typedef logic [RING_PTR_WIDTH-1:0] ring_ptr_t;
  typedef logic [K_MAX-1:0] info_bits_t;

  // Candidate dispositions, as written in the summary table
  typedef enum logic [3:0] {
    DISP_NONE = 4'd0,
    DISP_HIT = 4'd1,
    DISP_CRC_FAIL = 4'd2,
    DISP_EARLY_STOP = 4'd3,
    DISP_DUPLICATE = 4'd4,
    DISP_INFEASIBLE = 4'd5,
    DISP_FOUND = 4'd6,
    DISP_BUDGET = 4'd7,
    DISP_WINDOW = 4'd8,
    DISP_ABORTED = 4'd9
  } plw_disp_e;

  typedef enum logic [1:0] {
    OCC_OK = 2'd0,
    OCC_CMD_ERROR = 2'd1,
    OCC_FLUSHED = 2'd2,
    OCC_ABORTED = 2'd3
  } plw_occ_status_e;

  typedef enum logic [3:0] {
    CMD_ERR_NONE = 4'd0,
    CMD_ERR_CORESET_DISABLED = 4'd1,
    CMD_ERR_SET_NOT_ON_CORESET = 4'd2,
    CMD_ERR_FOOTPRINT = 4'd3,
    CMD_ERR_SLOT_RANGE = 4'd4,
    CMD_ERR_EMPTY_MASK = 4'd5,
    CMD_ERR_RAW_LIMIT = 4'd6,
    CMD_ERR_CANDIDATE_LIMIT = 4'd7,
    CMD_ERR_CELL_MASK = 4'd8
  } plw_cmd_error_e;

  typedef enum logic [4:0] {
    CFG_ERR_NONE = 5'd0,
    CFG_ERR_LIST_SIZE = 5'd1,
    CFG_ERR_CORESET_EMPTY = 5'd2,
    CFG_ERR_DURATION = 5'd3,
    CFG_ERR_BUNDLE_SIZE = 5'd4,
    CFG_ERR_INTERLEAVER_SIZE = 5'd5,
    CFG_ERR_INTERLEAVER_C = 5'd6,
    CFG_ERR_SHIFT_INDEX = 5'd7,
    CFG_ERR_SET_CORESET = 5'd8,
    CFG_ERR_CANDIDATE_COUNT = 5'd9,
    CFG_ERR_PAYLOAD_SIZE = 5'd10,
    CFG_ERR_CLASS_RNTI = 5'd11,
    CFG_ERR_PS_RNTI = 5'd12,
    CFG_ERR_FIELD = 5'd13,
    CFG_ERR_WAKE_POSITION = 5'd14,
    CFG_ERR_PENDING = 5'd15,
    CFG_ERR_CELL_NCI_ZERO = 5'd16,
    CFG_ERR_CELL_NCI_DUP = 5'd17,
    CFG_ERR_SET_CELL_COMMON = 5'd18,
    CFG_ERR_SET_CELL_UNCONFIGURED = 5'd19,
    CFG_ERR_CELL_CLASS = 5'd20,
    CFG_ERR_CIF_POSITION = 5'd21,
    CFG_ERR_CORES = 5'd22,
    CFG_ERR_SET_CELL_WAKE = 5'd23
  } plw_cfg_error_e;

  typedef enum logic [1:0] {
    RES_HIT = 2'd0,
    RES_CRC_FAIL = 2'd1,
    RES_EARLY_STOP = 2'd2,
    RES_ABORTED = 2'd3
  } plw_result_e;

  typedef enum logic [1:0] {
    CAND_NORMAL = 2'd0,
    CAND_DUPLICATE = 2'd1,
    CAND_INFEASIBLE = 2'd2
  } plw_cand_kind_e;

  typedef enum logic [1:0] {
    ITEM_DCI = 2'd0,
    ITEM_SUMMARY = 2'd1,
    ITEM_DEFAULT = 2'd2
  } plw_item_kind_e;

  typedef enum logic [7:0] {
    REC_DCI = 8'h01,
    REC_SUMMARY = 8'h02
  } plw_record_type_e;

  // Configuration
  typedef struct packed {
    logic enable;
    logic [5:0] num_groups;
    logic [1:0] duration;
    logic interleaved;
    logic [2:0] bundle_size;
    logic [2:0] interleaver_size;
    logic [8:0] shift_index;
    logic scrambling_id_valid;
    logic [15:0] scrambling_id;
  } plw_coreset_cfg_t;

  typedef struct packed {
    logic enable;
    logic [1:0] coreset;
    logic common;
    logic wake_up;
    class_mask_t class_mask;
    rnti_mask_t rnti_mask;
    logic [NUM_LEVELS-1:0][3:0] num_candidates;
  } plw_search_space_cfg_t;

  // Cross-carrier entry c (1 to 3) of a search space set
  typedef struct packed {
    logic configured;
    class_mask_t class_mask;
    logic [NUM_LEVELS-1:0][3:0] num_candidates;
  } plw_ss_cell_cfg_t;

  // Scheduled cell entry c (1 to 3); entry 0 is the scheduling cell with n_CI 0
  typedef struct packed {
    logic configured;
    n_ci_t n_ci;
  } plw_cell_cfg_t;

  typedef struct packed {
    logic [7:0] offset;
    logic [5:0] width;
  } plw_field_cfg_t;

  typedef struct packed {
    payload_len_t payload_size;
    rnti_mask_t rnti_mask;
    plw_field_cfg_t [NUM_FIELDS-1:0] fields;
    logic [7:0] wake_position;
    logic [2:0] dormancy_bits;
    logic cif_valid;
    logic [7:0] cif_position;
  } plw_class_cfg_t;

  typedef struct packed {
    logic enable;
    logic ps_rnti;
    rnti_t value;
  } plw_rnti_cfg_t;

  typedef struct packed {
    logic enable;
    logic [3:0] budget;
    logic default_wake;
  } plw_wake_cfg_t;

  typedef struct packed {
    logic [1:0] numerology;
    logic [3:0] list_size;
    core_count_t cores;
    logic [9:0] cell_id;
    rnti_t c_rnti;
    plw_wake_cfg_t wake;
    plw_cell_cfg_t [NUM_CELLS-1:1] sched_cell;
    plw_coreset_cfg_t [NUM_CORESETS-1:0] coreset;
    plw_search_space_cfg_t [NUM_SEARCH_SPACES-1:0] search_space;
    plw_ss_cell_cfg_t [NUM_SEARCH_SPACES-1:0][NUM_CELLS-1:1] ss_cell;
    plw_class_cfg_t [NUM_SIZE_CLASSES-1:0] size_class;
    plw_rnti_cfg_t [NUM_RNTIS-1:0] rnti;
  } plw_cfg_t;

  // Controls that act at once rather than at a commit
  typedef struct packed {
    logic [AXI_ADDR_BITS-1:6] base;
    logic [3:0] size_log2;
    ring_ptr_t read_ptr;
  } plw_ring_cfg_t;

  typedef struct packed {
    logic force_clock;
    logic [7:0] holdoff;
  } plw_clock_ctrl_t;

  // Occasion command and queue entry
  typedef struct packed {
    occ_tag_t tag;
    slot_t slot;
    logic [1:0] coreset;
    ss_mask_t search_space_mask;
    cell_mask_t cell_mask;
    llr_addr_t llr_base;
    logic wake_occasion;
    logic window_last;
    logic [7:0] window_tag;
  } plw_occ_cmd_t;

  typedef struct packed {
    logic marker;
    logic wake_changed;
    logic flushed;
    plw_occ_cmd_t cmd;
  } plw_queue_entry_t;

  // CORESET geometry as the fetch uses it
  typedef struct packed {
    logic [5:0] num_groups;
    logic [1:0] duration;
    logic interleaved;
    logic [2:0] bundle_size;
    logic [2:0] interleaver_size;
    logic [8:0] shift_index;
    logic [9:0] row_stride;
    cce_t num_cces;
  } plw_geom_t;

  // Candidate list entry, generator to skip controller
  typedef struct packed {
    cand_idx_t raw_idx;
    plw_cand_kind_e kind;
    cand_idx_t dup_of;
    ss_idx_t ss_idx;
    ss_mask_t ss_mask;
    cell_idx_t cell_entry;
    cell_mask_t cell_mask;
    al_log2_t al_log2;
    logic [2:0] m;
    class_idx_t size_class;
    cce_t first_cce;
    rnti_mask_t rnti_mask;
    logic ue_scrambling;
    logic wake;
  } plw_cand_t;

  // Occasion information, sent after the occasion's candidate list
  typedef struct packed {
    plw_occ_cmd_t cmd;
    epoch_t epoch;
    plw_occ_status_e status;
    plw_cmd_error_e error;
    logic hist_clear;
    cand_idx_t raw_count;
    cand_idx_t distinct_count;
    plw_geom_t geom;
    c_init_t c_init_common;
    c_init_t c_init_ue;
    logic [1:0] list_log2;
    core_count_t cores;
    n_ci_t [NUM_CELLS-1:0] n_ci;
    plw_class_cfg_t [NUM_SIZE_CLASSES-1:0] size_class;
    plw_rnti_cfg_t [NUM_RNTIS-1:0] rnti;
    plw_wake_cfg_t wake;
  } plw_occ_info_t;

  // Trial descriptor, skip controller through the front to the decoder
  typedef struct packed {
    logic release_only;
    occ_tag_t occ_tag;
    occ_bank_t occ_bank;
    cand_idx_t cand_idx;
    plw_geom_t geom;
    llr_addr_t llr_base;
    cce_t first_cce;
    al_log2_t al_log2;
    c_init_t c_init;
    payload_len_t payload_size;
    logic [1:0] list_log2;
    logic one_core;
    rnti_mask_t rnti_mask;
    rnti_t [NUM_RNTIS-1:0] rnti_value;
  } plw_trial_t;

  // Front stream: sixteen LLRs in transmit order, llr[0] first
  typedef struct packed {
    llr_t [LLRS_PER_BEAT-1:0] llr;
    logic [4:0] count;
    logic last;
  } plw_llr_beat_t;

  // Trial context as handed to the decoder
  typedef struct packed {
    plw_trial_t trial;
    logic [3:0] n_log2;
    logic [7:0] k;
    logic [N_MAX-1:0] frozen;
  } plw_ctx_info_t;

  // Decoder outcome, in issue order
  typedef struct packed {
    occ_tag_t occ_tag;
    cand_idx_t cand_idx;
    plw_result_e result;
    rnti_idx_t rnti_idx;
    pm_t metric;
    info_bits_t bits;
  } plw_outcome_t;

  // Report item, skip controller to DCI extractor, in record order
  typedef struct packed {
    plw_item_kind_e kind;
    occ_tag_t occ_tag;
    epoch_t epoch;
    slot_t slot;
    logic [7:0] window_tag;
    logic wake_occasion;
    logic window_last;
    cell_mask_t cmd_cell_mask;
    // DCI items
    cand_idx_t cand_idx;
    ss_idx_t ss_idx;
    ss_mask_t ss_mask;
    cell_mask_t cell_mask;
    al_log2_t al_log2;
    logic [2:0] m;
    cce_t first_cce;
    class_idx_t size_class;
    payload_len_t payload_size;
    rnti_idx_t rnti_idx;
    rnti_t rnti_value;
    pm_t metric;
    info_bits_t bits;
    plw_field_cfg_t [NUM_FIELDS-1:0] fields;
    logic cif_valid;
    logic [7:0] cif_position;
    n_ci_t [NUM_CELLS-1:0] n_ci;
    logic wake_hit;
    logic [7:0] wake_position;
    logic [2:0] dormancy_bits;
    // Default decisions
    logic default_wake;
    // Summary items
    plw_occ_status_e status;
    plw_cmd_error_e error;
    cand_idx_t raw_count;
    cand_idx_t decoded_count;
    cand_idx_t hit_count;
    plw_disp_e [MAX_RAW_CANDIDATES-1:0] disposition;
  } plw_item_t;

  typedef logic [RECORD_BEATS-1:0][AXI_DATA_WIDTH-1:0] plw_record_t;

  // Port structs: APB4 slave
  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [APB_ADDR_WIDTH-1:0] paddr;
    logic [APB_DATA_WIDTH-1:0] pwdata;
    logic [APB_DATA_WIDTH/8-1:0] pstrb;
    logic [2:0] pprot;
  } plw_apb_req_t;

  typedef struct packed {
    logic pready;
    logic [APB_DATA_WIDTH-1:0] prdata;
    logic pslverr;
  } plw_apb_rsp_t;

  // Port structs: LLR buffer read port
  typedef struct packed {
    logic en;
    llr_addr_t addr;
  } plw_llr_req_t;

  typedef struct packed {
    logic [LLR_BEAT_WIDTH-1:0] data;
  } plw_llr_rsp_t;

  // Port structs: AXI4 write master
  typedef struct packed {
    logic [AXI_ID_BITS-1:0] id;
    logic [AXI_ADDR_BITS-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } plw_axi_aw_t;

  typedef struct packed {
    logic [AXI_DATA_WIDTH-1:0] data;
    logic [AXI_DATA_WIDTH/8-1:0] strb;
    logic last;
  } plw_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_BITS-1:0] id;
    logic [1:0] resp;
  } plw_axi_b_t;

  typedef struct packed {
    logic aw_valid;
    plw_axi_aw_t aw;
    logic w_valid;
    plw_axi_w_t w;
    logic b_ready;
  } plw_axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    plw_axi_b_t b;
  } plw_axi_rsp_t;

  // Port structs: power controller sideband
  typedef struct packed {
    logic valid;
    logic wake;
    logic [4:0] dormancy;
    logic dormancy_valid;
    logic [7:0] window_tag;
    logic from_hit;
  } plw_pwr_req_t;

  typedef struct packed {
    logic ready;
  } plw_pwr_rsp_t;

  // Register map, byte addresses
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_INT_STATUS = 12'h00C;
  localparam logic [11:0] REG_INT_ENABLE = 12'h010;
  localparam logic [11:0] REG_CFG_ERROR = 12'h014;
  localparam logic [11:0] REG_LLR_RELEASE = 12'h018;
  localparam logic [11:0] REG_QUEUE_STATUS = 12'h01C;
  localparam logic [11:0] REG_CMD0 = 12'h020;
  localparam logic [11:0] REG_CMD1 = 12'h024;
  localparam logic [11:0] REG_CMD_PUSH = 12'h02C;
  localparam logic [11:0] REG_RING_BASE = 12'h040;
  localparam logic [11:0] REG_RING_SIZE = 12'h044;
  localparam logic [11:0] REG_RING_RD_PTR = 12'h048;
  localparam logic [11:0] REG_RING_WR_PTR = 12'h04C;
  localparam logic [11:0] REG_AXI_ERROR = 12'h050;
  localparam logic [11:0] REG_CLK_CTRL = 12'h054;
  localparam logic [11:0] REG_CNT_OCCASIONS = 12'h060;
  localparam logic [11:0] REG_CNT_TRIALS = 12'h064;
  localparam logic [11:0] REG_CNT_HITS = 12'h068;
  localparam logic [11:0] REG_CNT_DECISIONS = 12'h06C;
  localparam logic [11:0] REG_GLOBAL = 12'h100;
  localparam logic [11:0] REG_C_RNTI = 12'h104;
  localparam logic [11:0] REG_WAKE_CTRL = 12'h108;
  localparam logic [11:0] REG_CELL_BASE = 12'h110;
  localparam logic [11:0] REG_CORESET_BASE = 12'h140;
  localparam logic [11:0] REG_SEARCH_SPACE_BASE = 12'h200;
  localparam logic [11:0] REG_RNTI_BASE = 12'h380;
  localparam logic [11:0] REG_CLASS_BASE = 12'h400;
  localparam logic [11:0] REG_SS_CELL_BASE = 12'h600;
  localparam int unsigned CELL_STRIDE = 4;
  localparam int unsigned CORESET_STRIDE = 16;
  localparam int unsigned SEARCH_SPACE_STRIDE = 16;
  localparam int unsigned CLASS_STRIDE = 32;
  localparam int unsigned RNTI_STRIDE = 4;
  localparam int unsigned SS_CELL_SET_STRIDE = 32;
  localparam int unsigned SS_CELL_STRIDE = 8;
  localparam logic [31:0] BLOCK_ID = 32'h504C_5701;

  // Interrupt bits
  localparam int unsigned INT_OCC_DONE = 0;
  localparam int unsigned INT_LLR_RELEASE = 1;
  localparam int unsigned INT_QUEUE_OVERFLOW = 2;
  localparam int unsigned INT_CFG_ERROR = 3;
  localparam int unsigned INT_AXI_ERROR = 4;
  localparam int unsigned INT_RING_FULL = 5;
  localparam int unsigned INT_WAKE = 6;
  localparam int unsigned NUM_INTERRUPTS = 7;

endpackage
