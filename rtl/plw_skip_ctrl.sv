// History and skip controller

module plw_skip_ctrl
  import plw_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                cand_valid_i,
  input  plw_cand_t           cand_i,
  output logic                cand_ready_o,
  input  logic                occ_valid_i,
  input  plw_occ_info_t       occ_i,
  output logic                occ_ready_o,
  output logic                trial_valid_o,
  output plw_trial_t          trial_o,
  input  logic                trial_ready_i,
  input  logic                outcome_valid_i,
  input  plw_outcome_t        outcome_i,
  output logic                outcome_ready_o,
  output logic                item_valid_o,
  output plw_item_t           item_o,
  input  logic                item_ready_i,
  input  logic          [2:0] wake_free_i,
  input  logic                abort_valid_i,
  input  occ_tag_t            abort_tag_i,
  output logic                dec_abort_valid_o,
  output logic [NUM_OCC_BANKS-1:0] dec_aborted_o,
  output logic                trial_done_o,
  output logic                trial_hit_o
);

  localparam int unsigned NUM_BANKS = NUM_OCC_BANKS;
  localparam int unsigned KEY_WIDTH = $bits(ss_idx_t) + $bits(al_log2_t) + 3;
  // Size for every trial between issue and outcome with two cores: three in the fetch, one in
  // the descrambler, two accumulator banks, four contexts (a core decodes in place), two merge
  // entries per core and the merge's output register make 15. Keep it a power of two.
  localparam int unsigned INFLIGHT_DEPTH = 16;
  localparam int unsigned INFLIGHT_COUNT_WIDTH = $clog2(INFLIGHT_DEPTH + 1);
  localparam int unsigned RAM_DEPTH = NUM_BANKS * MAX_RAW_CANDIDATES;
  localparam int unsigned RAM_ADDR_WIDTH = $clog2(RAM_DEPTH);

  typedef enum logic [2:0] {
    BANK_FREE,
    BANK_LOADING,
    BANK_READY,
    BANK_ISSUING,
    BANK_ISSUED,
    BANK_DRAINING
  } bank_state_e;

  typedef enum logic [3:0] {
    ISSUE_IDLE,
    ISSUE_NORMAL,
    ISSUE_WAKE_OPEN,
    ISSUE_WAKE_CLOSE,
    ISSUE_WAKE_TRY,
    ISSUE_WAKE_WAIT,
    ISSUE_WAKE_END,
    ISSUE_RELEASE,
    ISSUE_LAST,
    ISSUE_DONE
  } issue_state_e;

  typedef struct packed {
    logic      bank;
    logic      wake;
    plw_cand_t cand;
  } inflight_t;

  // Bank storage
  bank_state_e bank_state_q[NUM_BANKS];
  logic load_ptr_q;
  logic issue_ptr_q;
  logic retire_ptr_q;

  logic [NUM_BANKS-1:0] bank_clear;
  logic [NUM_BANKS-1:0] bank_drained;
  logic [NUM_BANKS-1:0] bank_cand_valid;
  logic [NUM_BANKS-1:0] bank_occ_valid;
  logic [NUM_BANKS-1:0] bank_abort;
  logic [NUM_BANKS-1:0] bank_issue_valid;
  logic [NUM_BANKS-1:0] bank_result_valid;
  logic [NUM_BANKS-1:0] bank_skip_valid;
  cand_idx_t issue_idx;
  cand_idx_t result_idx;
  plw_disp_e result_disp;
  plw_disp_e skip_disp;

  plw_occ_info_t bank_occ[NUM_BANKS];
  logic [NUM_BANKS-1:0] bank_aborted;
  logic [NUM_BANKS-1:0] bank_wake_command;
  plw_disp_e [MAX_RAW_CANDIDATES-1:0] bank_disposition[NUM_BANKS];
  logic [MAX_RAW_CANDIDATES-1:0] bank_normal_todo[NUM_BANKS];
  logic [MAX_RAW_CANDIDATES-1:0] bank_wake_todo[NUM_BANKS];
  logic [MAX_RAW_CANDIDATES-1:0][KEY_WIDTH-1:0] bank_key[NUM_BANKS];
  logic [NUM_BANKS-1:0] bank_complete;
  cand_idx_t bank_decoded_count[NUM_BANKS];
  cand_idx_t bank_hit_count[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    plw_skip_ctrl_bank u_bank (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (bank_clear[b]),
      .cand_valid_i   (bank_cand_valid[b]),
      .cand_i         (cand_i),
      .occ_valid_i    (bank_occ_valid[b]),
      .occ_i          (occ_i),
      .abort_i        (bank_abort[b]),
      .issue_valid_i  (bank_issue_valid[b]),
      .issue_idx_i    (issue_idx),
      .result_valid_i (bank_result_valid[b]),
      .result_idx_i   (result_idx),
      .result_disp_i  (result_disp),
      .skip_valid_i   (bank_skip_valid[b]),
      .skip_disp_i    (skip_disp),
      .occ_o          (bank_occ[b]),
      .aborted_o      (bank_aborted[b]),
      .wake_command_o (bank_wake_command[b]),
      .disposition_o  (bank_disposition[b]),
      .normal_todo_o  (bank_normal_todo[b]),
      .wake_todo_o    (bank_wake_todo[b]),
      .key_o          (bank_key[b]),
      .complete_o     (bank_complete[b]),
      .decoded_count_o(bank_decoded_count[b]),
      .hit_count_o    (bank_hit_count[b])
    );
  end

  // Candidate store
  logic ram_write;
  logic [RAM_ADDR_WIDTH-1:0] ram_write_addr;
  plw_cand_t ram_write_data;
  logic ram_read;
  logic [RAM_ADDR_WIDTH-1:0] ram_read_addr;
  plw_cand_t ram_read_data;

  plw_ram_1r1w #(
    .DEPTH(RAM_DEPTH),
    .WIDTH($bits(plw_cand_t))
  ) u_cand_ram (
    .clk_i         (clk_i),
    .write_enable_i(ram_write),
    .write_addr_i  (ram_write_addr),
    .write_data_i  (ram_write_data),
    .read_enable_i (ram_read),
    .read_addr_i   (ram_read_addr),
    .read_data_o   (ram_read_data)
  );

  function automatic logic [RAM_ADDR_WIDTH-1:0] ram_addr(logic bank, cand_idx_t idx);
    return bank ? RAM_ADDR_WIDTH'(idx) + RAM_ADDR_WIDTH'(MAX_RAW_CANDIDATES) : RAM_ADDR_WIDTH'(idx);
  endfunction

  // Load candidate lists
  logic cand_fire;
  logic occ_fire;
  logic load_open;
  logic reset_done_q;

  // Rise one edge after reset release, so the load readies need no reset net in logic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  assign load_open = reset_done_q && (bank_state_q[load_ptr_q] inside {BANK_FREE, BANK_LOADING});
  assign cand_ready_o = load_open;
  assign occ_ready_o = load_open && !cand_valid_i;
  assign cand_fire = cand_valid_i && cand_ready_o;
  assign occ_fire = occ_valid_i && occ_ready_o;

  assign ram_write = cand_fire;
  assign ram_write_addr = ram_addr(load_ptr_q, cand_i.raw_idx);
  assign ram_write_data = cand_i;

  // Issue state
  issue_state_e issue_state_q;
  issue_state_e issue_state_d;
  logic normal_any;
  cand_idx_t normal_idx;
  logic open_window;
  logic fsm_skip;
  plw_disp_e fsm_skip_disp;
  logic release_load;
  logic issue_start;
  logic issue_finish;
  logic issue_bank;
  logic read_pending_q;
  logic read_bank_q;
  logic read_wake_q;
  logic trial_valid_q;
  plw_trial_t trial_q;
  inflight_t trial_side_q;
  logic trial_fire;
  logic slot_free;
  logic read_fire;
  cand_idx_t read_idx;
  logic read_wake;
  logic pick;
  logic pick_wake;
  logic drop;
  logic pick_valid_q;
  cand_idx_t pick_idx_q;
  logic pick_todo;

  assign issue_bank = issue_ptr_q;

  // In-flight trials, in issue order
  logic [INFLIGHT_COUNT_WIDTH-1:0] inflight_count;
  logic [NUM_BANKS-1:0][INFLIGHT_COUNT_WIDTH-1:0] bank_inflight;
  logic [1:0] wake_inflight;
  logic head_bank;
  logic head_wake;
  plw_cand_t head_cand;
  logic inflight_push;
  logic outcome_fire;

  assign trial_fire = trial_valid_q && trial_ready_i;
  assign inflight_push = trial_fire && !trial_q.release_only;
  assign slot_free = !read_pending_q && !trial_valid_q && (32'(inflight_count) < INFLIGHT_DEPTH);

  // Wake-up decisions owed to the queue
  logic wake_busy;
  logic [2:0] decisions_owed;
  logic decision_room;
  logic item_has_decision;
  logic item_free;

  assign wake_busy = (wake_inflight != '0) || (read_pending_q && read_wake_q) ||
                     (trial_valid_q && trial_side_q.wake);
  assign decisions_owed = 3'(wake_inflight) + 3'(read_pending_q && read_wake_q) +
                          3'(trial_valid_q && trial_side_q.wake) + 3'(item_has_decision);
  assign decision_room = (wake_free_i > decisions_owed);

  // Window tracking
  logic window_valid;
  logic [7:0] window_tag;
  logic window_decided;
  logic window_by_hit;
  logic previous_by_hit;
  logic default_fire;
  logic budget_active_q;
  logic [3:0] tries_q;

  logic window_change;
  logic next_previous_by_hit;
  logic history_any;
  logic history_clear;
  logic history_capture;
  logic next_valid;
  cand_idx_t next_idx;
  logic wake_hit;

  assign window_change = !window_valid || (window_tag != bank_occ[issue_bank].cmd.window_tag);
  assign next_previous_by_hit = window_valid && window_change ? window_by_hit : previous_by_hit;

  plw_skip_ctrl_history u_history (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (history_clear),
    .open_i           (open_window && window_change),
    .open_tag_i       (bank_occ[issue_bank].cmd.window_tag),
    .default_i        (default_fire),
    .hit_valid_i      (wake_hit),
    .hit_key_i        ({head_cand.ss_idx, head_cand.al_log2, head_cand.m}),
    .capture_i        (history_capture),
    .key_i            (bank_key[issue_bank]),
    .wake_todo_i      (bank_wake_todo[issue_bank]),
    .normal_todo_i    (bank_normal_todo[issue_bank]),
    .normal_any_o     (normal_any),
    .normal_idx_o     (normal_idx),
    .history_any_o    (history_any),
    .window_valid_o   (window_valid),
    .window_tag_o     (window_tag),
    .window_decided_o (window_decided),
    .window_by_hit_o  (window_by_hit),
    .previous_by_hit_o(previous_by_hit),
    .next_valid_o     (next_valid),
    .next_idx_o       (next_idx)
  );

  // Default decision requests
  logic default_request;
  logic [7:0] default_window_tag;

  // Issue sequencer
  always_comb begin
    issue_state_d = issue_state_q;
    read_fire = 1'b0;
    read_wake = 1'b0;
    pick = 1'b0;
    pick_wake = 1'b0;
    drop = 1'b0;
    open_window = 1'b0;
    release_load = 1'b0;
    issue_start = 1'b0;
    issue_finish = 1'b0;
    default_request = 1'b0;
    default_window_tag = bank_occ[issue_bank].cmd.window_tag;
    fsm_skip = 1'b0;
    fsm_skip_disp = window_decided ? DISP_WINDOW : DISP_BUDGET;
    case (issue_state_q)
      ISSUE_IDLE: begin
        if (bank_state_q[issue_bank] == BANK_READY) begin
          issue_start   = 1'b1;
          issue_state_d = ISSUE_NORMAL;
        end
      end
      ISSUE_NORMAL: begin
        if (!pick_valid_q) begin
          if (!normal_any) begin
            issue_state_d = ISSUE_WAKE_OPEN;
          end else begin
            pick = 1'b1;
          end
        end else if (!pick_todo || slot_free) begin
          read_fire = pick_todo;
          drop = 1'b1;
        end
      end
      ISSUE_WAKE_OPEN: begin
        if (!bank_wake_command[issue_bank]) begin
          issue_state_d = ISSUE_WAKE_END;
        end else if (!wake_busy) begin
          if (window_valid && window_change && !window_decided) begin
            issue_state_d = ISSUE_WAKE_CLOSE;
          end else begin
            open_window   = 1'b1;
            issue_state_d = ISSUE_WAKE_TRY;
          end
        end
      end
      ISSUE_WAKE_CLOSE: begin
        default_request = decision_room;
        default_window_tag = window_tag;
        if (default_fire) begin
          issue_state_d = ISSUE_WAKE_OPEN;
        end
      end
      ISSUE_WAKE_TRY: begin
        if (bank_aborted[issue_bank] || window_decided || (!pick_valid_q && !next_valid) ||
            (budget_active_q && (tries_q == bank_occ[issue_bank].wake.budget))) begin
          drop = 1'b1;
          issue_state_d = ISSUE_WAKE_END;
        end else if (!pick_valid_q) begin
          pick = 1'b1;
          pick_wake = 1'b1;
        end else if (!pick_todo) begin
          drop = 1'b1;
        end else if (slot_free && decision_room) begin
          read_fire = 1'b1;
          read_wake = 1'b1;
          drop = 1'b1;
          issue_state_d = ISSUE_WAKE_WAIT;
        end
      end
      ISSUE_WAKE_WAIT: begin
        // A try waits for its outcome because a hit makes the remaining tries unnecessary
        if (bank_aborted[issue_bank] || !wake_busy) begin
          issue_state_d = ISSUE_WAKE_TRY;
        end
      end
      ISSUE_WAKE_END: begin
        fsm_skip = 1'b1;
        issue_state_d = ISSUE_RELEASE;
      end
      ISSUE_RELEASE: begin
        if (!read_pending_q && !trial_valid_q) begin
          release_load  = 1'b1;
          issue_state_d = ISSUE_LAST;
        end
      end
      ISSUE_LAST: begin
        if (!bank_wake_command[issue_bank] || !bank_occ[issue_bank].cmd.window_last || window_decided) begin
          issue_state_d = ISSUE_DONE;
        end else if (!wake_busy || bank_aborted[issue_bank]) begin
          default_request = decision_room;
          if (default_fire) begin
            issue_state_d = ISSUE_DONE;
          end
        end
      end
      ISSUE_DONE: begin
        issue_finish  = 1'b1;
        issue_state_d = ISSUE_IDLE;
      end
      default: issue_state_d = ISSUE_IDLE;
    endcase
  end

  assign history_clear = issue_start && bank_occ[issue_bank].hist_clear;

  // Untried wake-up candidates become FOUND with the hit itself, and BUDGET with the outcome
  // of the last try the budget allows. Both are given with the deciding outcome rather than
  // later by the sequencer, so that an abort right after that outcome leaves them.
  logic budget_spent;

  assign budget_spent = outcome_fire && !bank_aborted[head_bank] && head_wake && budget_active_q &&
                        (tries_q == bank_occ[head_bank].wake.budget);

  always_comb begin
    bank_skip_valid = '0;
    skip_disp = fsm_skip_disp;
    if (wake_hit) begin
      bank_skip_valid[head_bank] = 1'b1;
      skip_disp = DISP_FOUND;
    end else if (budget_spent) begin
      bank_skip_valid[head_bank] = 1'b1;
      skip_disp = DISP_BUDGET;
    end else begin
      bank_skip_valid[issue_bank] = fsm_skip;
    end
  end

  assign history_capture = open_window;
  assign issue_idx = read_idx;
  assign ram_read = read_fire;
  assign ram_read_addr = ram_addr(issue_bank, read_idx);

  always_comb begin
    bank_issue_valid = '0;
    bank_issue_valid[issue_bank] = read_fire;
  end

  // Register the pick so the priority select and the RAM address sit in separate cycles
  assign read_idx = pick_idx_q;
  assign pick_todo = bank_normal_todo[issue_bank][pick_idx_q] || bank_wake_todo[issue_bank][pick_idx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_idx_q   <= '0;
    end else if (pick) begin
      pick_valid_q <= 1'b1;
      pick_idx_q   <= pick_wake ? next_idx : normal_idx;
    end else if (drop) begin
      pick_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_state_q <= ISSUE_IDLE;
      tries_q <= '0;
      budget_active_q <= 1'b0;
    end else begin
      issue_state_q <= issue_state_d;
      if (open_window) begin
        tries_q <= '0;
        budget_active_q <= (bank_occ[issue_bank].wake.budget != '0) && history_any && next_previous_by_hit;
      end else if (read_fire && read_wake) begin
        tries_q <= tries_q + 1'b1;
      end
    end
  end

  // Trial descriptor
  plw_cand_t trial_cand;
  plw_trial_t trial_next;
  logic trial_occ_bank;

  assign trial_cand = read_pending_q ? ram_read_data : '0;
  assign trial_occ_bank = read_pending_q ? read_bank_q : issue_bank;

  always_comb begin
    trial_next.release_only = !read_pending_q;
    trial_next.occ_tag = bank_occ[trial_occ_bank].cmd.tag;
    trial_next.occ_bank = trial_occ_bank;
    trial_next.cand_idx = trial_cand.raw_idx;
    trial_next.geom = bank_occ[trial_occ_bank].geom;
    trial_next.llr_base = bank_occ[trial_occ_bank].cmd.llr_base;
    trial_next.first_cce = trial_cand.first_cce;
    trial_next.al_log2 = trial_cand.al_log2;
    trial_next.c_init = trial_cand.ue_scrambling ? bank_occ[trial_occ_bank].c_init_ue : bank_occ[trial_occ_bank].c_init_common;
    trial_next.payload_size = bank_occ[trial_occ_bank].size_class[trial_cand.size_class].payload_size;
    trial_next.list_log2 = bank_occ[trial_occ_bank].list_log2;
    trial_next.one_core = bank_occ[trial_occ_bank].cores == core_count_t'(1);
    trial_next.rnti_mask = trial_cand.rnti_mask;
    for (int unsigned r = 0; r < NUM_RNTIS; r++) begin
      trial_next.rnti_value[r] = bank_occ[trial_occ_bank].rnti[r].value;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_bank_q <= 1'b0;
      read_wake_q <= 1'b0;
      trial_valid_q <= 1'b0;
    end else begin
      read_pending_q <= read_fire;
      if (read_fire) begin
        read_bank_q <= issue_bank;
        read_wake_q <= read_wake;
      end
      if (read_pending_q || release_load) begin
        trial_valid_q <= 1'b1;
      end else if (trial_fire) begin
        trial_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q || release_load) begin
      trial_q <= trial_next;
      trial_side_q <= '{
          bank: trial_occ_bank,
          wake: read_pending_q && read_wake_q,
          cand: trial_cand
      };
    end
  end

  assign trial_valid_o = trial_valid_q;
  assign trial_o = trial_q;

  // Outcome handling
  logic summary_due;
  logic summary_fire;
  logic outcome_discard;
  logic outcome_hit;
  logic retire_bank;

  assign retire_bank = retire_ptr_q;

  // Report an aborted command once its table is final rather than after its discarded trials
  // return, so that its summary can be made ahead of its LLR release and a later abort of the
  // tag passes over it. Its bank drains and is freed when those trials have returned.
  assign summary_due = (bank_state_q[retire_bank] == BANK_ISSUED) && bank_complete[retire_bank] &&
                       ((bank_inflight[retire_bank] == '0) || bank_aborted[retire_bank]);
  assign summary_fire = summary_due && item_free;

  // Take a discarded outcome even when the item register is busy. It writes no item, and the
  // trials of an aborted command must drain behind its summary while the record path is full.
  assign outcome_ready_o = (inflight_count != '0) &&
                           (outcome_discard || (!summary_due && item_free));
  assign outcome_fire = outcome_valid_i && outcome_ready_o;
  assign default_fire = default_request && item_free && !summary_due && !outcome_fire;

  assign outcome_discard = bank_aborted[head_bank];
  assign outcome_hit = !outcome_discard && (outcome_i.result == RES_HIT);
  assign wake_hit = outcome_fire && outcome_hit && head_wake &&
                    bank_occ[head_bank].rnti[outcome_i.rnti_idx].ps_rnti;
  assign result_idx = head_cand.raw_idx;

  always_comb begin
    case (outcome_i.result)
      RES_HIT: result_disp = DISP_HIT;
      RES_CRC_FAIL: result_disp = DISP_CRC_FAIL;
      RES_EARLY_STOP: result_disp = DISP_EARLY_STOP;
      RES_ABORTED: result_disp = DISP_ABORTED;
      default: result_disp = DISP_ABORTED;
    endcase
  end

  always_comb begin
    bank_result_valid = '0;
    bank_result_valid[head_bank] = outcome_fire && !outcome_discard;
  end

  plw_skip_ctrl_inflight #(
    .DEPTH(INFLIGHT_DEPTH)
  ) u_inflight (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (inflight_push),
    .push_bank_i (trial_side_q.bank),
    .push_wake_i (trial_side_q.wake),
    .push_cand_i (trial_side_q.cand),
    .pop_i       (outcome_fire),
    .head_bank_o (head_bank),
    .head_wake_o (head_wake),
    .head_cand_o (head_cand),
    .count_o     (inflight_count),
    .bank_count_o(bank_inflight),
    .wake_count_o(wake_inflight)
  );

  // Report items
  plw_skip_ctrl_report u_report (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .summary_fire_i        (summary_fire),
    .dci_fire_i            (outcome_fire && outcome_hit),
    .default_fire_i        (default_fire),
    .retire_occ_i          (bank_occ[retire_bank]),
    .retire_aborted_i      (bank_aborted[retire_bank]),
    .retire_disposition_i  (bank_disposition[retire_bank]),
    .retire_decoded_count_i(bank_decoded_count[retire_bank]),
    .retire_hit_count_i    (bank_hit_count[retire_bank]),
    .head_occ_i            (bank_occ[head_bank]),
    .head_cand_i           (head_cand),
    .outcome_i             (outcome_i),
    .wake_hit_i            (wake_hit),
    .issue_occ_i           (bank_occ[issue_bank]),
    .default_window_tag_i  (default_window_tag),
    .item_free_o           (item_free),
    .item_has_decision_o   (item_has_decision),
    .item_valid_o          (item_valid_o),
    .item_o                (item_o),
    .item_ready_i          (item_ready_i)
  );

  // Find the oldest command the abort names
  logic [NUM_BANKS-1:0] abort_reachable;
  logic [NUM_BANKS-1:0] abort_match;
  logic [NUM_BANKS-1:0] abort_live;
  logic abort_hit;

  // Reach a command with an error or an earlier abort too, so that the abort stops there and
  // leaves a younger command of the same tag alone. Only a flushed command is passed over.
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      abort_reachable[b] = (bank_state_q[b] inside {BANK_READY, BANK_ISSUING, BANK_ISSUED}) &&
          (bank_occ[b].status != OCC_FLUSHED) && (bank_occ[b].cmd.tag == abort_tag_i) &&
          !(summary_fire && (retire_bank == 1'(b)));
      abort_match[b] = abort_valid_i && abort_reachable[b];
      abort_live[b] = (bank_occ[b].status == OCC_OK) && !bank_aborted[b];
    end
    bank_abort = '0;
    if (abort_match[retire_bank]) begin
      bank_abort[retire_bank] = abort_live[retire_bank];
    end else if (abort_match[!retire_bank]) begin
      bank_abort[!retire_bank] = abort_live[!retire_bank];
    end
  end

  assign abort_hit = |bank_abort;

  // Mark aborted banks to the decoder until they are freed, so that a trial of the command stops
  // wherever it is and a reused tag or bank starts clean
  assign dec_aborted_o = bank_aborted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_abort_valid_o <= 1'b0;
      trial_done_o <= 1'b0;
      trial_hit_o <= 1'b0;
    end else begin
      dec_abort_valid_o <= abort_hit;
      trial_done_o <= outcome_fire && !outcome_discard && (outcome_i.result != RES_ABORTED);
      trial_hit_o  <= outcome_fire && outcome_hit;
    end
  end

  // Bank life cycle
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_drained[b] = (bank_state_q[b] == BANK_DRAINING) && (bank_inflight[b] == '0);
    end
    bank_cand_valid = '0;
    bank_occ_valid = '0;
    bank_clear = bank_drained;
    bank_cand_valid[load_ptr_q] = cand_fire;
    bank_occ_valid[load_ptr_q] = occ_fire;
    if (summary_fire && (bank_inflight[retire_bank] == '0)) begin
      bank_clear[retire_bank] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_state_q <= '{default: BANK_FREE};
      load_ptr_q   <= 1'b0;
      issue_ptr_q  <= 1'b0;
      retire_ptr_q <= 1'b0;
    end else begin
      if (cand_fire) begin
        bank_state_q[load_ptr_q] <= BANK_LOADING;
      end
      if (occ_fire) begin
        bank_state_q[load_ptr_q] <= BANK_READY;
        load_ptr_q <= !load_ptr_q;
      end
      if (issue_start) begin
        bank_state_q[issue_bank] <= BANK_ISSUING;
      end
      if (issue_finish) begin
        bank_state_q[issue_bank] <= BANK_ISSUED;
        issue_ptr_q <= !issue_ptr_q;
      end
      if (summary_fire) begin
        bank_state_q[retire_bank] <= (bank_inflight[retire_bank] == '0) ? BANK_FREE : BANK_DRAINING;
        retire_ptr_q <= !retire_ptr_q;
      end
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (bank_drained[b]) begin
          bank_state_q[b] <= BANK_FREE;
        end
      end
    end
  end

  (* unused *) logic unused_fields;
  assign unused_fields = ^{outcome_i.occ_tag, outcome_i.cand_idx};

  // Assertions
  plw_skip_trial_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trial_valid_o && !trial_ready_i |=> trial_valid_o && $stable(
      trial_o
  ));

  plw_skip_item_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid_o && !item_ready_i |=> item_valid_o && $stable(
      item_o
  ));

  plw_skip_outcome_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outcome_valid_i |-> (inflight_count != '0));

  plw_skip_outcome_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outcome_fire |-> (outcome_i.occ_tag == bank_occ[head_bank].cmd.tag) &&
                     (outcome_i.cand_idx == head_cand.raw_idx));

  // Owe the extractor a new decision only where it had a free entry beyond those already owed
  plw_skip_decision_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decisions_owed > $past(decisions_owed) |-> $past(wake_free_i) > $past(decisions_owed));

  plw_skip_wake_hit_undecided :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_hit |-> !window_decided);

  // Give WINDOW only where the first try of the command would be issued
  plw_skip_window_at_first_try :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fsm_skip && window_decided && (bank_wake_todo[issue_bank] != '0) |->
        !wake_busy && (bank_normal_todo[issue_bank] == '0));

  plw_skip_issued_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bank_state_q[retire_bank] == BANK_ISSUED) && (bank_inflight[retire_bank] == '0) |->
        bank_complete[retire_bank]);

  plw_skip_cand_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_fire |-> (bank_state_q[load_ptr_q] == BANK_FREE) ||
                  (bank_state_q[load_ptr_q] == BANK_LOADING));

  plw_skip_abort_from_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_abort_valid_o |-> $past(
      abort_valid_i
  ) && ((dec_aborted_o & ~$past(
      dec_aborted_o
  )) != '0));

  plw_skip_aborted_with_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dec_aborted_o & ~$past(dec_aborted_o)) != '0 |-> dec_abort_valid_o);

  plw_skip_aborted_until_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ($past(dec_aborted_o) & ~dec_aborted_o & ~$past(bank_clear)) == '0);

  // Abort the oldest command of the tag that is not flushed, even when it cannot take the abort
  plw_skip_abort_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bank_abort[!retire_bank] |-> !abort_reachable[retire_bank]);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_abort_checks
    plw_skip_abort_accepted_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_abort[b] |-> (bank_occ[b].status == OCC_OK) && !bank_aborted[b]);

    plw_skip_aborted_accepted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_aborted[b] |-> (bank_occ[b].status == OCC_OK));

    // Drain only an aborted command whose summary is made, and free it with its last trial
    plw_skip_draining_aborted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bank_state_q[b] == BANK_DRAINING) |-> bank_aborted[b] && !bank_abort[b]);

    plw_skip_drained_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_drained[b] |=> (bank_state_q[b] == BANK_FREE));

    plw_skip_clear_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_clear[b] |-> (bank_inflight[b] == '0));
  end

  // Idle in reset, past the power-up edge
  plw_skip_idle_in_reset :
  assert property (@(posedge clk_i)
    ##1 !rst_ni |-> !cand_ready_o && !occ_ready_o && !trial_valid_o && !outcome_ready_o
      && !item_valid_o && !dec_abort_valid_o && !trial_done_o && !trial_hit_o);

endmodule
