// Skip controller command bank

module plw_skip_ctrl_bank
  import plw_pkg::*;
#(
  localparam int unsigned KEY_WIDTH = $bits(ss_idx_t) + $bits(al_log2_t) + 3
) (
  input  logic                                                  clk_i,
  input  logic                                                  rst_ni,
  input  logic                                                  clear_i,
  input  logic                                                  cand_valid_i,
  input  plw_cand_t                                             cand_i,
  input  logic                                                  occ_valid_i,
  input  plw_occ_info_t                                         occ_i,
  input  logic                                                  abort_i,
  input  logic                                                  issue_valid_i,
  input  cand_idx_t                                             issue_idx_i,
  input  logic                                                  result_valid_i,
  input  cand_idx_t                                             result_idx_i,
  input  plw_disp_e                                             result_disp_i,
  input  logic                                                  skip_valid_i,
  input  plw_disp_e                                             skip_disp_i,
  output plw_occ_info_t                                         occ_o,
  output logic                                                  aborted_o,
  output logic                                                  wake_command_o,
  output plw_disp_e     [MAX_RAW_CANDIDATES-1:0]                disposition_o,
  output logic          [MAX_RAW_CANDIDATES-1:0]                normal_todo_o,
  output logic          [MAX_RAW_CANDIDATES-1:0]                wake_todo_o,
  output logic          [MAX_RAW_CANDIDATES-1:0][KEY_WIDTH-1:0] key_o,
  output logic                                                  complete_o,
  output cand_idx_t                                             decoded_count_o,
  output cand_idx_t                                             hit_count_o
);

  plw_occ_info_t occ_q;
  logic aborted_q;
  plw_disp_e [MAX_RAW_CANDIDATES-1:0] disposition_q;
  logic [MAX_RAW_CANDIDATES-1:0] exists_q;
  logic [MAX_RAW_CANDIDATES-1:0] decode_q;
  logic [MAX_RAW_CANDIDATES-1:0] wake_q;
  logic [MAX_RAW_CANDIDATES-1:0] normal_todo_q;
  logic [MAX_RAW_CANDIDATES-1:0] wake_todo_q;
  logic [MAX_RAW_CANDIDATES-1:0][KEY_WIDTH-1:0] key_q;
  cand_idx_t decoded_count_q;
  cand_idx_t hit_count_q;

  // Wake handling applies only in an enabled wake-up occasion
  logic occ_wake_command;
  logic occ_ok;
  logic [MAX_RAW_CANDIDATES-1:0] occ_exists;

  assign occ_ok = (occ_i.status == OCC_OK);
  assign occ_wake_command = occ_i.cmd.wake_occasion && occ_i.wake.enable;

  always_comb begin
    for (int unsigned i = 0; i < MAX_RAW_CANDIDATES; i++) begin
      occ_exists[i] = occ_ok && (i < 32'(occ_i.raw_count));
    end
  end

  // Stored occasion fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q <= '0;
      aborted_q <= 1'b0;
      decoded_count_q <= '0;
      hit_count_q <= '0;
    end else if (clear_i) begin
      aborted_q <= 1'b0;
      decoded_count_q <= '0;
      hit_count_q <= '0;
    end else begin
      if (occ_valid_i) begin
        occ_q <= occ_i;
      end
      if (abort_i) begin
        aborted_q <= 1'b1;
      end
      if (result_valid_i && (result_disp_i inside {DISP_HIT, DISP_CRC_FAIL, DISP_EARLY_STOP})) begin
        decoded_count_q <= decoded_count_q + 1'b1;
      end
      if (result_valid_i && (result_disp_i == DISP_HIT)) begin
        hit_count_q <= hit_count_q + 1'b1;
      end
    end
  end

  // Candidate keys for the history match
  always_ff @(posedge clk_i) begin
    if (cand_valid_i) begin
      key_q[cand_i.raw_idx] <= {cand_i.ss_idx, cand_i.al_log2, cand_i.m};
    end
  end

  // Disposition table and decode vectors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disposition_q <= '{default: DISP_NONE};
      exists_q <= '0;
      decode_q <= '0;
      wake_q <= '0;
      normal_todo_q <= '0;
      wake_todo_q <= '0;
    end else if (clear_i) begin
      disposition_q <= '{default: DISP_NONE};
      exists_q <= '0;
      decode_q <= '0;
      wake_q <= '0;
      normal_todo_q <= '0;
      wake_todo_q <= '0;
    end else begin
      // Load a candidate
      if (cand_valid_i) begin
        case (cand_i.kind)
          CAND_DUPLICATE: disposition_q[cand_i.raw_idx] <= DISP_DUPLICATE;
          CAND_INFEASIBLE: disposition_q[cand_i.raw_idx] <= DISP_INFEASIBLE;
          CAND_NORMAL: begin
            decode_q[cand_i.raw_idx] <= 1'b1;
            wake_q[cand_i.raw_idx]   <= cand_i.wake;
          end
          default: ;
        endcase
      end

      // Close the list
      if (occ_valid_i) begin
        exists_q <= occ_exists;
        normal_todo_q <= decode_q & occ_exists & ~(wake_q &{MAX_RAW_CANDIDATES{occ_wake_command}});
        wake_todo_q <= decode_q & occ_exists & wake_q & {MAX_RAW_CANDIDATES{occ_wake_command}};
        if (!occ_ok) begin
          disposition_q <= '{default: DISP_NONE};
        end
      end

      // Abort every undecided candidate. A skip or an outcome in the same cycle decided its
      // candidates before the abort, so both are applied after it and win.
      if (abort_i) begin
        for (int unsigned i = 0; i < MAX_RAW_CANDIDATES; i++) begin
          if (exists_q[i] && (disposition_q[i] == DISP_NONE)) begin
            disposition_q[i] <= DISP_ABORTED;
          end
        end
        normal_todo_q <= '0;
        wake_todo_q   <= '0;
      end

      // Issue and skip
      if (issue_valid_i) begin
        normal_todo_q[issue_idx_i] <= 1'b0;
        wake_todo_q[issue_idx_i]   <= 1'b0;
      end
      if (skip_valid_i) begin
        for (int unsigned i = 0; i < MAX_RAW_CANDIDATES; i++) begin
          if (wake_todo_q[i]) begin
            disposition_q[i] <= skip_disp_i;
          end
        end
        wake_todo_q <= '0;
      end

      // Record the outcome
      if (result_valid_i) begin
        disposition_q[result_idx_i] <= result_disp_i;
      end
    end
  end

  // Table complete
  always_comb begin
    complete_o = 1'b1;
    for (int unsigned i = 0; i < MAX_RAW_CANDIDATES; i++) begin
      if (exists_q[i] && (disposition_q[i] == DISP_NONE)) begin
        complete_o = 1'b0;
      end
    end
  end

  assign occ_o = occ_q;
  assign aborted_o = aborted_q;
  assign wake_command_o = occ_q.cmd.wake_occasion && occ_q.wake.enable &&
                          (occ_q.status != OCC_FLUSHED);
  assign disposition_o = disposition_q;
  assign normal_todo_o = normal_todo_q;
  assign wake_todo_o = wake_todo_q;
  assign key_o = key_q;
  assign decoded_count_o = decoded_count_q;
  assign hit_count_o = hit_count_q;

  function automatic logic all_hold(plw_disp_e [MAX_RAW_CANDIDATES-1:0] table_value,
                                    logic [MAX_RAW_CANDIDATES-1:0] mask, plw_disp_e value);
    for (int unsigned i = 0; i < MAX_RAW_CANDIDATES; i++) begin
      if (mask[i] && (table_value[i] != value)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  (* unused *) logic unused_cand;
  assign unused_cand = ^{cand_i.dup_of, cand_i.ss_mask, cand_i.cell_entry, cand_i.cell_mask,
                         cand_i.size_class, cand_i.first_cce, cand_i.rnti_mask,
                         cand_i.ue_scrambling};

  // Assertions
  plw_bank_cand_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_i |-> (32'(cand_i.raw_idx) < MAX_RAW_CANDIDATES));

  plw_bank_result_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_i |-> exists_q[result_idx_i]);

  plw_bank_result_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_i && !aborted_q |-> (disposition_q[result_idx_i] == DISP_NONE));

  plw_bank_issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_i |-> (normal_todo_q[issue_idx_i] || wake_todo_q[issue_idx_i]));

  // A skip keeps its disposition against an abort in the same cycle
  plw_bank_skip_given :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_valid_i |=> all_hold(
      disposition_q, $past(wake_todo_q), $past(skip_disp_i)
  ));

  plw_bank_todo_undecided :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((normal_todo_q | wake_todo_q) & ~exists_q) == '0);

endmodule
