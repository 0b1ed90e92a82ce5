// DCI field extractor and format 2_6 reporter

module plw_dci_extract
  import plw_pkg::*;
#(
  parameter type pwr_req_t = plw_pwr_req_t,
  parameter type pwr_rsp_t = plw_pwr_rsp_t
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              item_valid_i,
  input  plw_item_t         item_i,
  output logic              item_ready_o,
  output logic              rec_valid_o,
  output plw_record_t       rec_o,
  input  logic              rec_ready_i,
  output pwr_req_t          pwr_req_o,
  input  pwr_rsp_t          pwr_rsp_i,
  output logic        [2:0] wake_free_o,
  output logic              wake_decision_o
);

  localparam int unsigned FIELD_WIDTH = 32;
  localparam int unsigned MAX_DORMANCY = 5;
  localparam int unsigned COUNT_WIDTH = $clog2(WAKE_FIFO_DEPTH + 1);
  localparam int unsigned CIF_WIDTH = 3;
  localparam int unsigned STEP_WAKE = NUM_FIELDS;
  localparam int unsigned STEP_CIF = NUM_FIELDS + 1;
  localparam int unsigned STEP_MATCH = NUM_FIELDS + 2;

  typedef enum logic [2:0] {
    EXTRACT_IDLE,
    EXTRACT_DEINT,
    EXTRACT_FIELDS,
    EXTRACT_EMIT,
    EXTRACT_RESET
  } extract_state_e;

  typedef struct packed {
    logic wake;
    logic [MAX_DORMANCY-1:0] dormancy;
    logic dormancy_valid;
    logic [7:0] window_tag;
    logic from_hit;
  } decision_t;

  typedef struct packed {
    occ_tag_t occ_tag;
    epoch_t epoch;
    slot_t slot;
    logic [7:0] window_tag;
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
    plw_field_cfg_t [NUM_FIELDS-1:0] fields;
    logic [7:0] wake_position;
    logic [2:0] dormancy_bits;
    logic cif_valid;
    logic [7:0] cif_position;
    n_ci_t [NUM_CELLS-1:1] n_ci;
  } dci_info_t;

  extract_state_e state_q;
  logic item_fire;
  logic rec_free;
  logic rec_valid_q;
  plw_record_t rec_q;

  // Decision queue
  logic decision_push;
  decision_t decision_data;
  logic decision_pop;
  logic decision_valid;
  decision_t decision_head;
  logic [COUNT_WIDTH-1:0] decision_count;
  logic decision_full;

  plw_dci_extract_queue #(
    .entry_t(decision_t),
    .DEPTH  (WAKE_FIFO_DEPTH)
  ) u_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (decision_push),
    .push_data_i(decision_data),
    .pop_i      (decision_pop),
    .valid_o    (decision_valid),
    .head_o     (decision_head),
    .count_o    (decision_count)
  );

  assign decision_full = (32'(decision_count) == WAKE_FIFO_DEPTH);
  assign decision_pop  = decision_valid && pwr_rsp_i.ready;

  always_comb begin
    pwr_req_o = '0;
    pwr_req_o.valid = decision_valid;
    pwr_req_o.wake = decision_head.wake;
    pwr_req_o.dormancy = decision_head.dormancy;
    pwr_req_o.dormancy_valid = decision_head.dormancy_valid;
    pwr_req_o.window_tag = decision_head.window_tag;
    pwr_req_o.from_hit = decision_head.from_hit;
  end

  // DCI item held while it is worked on
  dci_info_t dci_q;
  logic wake_hit_q;
  logic [FIELD_WIDTH-1:0] field_q[NUM_FIELDS];
  logic wake_bit_q;
  logic [MAX_DORMANCY-1:0] dormancy_q;
  logic [CIF_WIDTH-1:0] cif_q;
  logic cif_mismatch_q;
  logic cif_matched;
  logic [2:0] step_q;

  logic deint_start;
  logic deint_done;
  logic [PAYLOAD_MAX-1:0] payload;

  plw_dci_extract_deint u_deint (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (deint_start),
    .bits_i        (item_i.bits),
    .payload_size_i(item_i.payload_size),
    .done_o        (deint_done),
    .payload_o     (payload)
  );

  // Accept an item when its destination has room
  assign rec_free = !rec_valid_q || rec_ready_i;

  // Qualify the ready with the valid, because the item's kind is not reset
  always_comb begin
    item_ready_o = 1'b0;
    if (item_valid_i && state_q == EXTRACT_IDLE) begin
      case (item_i.kind)
        ITEM_SUMMARY: item_ready_o = rec_free;
        ITEM_DEFAULT: item_ready_o = !decision_full;
        ITEM_DCI: item_ready_o = 1'b1;
        default: item_ready_o = 1'b0;
      endcase
    end
  end

  assign item_fire   = item_valid_i && item_ready_o;
  assign deint_start = item_fire && (item_i.kind == ITEM_DCI);

  // Field and wake bits through one shifter, one step per cycle
  logic [7:0] shift_amount;
  logic [PAYLOAD_MAX-1:0] shifted;
  logic [FIELD_WIDTH-1:0] reversed;
  logic [FIELD_WIDTH-1:0] field_value;
  logic [5:0] field_width;

  always_comb begin
    if (32'(step_q) < NUM_FIELDS) begin
      shift_amount = dci_q.fields[step_q[1:0]].offset;
      field_width  = dci_q.fields[step_q[1:0]].width;
    end else if (32'(step_q) == STEP_WAKE) begin
      shift_amount = dci_q.wake_position;
      field_width  = '0;
    end else begin
      shift_amount = dci_q.cif_position;
      field_width  = '0;
    end
    shifted = payload >> shift_amount;
    for (int unsigned j = 0; j < FIELD_WIDTH; j++) begin
      reversed[FIELD_WIDTH-1-j] = shifted[j];
    end
    if (field_width >= 6'(FIELD_WIDTH)) begin
      field_value = reversed;
    end else begin
      field_value = reversed >> (6'(FIELD_WIDTH) - field_width);
    end
  end

  // Extraction sequence
  logic emit;

  assign emit = (state_q == EXTRACT_EMIT) && rec_free && (!wake_hit_q || !decision_full);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= EXTRACT_RESET;
      step_q <= '0;
      wake_hit_q <= 1'b0;
    end else begin
      case (state_q)
        // Hold the item ready low until one edge after release, with no reset net in logic
        EXTRACT_RESET: begin
          state_q <= EXTRACT_IDLE;
        end
        EXTRACT_IDLE: begin
          if (deint_start) begin
            state_q <= EXTRACT_DEINT;
            wake_hit_q <= item_i.wake_hit;
          end
        end
        EXTRACT_DEINT: begin
          step_q <= '0;
          if (deint_done) begin
            state_q <= EXTRACT_FIELDS;
          end
        end
        EXTRACT_FIELDS: begin
          step_q <= step_q + 1'b1;
          if (32'(step_q) == STEP_MATCH) begin
            state_q <= EXTRACT_EMIT;
          end
        end
        EXTRACT_EMIT: begin
          if (emit) begin
            state_q <= EXTRACT_IDLE;
          end
        end
        default: state_q <= EXTRACT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (deint_start) begin
      dci_q <= '{
          occ_tag: item_i.occ_tag,
          epoch: item_i.epoch,
          slot: item_i.slot,
          window_tag: item_i.window_tag,
          cand_idx: item_i.cand_idx,
          ss_idx: item_i.ss_idx,
          ss_mask: item_i.ss_mask,
          cell_mask: item_i.cell_mask,
          al_log2: item_i.al_log2,
          m: item_i.m,
          first_cce: item_i.first_cce,
          size_class: item_i.size_class,
          payload_size: item_i.payload_size,
          rnti_idx: item_i.rnti_idx,
          rnti_value: item_i.rnti_value,
          metric: item_i.metric,
          fields: item_i.fields,
          wake_position: item_i.wake_position,
          dormancy_bits: item_i.dormancy_bits,
          cif_valid: item_i.cif_valid,
          cif_position: item_i.cif_position,
          n_ci: item_i.n_ci[NUM_CELLS-1:1]
      };
    end
    if (state_q == EXTRACT_FIELDS) begin
      if (32'(step_q) < NUM_FIELDS) begin
        field_q[step_q[1:0]] <= field_value;
      end else if (32'(step_q) == STEP_WAKE) begin
        wake_bit_q <= shifted[0];
        for (int unsigned d = 0; d < MAX_DORMANCY; d++) begin
          dormancy_q[d] <= shifted[1+d] && (d < 32'(dci_q.dormancy_bits));
        end
      end else if (32'(step_q) == STEP_CIF) begin
        for (int unsigned b = 0; b < CIF_WIDTH; b++) begin
          cif_q[CIF_WIDTH-1-b] <= shifted[b] && dci_q.cif_valid;
        end
      end else begin
        cif_mismatch_q <= dci_q.cif_valid && !cif_matched;
      end
    end
  end

  // Match the carrier indicator against the candidate's entries, entry 0 being n_CI 0
  always_comb begin
    cif_matched = dci_q.cell_mask[0] && cif_q == '0;
    for (int unsigned c = 1; c < NUM_CELLS; c++) begin
      cif_matched |= dci_q.cell_mask[c] && cif_q == dci_q.n_ci[c];
    end
  end

  // Records
  typedef logic [2:0][AXI_DATA_WIDTH-1:0] payload_words_t;
  typedef logic [5:0][AXI_DATA_WIDTH-1:0] table_words_t;

  plw_record_t dci_record;
  plw_record_t summary_record;

  always_comb begin
    dci_record = '0;
    dci_record[0][7:0] = REC_DCI;
    dci_record[0][15:8] = dci_q.occ_tag;
    dci_record[0][22:16] = dci_q.cand_idx;
    dci_record[0][27:24] = dci_q.ss_idx;
    dci_record[0][30:28] = dci_q.al_log2;
    dci_record[0][35:32] = dci_q.size_class;
    dci_record[0][38:36] = dci_q.m;
    dci_record[0][47:40] = dci_q.first_cce;
    dci_record[0][55:48] = dci_q.payload_size;
    dci_record[0][58:56] = dci_q.rnti_idx;
    dci_record[1][15:0] = dci_q.rnti_value;
    dci_record[1][27:16] = dci_q.metric;
    dci_record[1][39:32] = dci_q.epoch;
    dci_record[1][46:40] = dci_q.slot;
    dci_record[1][57:48] = dci_q.ss_mask;
    dci_record[4:2] = payload_words_t'(payload);
    dci_record[5] = {field_q[1], field_q[0]};
    dci_record[6] = {field_q[3], field_q[2]};
    if (wake_hit_q) begin
      dci_record[7][0] = 1'b1;
      dci_record[7][1] = wake_bit_q;
      dci_record[7][6:2] = dormancy_q;
      dci_record[7][15:8] = dci_q.window_tag;
    end
    dci_record[7][19:16] = dci_q.cell_mask;
    dci_record[7][20] = dci_q.cif_valid;
    dci_record[7][23:21] = cif_q;
    dci_record[7][24] = cif_mismatch_q;
  end

  always_comb begin
    summary_record = '0;
    summary_record[0][7:0] = REC_SUMMARY;
    summary_record[0][15:8] = item_i.occ_tag;
    summary_record[0][17:16] = item_i.status;
    summary_record[0][23:20] = item_i.error;
    summary_record[0][31:24] = item_i.epoch;
    summary_record[0][38:32] = item_i.slot;
    summary_record[0][46:40] = item_i.raw_count;
    summary_record[0][54:48] = item_i.decoded_count;
    summary_record[0][62:56] = item_i.hit_count;
    summary_record[1][7:0] = item_i.window_tag;
    summary_record[1][8] = item_i.wake_occasion;
    summary_record[1][9] = item_i.window_last;
    summary_record[1][15:12] = item_i.cmd_cell_mask;
    summary_record[7:2] = table_words_t'(item_i.disposition);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else if (rec_free) begin
      rec_valid_q <= emit || (item_fire && (item_i.kind == ITEM_SUMMARY));
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      rec_q <= dci_record;
    end else if (item_fire && (item_i.kind == ITEM_SUMMARY)) begin
      rec_q <= summary_record;
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;

  // Decisions from a wake hit or a default
  always_comb begin
    decision_push = 1'b0;
    decision_data = '0;
    if (emit && wake_hit_q) begin
      decision_push = 1'b1;
      decision_data.wake = wake_bit_q;
      decision_data.dormancy = dormancy_q;
      decision_data.dormancy_valid = 1'b1;
      decision_data.window_tag = dci_q.window_tag;
      decision_data.from_hit = 1'b1;
    end else if (item_fire && (item_i.kind == ITEM_DEFAULT)) begin
      decision_push = 1'b1;
      decision_data.wake = item_i.default_wake;
      decision_data.window_tag = item_i.window_tag;
    end
  end

  // A hit decision counts against the queue from the cycle its item is taken
  logic pending_decision;

  assign pending_decision = (state_q != EXTRACT_IDLE) && wake_hit_q;
  assign wake_free_o = 3'(WAKE_FIFO_DEPTH) - decision_count - 3'(pending_decision);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_decision_o <= 1'b0;
    end else begin
      wake_decision_o <= decision_push;
    end
  end

  (* unused *) logic unused_item;
  assign unused_item = ^item_i;

  // Assertions
  plw_extract_rec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ));

  plw_extract_pwr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pwr_req_o.valid && !pwr_rsp_i.ready |=> pwr_req_o.valid && $stable(
      pwr_req_o
  ));

  plw_extract_decision_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid_i && (item_i.kind == ITEM_DCI) && item_i.wake_hit |-> wake_free_o != '0);

  plw_extract_free_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(decision_count) + 32'(pending_decision) <= WAKE_FIFO_DEPTH);

  plw_extract_entry0_nci :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deint_start |-> item_i.n_ci[0] == '0);

  plw_extract_cif_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == EXTRACT_FIELDS && dci_q.cif_valid |->
      9'(dci_q.cif_position) + 9'(CIF_WIDTH) <= 9'(dci_q.payload_size));

  // Idle in reset, past the power-up edge
  plw_extract_idle_in_reset :
  assert property (@(posedge clk_i)
    ##1 !rst_ni |-> !item_ready_o && !rec_valid_o && !pwr_req_o.valid);

endmodule
