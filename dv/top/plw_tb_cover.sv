// Top-level cover points

module plw_tb_cover #(
  parameter int unsigned QUEUE_DEPTH = 8,
  parameter int unsigned DEC_CORES = 2
) (
  input logic clk,
  input logic rst_n
);
  import plw_pkg::*;

  // Skip controller bank and issue states, as encoded in plw_skip_ctrl
  localparam logic [2:0] BANK_READY = 3'd2;
  localparam logic [2:0] BANK_ISSUING = 3'd3;
  localparam logic [2:0] BANK_ISSUED = 3'd4;
  localparam logic [3:0] ISSUE_NORMAL = 4'd1;
  localparam logic [3:0] ISSUE_WAKE_CLOSE = 4'd3;
  localparam logic [3:0] ISSUE_WAKE_TRY = 4'd4;
  localparam logic [3:0] ISSUE_WAKE_END = 4'd6;
  localparam logic [3:0] ISSUE_LAST = 4'd8;

  // Decoder dispatch state, as encoded in plw_list_dec
  localparam logic [3:0] DEC_DISPATCH = 4'd1;

  // Wake-up paths of the skip controller
  typedef enum int {
    WAKE_TRY_HISTORY,
    WAKE_TRY_CONFIGURED,
    WAKE_FOUND,
    WAKE_BUDGET,
    WAKE_WINDOW,
    WAKE_DEFAULT_LAST,
    WAKE_DEFAULT_NEW_TAG,
    WAKE_DECISION_WAIT,
    WAKE_HISTORY_CLEAR,
    WAKE_ABORT_TRY
  } wake_path_e;

  // Abort target at the abort request
  typedef enum int {
    ABORT_NO_MATCH,
    ABORT_READY,
    ABORT_ISSUING_NORMAL,
    ABORT_ISSUING_WAKE,
    ABORT_ISSUED
  } abort_stage_e;

  // Queue contents at a flush
  typedef enum int {
    FLUSH_EMPTY,
    FLUSH_COMMANDS,
    FLUSH_MARKER,
    FLUSH_HEAD_LEAVING,
    FLUSH_FULL
  } flush_stage_e;

  // Block events
  typedef enum int {
    EVENT_QUEUE_FULL,
    EVENT_PUSH_REFUSED,
    EVENT_RING_FULL,
    EVENT_AXI_SLVERR,
    EVENT_AXI_DECERR,
    EVENT_AXI_REPLAY,
    EVENT_DECISION_QUEUE_FULL,
    EVENT_RESET_IN_DECODE,
    EVENT_COMMIT_IN_DECODE
  } event_e;

  // Order in which a core finishes, against the older trial of the other core
  typedef enum int {
    ORDER_ONE_CORE,
    ORDER_TWO_CORES_IN_ORDER,
    ORDER_CORE1_FIRST,
    ORDER_CORE0_FIRST
  } order_e;

  covergroup plw_cg_disposition with function sample (plw_disp_e disposition, logic [1:0] list_log2);
    cp_disposition: coverpoint disposition {
      bins hit = {DISP_HIT};
      bins crc_fail = {DISP_CRC_FAIL};
      bins early_stop = {DISP_EARLY_STOP};
      bins duplicate = {DISP_DUPLICATE};
      bins infeasible = {DISP_INFEASIBLE};
      bins found = {DISP_FOUND};
      bins budget = {DISP_BUDGET};
      bins window = {DISP_WINDOW};
      bins aborted = {DISP_ABORTED};
    }
    cp_list: coverpoint list_log2 {
      bins l1 = {0};
      bins l2 = {1};
      bins l4 = {2};
      bins l8 = {3};
    }
    x_disposition_list: cross cp_disposition, cp_list;
  endgroup

  covergroup plw_cg_node with function sample (logic [2:0] op, logic [3:0] list_size);
    cp_node: coverpoint op {
      bins rate0 = {3'd2};
      bins rate1 = {3'd3};
      bins repetition = {3'd4};
      bins spc = {3'd5};
    }
    cp_list: coverpoint list_size {
      bins l1 = {1};
      bins l2 = {2};
      bins l4 = {4};
      bins l8 = {8};
    }
    x_node_list: cross cp_node, cp_list;
  endgroup

  covergroup plw_cg_level with function sample (al_log2_t al_log2, class_idx_t size_class);
    cp_level: coverpoint al_log2 {
      bins al1 = {0};
      bins al2 = {1};
      bins al4 = {2};
      bins al8 = {3};
      bins al16 = {4};
    }
    cp_class: coverpoint size_class {
      bins class0 = {0};
      bins class1 = {1};
      bins class2 = {2};
      bins class3 = {3};
      bins class4_15 = {[4 : 15]};
    }
    x_level_class: cross cp_level, cp_class;
  endgroup

  covergroup plw_cg_mapping with function sample (plw_geom_t geom);
    cp_layout: coverpoint {geom.interleaved, geom.duration, geom.bundle_size} {
      bins plain_d1 = {{1'b0, 2'd1, 3'd6}};
      bins plain_d2 = {{1'b0, 2'd2, 3'd6}};
      bins plain_d3 = {{1'b0, 2'd3, 3'd6}};
      bins interleaved_d1_b2 = {{1'b1, 2'd1, 3'd2}};
      bins interleaved_d1_b6 = {{1'b1, 2'd1, 3'd6}};
      bins interleaved_d2_b2 = {{1'b1, 2'd2, 3'd2}};
      bins interleaved_d2_b6 = {{1'b1, 2'd2, 3'd6}};
      bins interleaved_d3_b3 = {{1'b1, 2'd3, 3'd3}};
      bins interleaved_d3_b6 = {{1'b1, 2'd3, 3'd6}};
    }
    cp_interleaver: coverpoint geom.interleaver_size iff (geom.interleaved) {
      bins r2 = {2};
      bins r3 = {3};
      bins r6 = {6};
    }
  endgroup

  covergroup plw_cg_wake with function sample (wake_path_e path);
    cp_path: coverpoint path {
      bins try_history = {WAKE_TRY_HISTORY};
      bins try_configured = {WAKE_TRY_CONFIGURED};
      bins found = {WAKE_FOUND};
      bins budget = {WAKE_BUDGET};
      bins window = {WAKE_WINDOW};
      bins default_last = {WAKE_DEFAULT_LAST};
      bins default_new_tag = {WAKE_DEFAULT_NEW_TAG};
      bins decision_wait = {WAKE_DECISION_WAIT};
      bins history_clear = {WAKE_HISTORY_CLEAR};
      bins abort_try = {WAKE_ABORT_TRY};
    }
  endgroup

  covergroup plw_cg_abort with function sample (abort_stage_e stage);
    cp_stage: coverpoint stage {
      bins no_match = {ABORT_NO_MATCH};
      bins ready = {ABORT_READY};
      bins issuing_normal = {ABORT_ISSUING_NORMAL};
      bins issuing_wake = {ABORT_ISSUING_WAKE};
      bins issued = {ABORT_ISSUED};
    }
  endgroup

  covergroup plw_cg_flush with function sample (flush_stage_e stage);
    cp_stage: coverpoint stage {
      bins empty = {FLUSH_EMPTY};
      bins commands = {FLUSH_COMMANDS};
      bins marker = {FLUSH_MARKER};
      bins head_leaving = {FLUSH_HEAD_LEAVING};
      bins full = {FLUSH_FULL};
    }
  endgroup

  covergroup plw_cg_event with function sample (event_e event_kind);
    cp_event: coverpoint event_kind {
      bins queue_full = {EVENT_QUEUE_FULL};
      bins push_refused = {EVENT_PUSH_REFUSED};
      bins ring_full = {EVENT_RING_FULL};
      bins axi_slverr = {EVENT_AXI_SLVERR};
      bins axi_decerr = {EVENT_AXI_DECERR};
      bins axi_replay = {EVENT_AXI_REPLAY};
      bins decision_queue_full = {EVENT_DECISION_QUEUE_FULL};
      bins reset_in_decode = {EVENT_RESET_IN_DECODE};
      bins commit_in_decode = {EVENT_COMMIT_IN_DECODE};
    }
  endgroup

  covergroup plw_cg_core_order with function sample (order_e order);
    cp_order: coverpoint order {
      bins one_core = {ORDER_ONE_CORE};
      bins two_cores_in_order = {ORDER_TWO_CORES_IN_ORDER};
      bins core1_first = {ORDER_CORE1_FIRST};
      bins core0_first = {ORDER_CORE0_FIRST};
    }
  endgroup

  // Sets and scheduled cells that one decode stands for after duplicate merging
  covergroup plw_cg_merge with function sample (int unsigned sets, int unsigned cells);
    cp_sets: coverpoint sets {
      bins one = {1};
      bins several = {[2 : 10]};
    }
    cp_cells: coverpoint cells {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
  endgroup

  // Error codes of the cross-carrier and core checks at commit, as read from CFG_ERROR, and
  // every command check code in the summaries
  covergroup plw_cg_cfg_error with function sample (logic [4:0] code);
    cp_code: coverpoint code {
      bins cell_nci_zero = {CFG_ERR_CELL_NCI_ZERO};
      bins cell_nci_dup = {CFG_ERR_CELL_NCI_DUP};
      bins set_cell_common = {CFG_ERR_SET_CELL_COMMON};
      bins set_cell_unconfigured = {CFG_ERR_SET_CELL_UNCONFIGURED};
      bins cell_class = {CFG_ERR_CELL_CLASS};
      bins cif_position = {CFG_ERR_CIF_POSITION};
      bins cores = {CFG_ERR_CORES};
      bins set_cell_wake = {CFG_ERR_SET_CELL_WAKE};
    }
  endgroup

  covergroup plw_cg_cmd_error with function sample (plw_cmd_error_e code);
    cp_code: coverpoint code {
      bins coreset_disabled = {CMD_ERR_CORESET_DISABLED};
      bins set_not_on_coreset = {CMD_ERR_SET_NOT_ON_CORESET};
      bins footprint = {CMD_ERR_FOOTPRINT};
      bins slot_range = {CMD_ERR_SLOT_RANGE};
      bins empty_mask = {CMD_ERR_EMPTY_MASK};
      bins raw_limit = {CMD_ERR_RAW_LIMIT};
      bins candidate_limit = {CMD_ERR_CANDIDATE_LIMIT};
      bins cell_mask = {CMD_ERR_CELL_MASK};
    }
  endgroup

  plw_cg_disposition disposition_cg = new();
  plw_cg_node node_cg = new();
  plw_cg_level level_cg = new();
  plw_cg_mapping mapping_cg = new();
  plw_cg_wake wake_cg = new();
  plw_cg_abort abort_cg = new();
  plw_cg_flush flush_cg = new();
  plw_cg_event event_cg = new();
  plw_cg_core_order core_order_cg = new();
  plw_cg_merge merge_cg = new();
  plw_cg_cfg_error cfg_error_cg = new();
  plw_cg_cmd_error cmd_error_cg = new();

  // Dispositions of every summary of an accepted, checked command
  logic retire_bank;
  plw_occ_info_t retire_occ;

  assign retire_bank = plw_tb_top.u_dut.u_skip_ctrl.retire_ptr_q;
  assign retire_occ = plw_tb_top.u_dut.u_skip_ctrl.bank_occ[retire_bank];

  always @(posedge clk) begin
    if (rst_n && plw_tb_top.u_dut.u_skip_ctrl.summary_fire && retire_occ.status == OCC_OK) begin
      for (int unsigned i = 0; i < 32'(retire_occ.raw_count); i++) begin
        disposition_cg.sample(plw_tb_top.u_dut.u_skip_ctrl.bank_disposition[retire_bank][i],
                              retire_occ.list_log2);
      end
    end
    if (rst_n && plw_tb_top.u_dut.u_skip_ctrl.summary_fire && retire_occ.status == OCC_CMD_ERROR)
    begin
      cmd_error_cg.sample(retire_occ.error);
    end
  end

  // Decoder nodes as dispatched in each core
  for (genvar core = 0; core < DEC_CORES; core++) begin : gen_core_nodes
    always @(posedge clk) begin
      if (rst_n && plw_tb_top.u_dut.g_core[core].u_dec_core.u_list_dec.state_q == DEC_DISPATCH &&
          plw_tb_top.u_dut.g_core[core].u_dec_core.u_list_dec.instr_valid) begin
        node_cg.sample(plw_tb_top.u_dut.g_core[core].u_dec_core.u_list_dec.instr.op,
                       plw_tb_top.u_dut.g_core[core].u_dec_core.u_list_dec.list_size_q);
      end
    end
  end

  // Trials as issued to the fetch
  always @(posedge clk) begin
    if (rst_n && plw_tb_top.u_dut.u_skip_ctrl.inflight_push) begin
      level_cg.sample(plw_tb_top.u_dut.u_skip_ctrl.trial_side_q.cand.al_log2,
                      plw_tb_top.u_dut.u_skip_ctrl.trial_side_q.cand.size_class);
      mapping_cg.sample(plw_tb_top.u_dut.u_skip_ctrl.trial_q.geom);
      merge_cg.sample($countones(plw_tb_top.u_dut.u_skip_ctrl.trial_side_q.cand.ss_mask),
                      $countones(plw_tb_top.u_dut.u_skip_ctrl.trial_side_q.cand.cell_mask));
    end
  end

  // Codes read from CFG_ERROR
  always @(posedge clk) begin
    if (rst_n && plw_tb_top.bus_if.apb_req.psel && plw_tb_top.bus_if.apb_req.penable &&
        plw_tb_top.bus_if.apb_rsp.pready && !plw_tb_top.bus_if.apb_req.pwrite &&
        plw_tb_top.bus_if.apb_req.paddr == REG_CFG_ERROR) begin
      cfg_error_cg.sample(plw_tb_top.bus_if.apb_rsp.prdata[4:0]);
    end
  end

  // Outcomes of each core as they appear, against the trial of the other core. Hand-over
  // order is issue order, so a trial handed over earlier whose outcome is still missing is an
  // older one.
  longint unsigned handed_over[DEC_CORES];

  for (genvar core = 0; core < DEC_CORES; core++) begin : gen_core_order
    always @(posedge clk) begin
      order_e order;
      int unsigned other;
      other = 1 - core;
      if (rst_n && plw_tb_top.u_dut.core_ctx_valid[core] &&
          !$past(plw_tb_top.u_dut.core_ctx_valid[core])) begin
        handed_over[core] = plw_tb_pkg::cycle;
      end
      if (rst_n && plw_tb_top.u_dut.core_outcome_valid[core] &&
          !$past(plw_tb_top.u_dut.core_outcome_valid[core])) begin
        if (plw_tb_top.u_dut.core_ctx_info[core].trial.one_core) begin
          order = ORDER_ONE_CORE;
        end else if (DEC_CORES > 1 && plw_tb_top.u_dut.core_ctx_valid[other] &&
                     !plw_tb_top.u_dut.core_outcome_valid[other] &&
                     handed_over[other] < handed_over[core]) begin
          order = core == 1 ? ORDER_CORE1_FIRST : ORDER_CORE0_FIRST;
        end else begin
          order = ORDER_TWO_CORES_IN_ORDER;
        end
        core_order_cg.sample(order);
      end
    end
  end

  // Wake-up paths
  logic issue_bank;
  logic [3:0] issue_state;
  logic [MAX_RAW_CANDIDATES-1:0] wake_todo;

  assign issue_bank = plw_tb_top.u_dut.u_skip_ctrl.issue_ptr_q;
  assign issue_state = plw_tb_top.u_dut.u_skip_ctrl.issue_state_q;
  assign wake_todo = plw_tb_top.u_dut.u_skip_ctrl.bank_wake_todo[issue_bank];

  always @(posedge clk) begin
    if (rst_n) begin
      if (plw_tb_top.u_dut.u_skip_ctrl.read_fire && plw_tb_top.u_dut.u_skip_ctrl.read_wake) begin
        wake_cg.sample(plw_tb_top.u_dut.u_skip_ctrl.u_history.matched_any[
                       plw_tb_top.u_dut.u_skip_ctrl.pick_idx_q] ? WAKE_TRY_HISTORY :
                       WAKE_TRY_CONFIGURED);
      end
      if (plw_tb_top.u_dut.u_skip_ctrl.wake_hit &&
          plw_tb_top.u_dut.u_skip_ctrl.bank_wake_todo[plw_tb_top.u_dut.u_skip_ctrl.head_bank] != '0) begin
        wake_cg.sample(WAKE_FOUND);
      end
      if (plw_tb_top.u_dut.u_skip_ctrl.budget_spent &&
          plw_tb_top.u_dut.u_skip_ctrl.bank_wake_todo[plw_tb_top.u_dut.u_skip_ctrl.head_bank] != '0) begin
        wake_cg.sample(WAKE_BUDGET);
      end
      if (issue_state == ISSUE_WAKE_END && !plw_tb_top.u_dut.u_skip_ctrl.wake_hit &&
          wake_todo != '0) begin
        wake_cg.sample(plw_tb_top.u_dut.u_skip_ctrl.window_decided ? WAKE_WINDOW : WAKE_BUDGET);
      end
      if (plw_tb_top.u_dut.u_skip_ctrl.default_fire) begin
        wake_cg.sample(issue_state == ISSUE_WAKE_CLOSE ? WAKE_DEFAULT_NEW_TAG : WAKE_DEFAULT_LAST);
      end
      if ((issue_state inside {ISSUE_WAKE_CLOSE, ISSUE_WAKE_TRY, ISSUE_LAST}) &&
          !plw_tb_top.u_dut.u_skip_ctrl.decision_room) begin
        wake_cg.sample(WAKE_DECISION_WAIT);
      end
      if (plw_tb_top.u_dut.u_skip_ctrl.history_clear && plw_tb_top.u_dut.u_skip_ctrl.history_any) begin
        wake_cg.sample(WAKE_HISTORY_CLEAR);
      end
      if (plw_tb_top.u_dut.u_skip_ctrl.abort_hit && plw_tb_top.u_dut.u_skip_ctrl.wake_busy) begin
        wake_cg.sample(WAKE_ABORT_TRY);
      end
    end
  end

  // Abort requests by the state of the command they name
  logic [1:0] bank_abort;
  abort_stage_e abort_stage;

  assign bank_abort = plw_tb_top.u_dut.u_skip_ctrl.bank_abort;

  always_comb begin
    logic bank;
    logic [2:0] state;
    bank = bank_abort[1];
    state = plw_tb_top.u_dut.u_skip_ctrl.bank_state_q[bank];
    if (bank_abort == '0) begin
      abort_stage = ABORT_NO_MATCH;
    end else if (state == BANK_READY) begin
      abort_stage = ABORT_READY;
    end else if (state == BANK_ISSUING) begin
      abort_stage = issue_state == ISSUE_NORMAL ? ABORT_ISSUING_NORMAL : ABORT_ISSUING_WAKE;
    end else begin
      abort_stage = ABORT_ISSUED;
    end
  end

  always @(posedge clk) begin
    if (rst_n && plw_tb_top.u_dut.u_skip_ctrl.abort_valid_i) begin
      abort_cg.sample(abort_stage);
    end
  end

  // Flush requests by the queue contents
  flush_stage_e flush_stage;

  always_comb begin
    logic marker;
    marker = 1'b0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (32'(i) < 32'(plw_tb_top.u_dut.u_regs.u_queue.level_q)) begin
        marker |= plw_tb_top.u_dut.u_regs.u_queue.entries_q[
            (32'(plw_tb_top.u_dut.u_regs.u_queue.read_pointer_q) + i) %
            QUEUE_DEPTH].marker;
      end
    end
    if (plw_tb_top.u_dut.u_regs.u_queue.level_q == '0) begin
      flush_stage = FLUSH_EMPTY;
    end else if (plw_tb_top.u_dut.u_regs.u_queue.full_o) begin
      flush_stage = FLUSH_FULL;
    end else if (marker) begin
      flush_stage = FLUSH_MARKER;
    end else if (plw_tb_top.u_dut.u_regs.u_queue.pop) begin
      flush_stage = FLUSH_HEAD_LEAVING;
    end else begin
      flush_stage = FLUSH_COMMANDS;
    end
  end

  always @(posedge clk) begin
    if (rst_n && plw_tb_top.u_dut.u_regs.queue_flush) begin
      flush_cg.sample(flush_stage);
    end
  end

  // Queue, ring, AXI and decision queue events
  logic queue_full_q;
  logic decision_full_q;

  always @(posedge clk) begin
    queue_full_q <= plw_tb_top.u_dut.u_regs.queue_full;
    decision_full_q <= plw_tb_top.u_dut.u_dci_extract.decision_full;
    if (rst_n) begin
      if (plw_tb_top.u_dut.u_regs.queue_full && !queue_full_q) event_cg.sample(EVENT_QUEUE_FULL);
      if (plw_tb_top.u_dut.u_regs.push_overflow) event_cg.sample(EVENT_PUSH_REFUSED);
      if (plw_tb_top.u_dut.u_report_wr.ring_full_event_o) event_cg.sample(EVENT_RING_FULL);
      if (plw_tb_top.bus_if.axi_rsp.b_valid && plw_tb_top.bus_if.axi_req.b_ready) begin
        if (plw_tb_top.bus_if.axi_rsp.b.resp == 2'd2) event_cg.sample(EVENT_AXI_SLVERR);
        if (plw_tb_top.bus_if.axi_rsp.b.resp == 2'd3) event_cg.sample(EVENT_AXI_DECERR);
      end
      if (plw_tb_top.u_dut.u_report_wr.replay_hit) event_cg.sample(EVENT_AXI_REPLAY);
      if (plw_tb_top.u_dut.u_dci_extract.decision_full && !decision_full_q) begin
        event_cg.sample(EVENT_DECISION_QUEUE_FULL);
      end
      if (plw_tb_top.u_dut.u_regs.u_queue.pop && plw_tb_top.u_dut.u_regs.u_queue.entry_o.marker &&
          |plw_tb_top.u_dut.core_busy) begin
        event_cg.sample(EVENT_COMMIT_IN_DECODE);
      end
    end
  end

  // Reset asserted while the decoder works on a trial. The busy flag is taken from the last
  // rising edge because the asynchronous reset clears it in the same time step, and the
  // power-on reset, which comes before any edge, is left out.
  logic dec_busy_q;

  always @(posedge clk) dec_busy_q <= rst_n && |plw_tb_top.u_dut.core_busy;

  always @(negedge rst_n) begin
    if (plw_tb_pkg::cycle > 0 && dec_busy_q === 1'b1) event_cg.sample(EVENT_RESET_IN_DECODE);
  end

endmodule

bind plw_tb_top plw_tb_cover #(
  .QUEUE_DEPTH(OCC_QUEUE_DEPTH),
  .DEC_CORES  (DEC_CORES)
) u_cover (
  .clk  (clk),
  .rst_n(rst_n)
);
