// Skip controller proof harness

module plw_skip_ctrl_formal
  import plw_pkg::*;
#(
  // Candidates per occasion from the abstract generator
  parameter  int unsigned CANDS        = 3,
  localparam int unsigned CAND_WIDTH   = $clog2(CANDS + 1),
  localparam int unsigned TRIAL_DEPTH  = 16,
  localparam int unsigned TRIAL_WIDTH  = $clog2(TRIAL_DEPTH + 1)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  // Abstract candidate generator
  input logic                  cand_offer_i,
  input plw_cand_kind_e        cand_kind_i,
  input logic                  cand_wake_i,
  input logic            [1:0] cand_key_i,
  input logic                  occ_offer_i,
  input plw_occ_status_e       occ_status_i,
  input logic                  occ_wake_i,
  input logic                  occ_wake_enable_i,
  input logic                  occ_window_last_i,
  input logic            [1:0] occ_window_tag_i,
  input logic            [1:0] occ_budget_i,
  input logic                  occ_hist_clear_i,
  // Abstract decoder
  input logic                  trial_ready_i,
  input logic                  outcome_offer_i,
  input plw_result_e           outcome_result_i,
  input logic                  outcome_ps_rnti_i,
  // Report items, decisions and abort
  input logic                  item_ready_i,
  input logic            [2:0] wake_free_i,
  input logic                  abort_valid_i,
  input logic            [1:0] abort_tag_i,
  // Occasion whose candidates are tracked
  input logic                  pick_i
);

  typedef logic [CAND_WIDTH-1:0] cand_count_t;
  typedef logic [TRIAL_WIDTH-1:0] trial_count_t;

  // Abstract candidate generator
  occ_tag_t    next_tag_q;
  occ_bank_t   next_bank_q;
  cand_count_t cand_count_q;
  logic        cand_valid;
  plw_cand_t   cand;
  logic        cand_ready;
  logic        occ_valid;
  plw_occ_info_t occ;
  logic        occ_ready;
  logic        cand_fire;
  logic        occ_fire;

  assign cand_valid = cand_offer_i && (cand_count_q < cand_count_t'(CANDS));
  assign occ_valid  = occ_offer_i;
  assign cand_fire  = cand_valid && cand_ready;
  assign occ_fire   = occ_valid && occ_ready;

  always_comb begin
    cand          = '0;
    cand.raw_idx  = cand_idx_t'(cand_count_q);
    cand.kind     = cand_kind_i;
    cand.wake     = cand_wake_i;
    cand.ss_idx   = ss_idx_t'(cand_key_i);
    cand.al_log2  = al_log2_t'(cand_count_q);
    cand.rnti_mask = 8'h03;
  end

  // Give the first RNTI entry the PS-RNTI role
  always_comb begin
    occ                   = '0;
    occ.cmd.tag           = next_tag_q;
    occ.cmd.wake_occasion = occ_wake_i;
    occ.cmd.window_last   = occ_window_last_i;
    occ.cmd.window_tag    = 8'(occ_window_tag_i);
    occ.status            = occ_status_i;
    occ.error             = (occ_status_i == OCC_CMD_ERROR) ? CMD_ERR_EMPTY_MASK : CMD_ERR_NONE;
    occ.hist_clear        = occ_hist_clear_i;
    occ.raw_count         = cand_idx_t'(cand_count_q);
    occ.distinct_count    = cand_idx_t'(cand_count_q);
    occ.list_log2         = 2'd0;
    occ.wake.enable       = occ_wake_enable_i;
    occ.wake.budget       = 4'(occ_budget_i);
    occ.rnti[0].enable    = 1'b1;
    occ.rnti[0].ps_rnti   = 1'b1;
    occ.rnti[1].enable    = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_tag_q   <= '0;
      next_bank_q  <= '0;
      cand_count_q <= '0;
    end else if (occ_fire) begin
      next_tag_q   <= next_tag_q + 1'b1;
      next_bank_q  <= next_bank_q + 1'b1;
      cand_count_q <= '0;
    end else if (cand_fire) begin
      cand_count_q <= cand_count_q + 1'b1;
    end
  end

  // Unit under proof
  logic         trial_valid;
  plw_trial_t   trial;
  logic         outcome_valid;
  plw_outcome_t outcome;
  logic         outcome_ready;
  logic         item_valid;
  plw_item_t    item;
  logic         dec_abort_valid;
  logic [NUM_OCC_BANKS-1:0] dec_aborted;
  logic         trial_done;
  logic         trial_hit;

  plw_skip_ctrl u_skip (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cand_valid_i     (cand_valid),
    .cand_i           (cand),
    .cand_ready_o     (cand_ready),
    .occ_valid_i      (occ_valid),
    .occ_i            (occ),
    .occ_ready_o      (occ_ready),
    .trial_valid_o    (trial_valid),
    .trial_o          (trial),
    .trial_ready_i    (trial_ready_i),
    .outcome_valid_i  (outcome_valid),
    .outcome_i        (outcome),
    .outcome_ready_o  (outcome_ready),
    .item_valid_o     (item_valid),
    .item_o           (item),
    .item_ready_i     (item_ready_i),
    .wake_free_i      (wake_free_i),
    .abort_valid_i    (abort_valid_i),
    .abort_tag_i      (occ_tag_t'(abort_tag_i)),
    .dec_abort_valid_o(dec_abort_valid),
    .dec_aborted_o    (dec_aborted),
    .trial_done_o     (trial_done),
    .trial_hit_o      (trial_hit)
  );

  // Abstract decoder
  // Trials are answered in issue order after an arbitrary delay, with an
  // arbitrary result, so every outcome sequence the real decoder can give is covered.
  occ_tag_t     decode_tag_q  [TRIAL_DEPTH];
  cand_idx_t    decode_cand_q [TRIAL_DEPTH];
  trial_count_t decode_count_q;
  logic         trial_fire;
  logic         decode_push;
  logic         outcome_fire;

  assign trial_fire    = trial_valid && trial_ready_i;
  assign decode_push   = trial_fire && !trial.release_only;
  assign outcome_valid = outcome_offer_i && decode_count_q != '0;
  assign outcome_fire  = outcome_valid && outcome_ready;

  always_comb begin
    outcome          = '0;
    outcome.occ_tag  = decode_tag_q[0];
    outcome.cand_idx = decode_cand_q[0];
    outcome.result   = outcome_result_i;
    outcome.rnti_idx = outcome_ps_rnti_i ? 3'd0 : 3'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_count_q <= '0;
    end else begin
      decode_count_q <= decode_count_q + trial_count_t'(decode_push) - trial_count_t'(outcome_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < TRIAL_DEPTH; i++) begin
      if (outcome_fire) begin
        if (i + 1 < TRIAL_DEPTH) begin
          decode_tag_q[i]  <= decode_tag_q[i+1];
          decode_cand_q[i] <= decode_cand_q[i+1];
        end
        if (decode_push && trial_count_t'(i + 1) == decode_count_q) begin
          decode_tag_q[i]  <= trial.occ_tag;
          decode_cand_q[i] <= trial.cand_idx;
        end
      end else if (decode_push && trial_count_t'(i) == decode_count_q) begin
        decode_tag_q[i]  <= trial.occ_tag;
        decode_cand_q[i] <= trial.cand_idx;
      end
    end
  end

  // Summaries in command order
  occ_tag_t summary_tag_q;
  logic     item_fire;
  logic     summary_fire;

  assign item_fire    = item_valid && item_ready_i;
  assign summary_fire = item_fire && item.kind == ITEM_SUMMARY;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_tag_q <= '0;
    end else if (summary_fire) begin
      summary_tag_q <= summary_tag_q + 1'b1;
    end
  end

  // Track one chosen occasion
  logic                         tracking_q;
  occ_tag_t                     tracked_tag_q;
  occ_bank_t                    tracked_bank_q;
  logic                         reused_q;
  plw_occ_status_e              tracked_status_q;
  logic                         tracked_wake_q;
  cand_count_t                  tracked_count_q;
  plw_cand_kind_e [CANDS-1:0]   kind_q;
  logic           [CANDS-1:0]   eligible_q;
  logic           [CANDS-1:0]   issued_q;
  logic           [CANDS-1:0]   returned_q;
  logic           [CANDS-1:0]   kept_q;
  plw_disp_e      [CANDS-1:0]   kept_disp_q;
  logic                         aborted_q;
  logic                         start;
  logic                         tracked_abort;
  logic                         tracked_trial;
  logic                         tracked_outcome;
  logic                         tracked_summary;
  plw_disp_e                    outcome_disp;

  assign start           = occ_fire && pick_i && !tracking_q;
  // The bank can be loaded again before the summary item leaves, and its mark is then the
  // new command's
  assign tracked_abort   = dec_aborted[tracked_bank_q] && !reused_q;
  assign tracked_trial   = tracking_q && decode_push && trial.occ_tag == tracked_tag_q;
  assign tracked_outcome = tracking_q && outcome_fire && outcome.occ_tag == tracked_tag_q;
  assign tracked_summary = tracking_q && summary_fire && item.occ_tag == tracked_tag_q;

  always_comb begin
    case (outcome_result_i)
      RES_HIT:        outcome_disp = DISP_HIT;
      RES_CRC_FAIL:   outcome_disp = DISP_CRC_FAIL;
      RES_EARLY_STOP: outcome_disp = DISP_EARLY_STOP;
      default:        outcome_disp = DISP_ABORTED;
    endcase
  end

  // Record the candidates of the occasion being loaded
  plw_cand_kind_e [CANDS-1:0] load_kind_q;
  logic           [CANDS-1:0] load_wake_q;

  always_ff @(posedge clk_i) begin
    if (cand_fire) begin
      load_kind_q[cand_count_q] <= cand_kind_i;
      load_wake_q[cand_count_q] <= cand_wake_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      issued_q   <= '0;
      returned_q <= '0;
      kept_q     <= '0;
      aborted_q  <= 1'b0;
      reused_q   <= 1'b0;
    end else if (start) begin
      tracking_q <= 1'b1;
      issued_q   <= '0;
      returned_q <= '0;
      kept_q     <= '0;
      aborted_q  <= 1'b0;
      reused_q   <= 1'b0;
    end else if (tracking_q) begin
      if (tracked_summary) begin
        tracking_q <= 1'b0;
      end
      if (occ_fire && next_bank_q == tracked_bank_q) begin
        reused_q <= 1'b1;
      end
      if (tracked_abort) begin
        aborted_q <= 1'b1;
      end
      for (int unsigned c = 0; c < CANDS; c++) begin
        if (tracked_trial && trial.cand_idx == cand_idx_t'(c)) begin
          issued_q[c] <= 1'b1;
        end
        // An outcome counts unless the abort reached the bank first
        if (tracked_outcome && outcome.cand_idx == cand_idx_t'(c)) begin
          returned_q[c] <= 1'b1;
          kept_q[c]     <= !(aborted_q || tracked_abort);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      tracked_tag_q    <= next_tag_q;
      tracked_bank_q   <= next_bank_q;
      tracked_status_q <= occ_status_i;
      tracked_wake_q   <= occ_wake_i && occ_wake_enable_i;
      tracked_count_q  <= cand_count_q;
      for (int unsigned c = 0; c < CANDS; c++) begin
        kind_q[c]     <= load_kind_q[c];
        eligible_q[c] <= load_wake_q[c] && occ_wake_i && occ_wake_enable_i;
      end
    end
    for (int unsigned c = 0; c < CANDS; c++) begin
      if (tracked_outcome && outcome.cand_idx == cand_idx_t'(c)) begin
        kept_disp_q[c] <= outcome_disp;
      end
    end
  end

  // Judge each trial, outcome and summary of the tracked occasion
  logic      trial_ok;
  logic      outcome_ok;
  logic      table_ok;
  logic      drained_ok;
  plw_disp_e disposition;

  always_comb begin
    trial_ok   = 1'b1;
    outcome_ok = 1'b1;
    table_ok   = 1'b1;
    drained_ok = 1'b1;

    // Only a loaded normal candidate of an accepted command decodes, once
    if (tracked_trial) begin
      if (trial.occ_bank != tracked_bank_q) begin
        trial_ok = 1'b0;
      end
      for (int unsigned c = 0; c < CANDS; c++) begin
        if (trial.cand_idx == cand_idx_t'(c)
            && (issued_q[c] || kind_q[c] != CAND_NORMAL || tracked_status_q != OCC_OK
                || cand_count_t'(c) >= tracked_count_q)) begin
          trial_ok = 1'b0;
        end
      end
      if (32'(trial.cand_idx) >= CANDS) begin
        trial_ok = 1'b0;
      end
    end

    // Each trial returns once
    if (tracked_outcome) begin
      for (int unsigned c = 0; c < CANDS; c++) begin
        if (outcome.cand_idx == cand_idx_t'(c) && (!issued_q[c] || returned_q[c])) begin
          outcome_ok = 1'b0;
        end
      end
    end

    // Every candidate has exactly the disposition its history allows
    if (tracked_summary) begin
      for (int unsigned c = 0; c < CANDS; c++) begin
        disposition = item.disposition[c];
        if (tracked_status_q != OCC_OK || cand_count_t'(c) >= tracked_count_q) begin
          table_ok &= disposition == DISP_NONE;
        end else if (kind_q[c] == CAND_DUPLICATE) begin
          table_ok &= disposition == DISP_DUPLICATE && !issued_q[c];
        end else if (kind_q[c] == CAND_INFEASIBLE) begin
          table_ok &= disposition == DISP_INFEASIBLE && !issued_q[c];
        end else if (kept_q[c]) begin
          table_ok &= disposition == kept_disp_q[c];
        end else if (issued_q[c]) begin
          table_ok &= disposition == DISP_ABORTED && aborted_q;
        end else begin
          table_ok &= (disposition == DISP_ABORTED && aborted_q)
              || (eligible_q[c] && disposition inside {DISP_FOUND, DISP_BUDGET, DISP_WINDOW});
        end
        // An aborted occasion reports before its discarded trials return
        if (issued_q[c] && !returned_q[c] && !aborted_q) begin
          drained_ok = 1'b0;
        end
      end
      for (int unsigned c = CANDS; c < MAX_RAW_CANDIDATES; c++) begin
        table_ok &= item.disposition[c] == DISP_NONE;
      end
      table_ok &= item.status == (aborted_q ? OCC_ABORTED : tracked_status_q);
    end
  end

  // Count checked summaries
  int unsigned checks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_q <= 0;
    end else if (tracked_summary) begin
      checks_q <= checks_q + 1;
    end
  end

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume (wake_free_i <= 3'(WAKE_FIFO_DEPTH));
  end
`endif

  // Assertions
  // verible-verilog-format: off
  plw_formal_skip_summary_order :
  assert property (@(posedge clk_i) !rst_ni || !summary_fire || item.occ_tag == summary_tag_q);

  plw_formal_skip_summary_once :
  assert property (@(posedge clk_i) !rst_ni || !summary_fire || summary_tag_q != next_tag_q);

  plw_formal_skip_trial_once :
  assert property (@(posedge clk_i) !rst_ni || trial_ok);

  plw_formal_skip_outcome_once :
  assert property (@(posedge clk_i) !rst_ni || outcome_ok);

  plw_formal_skip_disposition :
  assert property (@(posedge clk_i) !rst_ni || table_ok);

  plw_formal_skip_drained :
  assert property (@(posedge clk_i) !rst_ni || drained_ok);

  // Reach a summary with a decode, a wake-up skip and an abort
  plw_formal_skip_cover_decode :
  cover property (@(posedge clk_i) rst_ni && tracked_summary && (kept_q != '0));

  plw_formal_skip_cover_wake :
  cover property (@(posedge clk_i) rst_ni && tracked_summary && (eligible_q & ~issued_q) != '0);

  plw_formal_skip_cover_abort :
  cover property (@(posedge clk_i) rst_ni && tracked_summary && aborted_q && (issued_q != '0));

  plw_formal_skip_trial_depth :
  assert property (@(posedge clk_i) !rst_ni || decode_count_q <= trial_count_t'(TRIAL_DEPTH));

`ifndef FORMAL
  plw_skip_summary_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    summary_fire |-> item.occ_tag == summary_tag_q && summary_tag_q != next_tag_q);

  plw_skip_trial_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_trial |-> trial_ok);

  plw_skip_outcome_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_outcome |-> outcome_ok);

  plw_skip_disposition :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_summary |-> table_ok && drained_ok);

  plw_skip_trial_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decode_push && !outcome_fire |-> decode_count_q < trial_count_t'(TRIAL_DEPTH));

  plw_skip_summary_ends_tracking :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_summary |=> !tracking_q);
`endif
  // verible-verilog-format: on

endmodule
