// Schedule walker low bound relation

module plw_list_dec_sched_relax (
  input  logic [9:0] gold__lo_q,
  input  logic [9:0] gate__lo_q,
  input  logic [1:0] both__walk_q,
  output logic       holds
);

  // The low bound matters only while the walk is away from idle
  localparam logic [1:0] WALK_IDLE = 2'd0;

  assign holds = (gold__lo_q == gate__lo_q) || (both__walk_q == WALK_IDLE);

endmodule
