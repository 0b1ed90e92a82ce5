// List decoder stop bound proof harness

module plw_list_dec_formal
  import plw_pkg::*;
  import plw_dec_pkg::*;
#(
  parameter  int unsigned LIST_MAX   = 2,
  // Cycles from an abort or early stop to the outcome, from the interface specification
  parameter  int unsigned STOP_BOUND = 16,
  localparam int unsigned CANDIDATES = 2 * LIST_MAX
) (
  input logic                                   clk_i,
  input logic                                   rst_ni,
  // Front and trial contexts
  input logic                [             1:0] ctx_fill_i,
  input plw_ctx_info_t       [             1:0] ctx_info_i,
  input llr_t                [LLRS_PER_BEAT-1:0] ctx_llr_rd_data_i,
  input logic                [             7:0] ctx_pi_rd_data_i,
  input logic                [NUM_OCC_BANKS-1:0] aborted_i,
  input logic                                   outcome_ready_i,
  // Abstract sorter and CRC check
  input logic                                   sort_valid_i,
  input logic                [     LIST_MAX-1:0] sort_survivor_valid_i,
  input cand_t               [     LIST_MAX-1:0] sort_survivor_i,
  input pm_t                 [     LIST_MAX-1:0] sort_metric_i,
  input logic                                   crc_pi_rd_en_i,
  input logic                [             7:0] crc_pi_rd_addr_i,
  input logic                                   crc_event_ready_i,
  input logic                                   crc_early_stop_i,
  input logic                                   crc_result_valid_i,
  input plw_dec_crc_result_t                    crc_result_i
);

  // Hold each context until the decoder releases it, and hand the decoder the older one
  logic          [1:0] ctx_full_q;
  logic                ctx_release;
  logic          [1:0] ctx_release_mask;
  plw_ctx_info_t [1:0] ctx_info_q;
  logic                selected_q;

  assign ctx_release_mask = ctx_release ? (2'b01 << selected_q) : 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_full_q <= '0;
    end else begin
      ctx_full_q <= (ctx_full_q & ~ctx_release_mask) | (ctx_fill_i & ~ctx_full_q);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      if (ctx_fill_i[c] && !ctx_full_q[c]) begin
        ctx_info_q[c] <= ctx_info_i[c];
      end
    end
  end

  // Unit under proof
  logic                                   ctx_llr_rd_en;
  logic               [CTX_ROW_WIDTH-1:0] ctx_llr_rd_addr;
  logic                                   ctx_pi_rd_en;
  logic               [              7:0] ctx_pi_rd_addr;
  logic                                   outcome_valid;
  plw_outcome_t                           outcome;
  logic                                   busy;
  logic                                   sort_valid;
  logic               [   CANDIDATES-1:0] sort_cand_valid;
  pm_t                [   CANDIDATES-1:0] sort_metric;
  path_count_t                            sort_keep;
  logic                                   crc_start;
  logic                                   crc_clear;
  payload_len_t                           crc_payload_size;
  bit_idx_t                               crc_k;
  rnti_mask_t                             crc_rnti_mask;
  rnti_t              [    NUM_RNTIS-1:0] crc_rnti_value;
  logic               [              7:0] crc_pi_rd_data;
  logic                                   crc_event_valid;
  plw_dec_event_t                         crc_event;

  plw_list_dec #(
`ifndef FORMAL
    .LIST_MAX(LIST_MAX)
`endif
  ) u_dec (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ctx_valid_i          (ctx_full_q[selected_q]),
    .ctx_info_i           (ctx_info_q[selected_q]),
    .ctx_release_o        (ctx_release),
    .ctx_llr_rd_en_o      (ctx_llr_rd_en),
    .ctx_llr_rd_addr_o    (ctx_llr_rd_addr),
    .ctx_llr_rd_data_i    (ctx_llr_rd_data_i),
    .ctx_pi_rd_en_o       (ctx_pi_rd_en),
    .ctx_pi_rd_addr_o     (ctx_pi_rd_addr),
    .ctx_pi_rd_data_i     (ctx_pi_rd_data_i),
    .aborted_i            (aborted_i),
    .outcome_valid_o      (outcome_valid),
    .outcome_o            (outcome),
    .outcome_ready_i      (outcome_ready_i),
    .busy_o               (busy),
    .sort_valid_o         (sort_valid),
    .sort_cand_valid_o    (sort_cand_valid),
    .sort_metric_o        (sort_metric),
    .sort_keep_o          (sort_keep),
    .sort_valid_i         (sort_valid_i),
    .sort_survivor_valid_i(sort_survivor_valid_i),
    .sort_survivor_i      (sort_survivor_i),
    .sort_metric_i        (sort_metric_i),
    .crc_start_o          (crc_start),
    .crc_clear_o          (crc_clear),
    .crc_payload_size_o   (crc_payload_size),
    .crc_k_o              (crc_k),
    .crc_rnti_mask_o      (crc_rnti_mask),
    .crc_rnti_value_o     (crc_rnti_value),
    .crc_pi_rd_en_i       (crc_pi_rd_en_i),
    .crc_pi_rd_addr_i     (crc_pi_rd_addr_i),
    .crc_pi_rd_data_o     (crc_pi_rd_data),
    .crc_event_valid_o    (crc_event_valid),
    .crc_event_o          (crc_event),
    .crc_event_ready_i    (crc_event_ready_i),
    .crc_early_stop_i     (crc_early_stop_i),
    .crc_result_valid_i   (crc_result_valid_i),
    .crc_result_i         (crc_result_i)
  );

  // Follow the running trial
  logic      running_q;
  occ_tag_t  running_tag_q;
  occ_bank_t running_bank_q;
  logic     start;
  logic     outcome_fire;

  assign start        = !busy && ctx_full_q[selected_q];
  assign outcome_fire = outcome_valid && outcome_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      selected_q     <= 1'b0;
      running_q      <= 1'b0;
      running_tag_q  <= '0;
      running_bank_q <= '0;
    end else begin
      if (start) begin
        running_q      <= 1'b1;
        running_tag_q  <= ctx_info_q[selected_q].trial.occ_tag;
        running_bank_q <= ctx_info_q[selected_q].trial.occ_bank;
      end
      if (outcome_fire) begin
        running_q  <= 1'b0;
        selected_q <= !selected_q;
      end
    end
  end

  // Count cycles from a stop request to the outcome
  logic [4:0] stop_wait_q;
  logic       stop_request;

  assign stop_request = running_q && !outcome_valid
                        && (aborted_i[running_bank_q] || crc_early_stop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_wait_q <= '0;
    end else if (outcome_valid || !running_q) begin
      stop_wait_q <= '0;
    end else if (stop_request || stop_wait_q != '0) begin
      stop_wait_q <= stop_wait_q + 1'b1;
    end
  end

  // Count finished trials
  int unsigned checks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_q <= 0;
    end else if (outcome_fire) begin
      checks_q <= checks_q + 1;
    end
  end

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Smallest code with list size 1 or 2
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    for (int c = 0; c < 2; c++) begin
      assume (ctx_info_i[c].n_log2 == 4'(N_MIN_LOG2));
      assume (ctx_info_i[c].trial.list_log2 <= 2'(1));
    end
  end
`endif

  // Assertions
  // verible-verilog-format: off
  plw_formal_dec_stop_bound :
  assert property (@(posedge clk_i) !rst_ni || stop_wait_q <= 5'(STOP_BOUND));

  // Reach a stop of a running trial and a full outcome
  plw_formal_dec_cover_stop :
  cover property (@(posedge clk_i) rst_ni && stop_request && aborted_i[running_bank_q]);

  plw_formal_dec_cover_outcome :
  cover property (@(posedge clk_i) rst_ni && outcome_valid && stop_wait_q != '0);

  plw_formal_dec_busy_tracks :
  assert property (@(posedge clk_i) !rst_ni || busy == running_q);

  plw_formal_dec_outcome_tag :
  assert property (@(posedge clk_i) !rst_ni || !outcome_valid || outcome.occ_tag == running_tag_q);

`ifndef FORMAL
  plw_dec_stop_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stop_request |-> ##[0:STOP_BOUND] outcome_valid);

  plw_dec_outcome_own_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outcome_valid |-> outcome.occ_tag == running_tag_q);
`endif
  // verible-verilog-format: on

endmodule
