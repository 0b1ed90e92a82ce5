// Schedule walker with the decoder's held code length

module plw_list_dec_sched_held
  import plw_pkg::*;
  import plw_dec_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       start_i,
  input  logic                       stop_i,
  input  logic           [      3:0] n_log2_i,
  input  logic           [N_MAX-1:0] frozen_i,
  output logic                       instr_valid_o,
  output plw_dec_instr_t             instr_o,
  input  logic                       instr_ready_i
);

  // Hold the code length of the latest start, as the decoder holds its context
  logic [3:0] start_n_log2;
  logic [3:0] held_n_log2_q;
  logic [3:0] n_log2;

  assign start_n_log2 = (n_log2_i > 4'(N_MAX_LOG2)) ? 4'(N_MAX_LOG2) : n_log2_i;
  assign n_log2 = start_i ? start_n_log2 : held_n_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_n_log2_q <= '0;
    end else if (start_i) begin
      held_n_log2_q <= start_n_log2;
    end
  end

  plw_list_dec_sched u_sched (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (start_i),
    .stop_i       (stop_i),
    .n_log2_i     (n_log2),
    .frozen_i     (frozen_i),
    .instr_valid_o(instr_valid_o),
    .instr_o      (instr_o),
    .instr_ready_i(instr_ready_i)
  );

endmodule
