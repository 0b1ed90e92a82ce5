// Skip controller report items

module plw_skip_ctrl_report
  import plw_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   summary_fire_i,
  input  logic                                   dci_fire_i,
  input  logic                                   default_fire_i,
  input  plw_occ_info_t                          retire_occ_i,
  input  logic                                   retire_aborted_i,
  input  plw_disp_e     [MAX_RAW_CANDIDATES-1:0] retire_disposition_i,
  input  cand_idx_t                              retire_decoded_count_i,
  input  cand_idx_t                              retire_hit_count_i,
  input  plw_occ_info_t                          head_occ_i,
  input  plw_cand_t                              head_cand_i,
  input  plw_outcome_t                           outcome_i,
  input  logic                                   wake_hit_i,
  input  plw_occ_info_t                          issue_occ_i,
  input  logic          [                   7:0] default_window_tag_i,
  output logic                                   item_free_o,
  output logic                                   item_has_decision_o,
  output logic                                   item_valid_o,
  output plw_item_t                              item_o,
  input  logic                                   item_ready_i
);

  logic item_valid_q;
  plw_item_t item_q;
  plw_item_t dci_item;
  plw_item_t summary_item;
  plw_item_t default_item;
  plw_class_cfg_t head_class;

  assign head_class = head_occ_i.size_class[head_cand_i.size_class];

  // DCI of a hit
  always_comb begin
    dci_item = '0;
    dci_item.kind = ITEM_DCI;
    dci_item.occ_tag = head_occ_i.cmd.tag;
    dci_item.epoch = head_occ_i.epoch;
    dci_item.slot = head_occ_i.cmd.slot;
    dci_item.window_tag = head_occ_i.cmd.window_tag;
    dci_item.wake_occasion = head_occ_i.cmd.wake_occasion;
    dci_item.window_last = head_occ_i.cmd.window_last;
    dci_item.cmd_cell_mask = head_occ_i.cmd.cell_mask;
    dci_item.cand_idx = head_cand_i.raw_idx;
    dci_item.ss_idx = head_cand_i.ss_idx;
    dci_item.ss_mask = head_cand_i.ss_mask;
    dci_item.cell_mask = head_cand_i.cell_mask;
    dci_item.al_log2 = head_cand_i.al_log2;
    dci_item.m = head_cand_i.m;
    dci_item.first_cce = head_cand_i.first_cce;
    dci_item.size_class = head_cand_i.size_class;
    dci_item.payload_size = head_class.payload_size;
    dci_item.rnti_idx = outcome_i.rnti_idx;
    dci_item.rnti_value = head_occ_i.rnti[outcome_i.rnti_idx].value;
    dci_item.metric = outcome_i.metric;
    dci_item.bits = outcome_i.bits;
    dci_item.fields = head_class.fields;
    dci_item.cif_valid = head_class.cif_valid;
    dci_item.cif_position = head_class.cif_position;
    dci_item.n_ci = head_occ_i.n_ci;
    dci_item.wake_hit = wake_hit_i;
    dci_item.wake_position = head_class.wake_position;
    dci_item.dormancy_bits = head_class.dormancy_bits;
  end

  // Summary of the oldest command
  always_comb begin
    summary_item = '0;
    summary_item.kind = ITEM_SUMMARY;
    summary_item.occ_tag = retire_occ_i.cmd.tag;
    summary_item.epoch = retire_occ_i.epoch;
    summary_item.slot = retire_occ_i.cmd.slot;
    summary_item.window_tag = retire_occ_i.cmd.window_tag;
    summary_item.wake_occasion = retire_occ_i.cmd.wake_occasion;
    summary_item.window_last = retire_occ_i.cmd.window_last;
    summary_item.cmd_cell_mask = retire_occ_i.cmd.cell_mask;
    summary_item.status = retire_aborted_i ? OCC_ABORTED : retire_occ_i.status;
    summary_item.error = retire_occ_i.error;
    summary_item.raw_count = (retire_occ_i.status == OCC_OK) ? retire_occ_i.raw_count : '0;
    summary_item.decoded_count = retire_decoded_count_i;
    summary_item.hit_count = retire_hit_count_i;
    summary_item.disposition = retire_disposition_i;
  end

  // Default decision of the issuing command
  always_comb begin
    default_item = '0;
    default_item.kind = ITEM_DEFAULT;
    default_item.occ_tag = issue_occ_i.cmd.tag;
    default_item.epoch = issue_occ_i.epoch;
    default_item.slot = issue_occ_i.cmd.slot;
    default_item.window_tag = default_window_tag_i;
    default_item.wake_occasion = issue_occ_i.cmd.wake_occasion;
    default_item.window_last = issue_occ_i.cmd.window_last;
    default_item.cmd_cell_mask = issue_occ_i.cmd.cell_mask;
    default_item.default_wake = issue_occ_i.wake.default_wake;
  end

  // Item register
  assign item_free_o = !item_valid_q || item_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= 1'b0;
    end else if (item_free_o) begin
      item_valid_q <= summary_fire_i || dci_fire_i || default_fire_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (summary_fire_i) begin
      item_q <= summary_item;
    end else if (dci_fire_i) begin
      item_q <= dci_item;
    end else if (default_fire_i) begin
      item_q <= default_item;
    end
  end

  assign item_has_decision_o = item_valid_q &&
      ((item_q.kind == ITEM_DEFAULT) || ((item_q.kind == ITEM_DCI) && item_q.wake_hit));
  assign item_valid_o = item_valid_q;
  assign item_o = item_q;

  (* unused *) logic unused_fields;
  always_comb begin
    unused_fields = ^{outcome_i.occ_tag, outcome_i.cand_idx, outcome_i.result, head_cand_i.kind,
                      head_cand_i.dup_of, head_cand_i.cell_entry, head_cand_i.rnti_mask,
                      head_cand_i.ue_scrambling, head_cand_i.wake, head_class.rnti_mask, retire_occ_i, head_occ_i,
                      issue_occ_i};
  end

  // Assertions
  plw_report_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {summary_fire_i, dci_fire_i, default_fire_i}
  ));

  plw_report_fire_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    summary_fire_i || dci_fire_i || default_fire_i |-> item_free_o);

  plw_report_item_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid_o && !item_ready_i |=> item_valid_o && $stable(
      item_o
  ));

  // Idle in reset, past the power-up edge
  plw_report_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !item_valid_o);

endmodule
