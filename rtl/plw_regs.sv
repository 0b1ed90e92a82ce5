// Register block and occasion queue

module plw_regs
  import plw_pkg::*;
#(
  parameter type apb_req_t = plw_apb_req_t,
  parameter type apb_rsp_t = plw_apb_rsp_t,
  parameter int unsigned OCC_QUEUE_DEPTH = 8
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  apb_req_t         apb_req_i,
  output apb_rsp_t         apb_rsp_o,
  output logic             queue_valid_o,
  output plw_queue_entry_t queue_entry_o,
  input  logic             queue_ready_i,
  output plw_cfg_t         cfg_o,
  output epoch_t           epoch_o,
  output logic             abort_valid_o,
  output occ_tag_t         abort_tag_o,
  output plw_ring_cfg_t    ring_cfg_o,
  output logic             ring_reset_o,
  output logic             axi_error_clear_o,
  output plw_clock_ctrl_t  clock_ctrl_o,
  input  ring_ptr_t        ring_wr_ptr_i,
  input  logic             ring_idle_i,
  input  logic             ring_full_event_i,
  input  logic             axi_error_i,
  input  ring_ptr_t        axi_error_index_i,
  input  logic             occ_done_i,
  input  logic             llr_release_valid_i,
  input  occ_tag_t         llr_release_tag_i,
  input  logic             trial_done_i,
  input  logic             trial_hit_i,
  input  logic             wake_decision_i,
  output logic             irq_o
);
endmodule
