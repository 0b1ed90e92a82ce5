// Report writer and decoder clock-gate control

module plw_report_wr
  import plw_pkg::*;
#(
  parameter type axi_req_t = plw_axi_req_t,
  parameter type axi_rsp_t = plw_axi_rsp_t,
  parameter logic [AXI_ID_BITS-1:0] AXI_ID = '0,
  parameter int unsigned AXI_MAX_OUTSTANDING = 4
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            rec_valid_i,
  input  plw_record_t     rec_i,
  output logic            rec_ready_o,
  output axi_req_t        axi_req_o,
  input  axi_rsp_t        axi_rsp_i,
  input  plw_ring_cfg_t   ring_cfg_i,
  input  logic            ring_reset_i,
  input  logic            axi_error_clear_i,
  output ring_ptr_t       ring_wr_ptr_o,
  output logic            ring_idle_o,
  output logic            ring_full_event_o,
  output logic            axi_error_o,
  output ring_ptr_t       axi_error_index_o,
  output logic            occ_done_o,
  input  plw_clock_ctrl_t clock_ctrl_i,
  input  logic            dec_busy_i,
  input  logic            ctx_full_i,
  output logic            dec_clk_en_o
);
endmodule
