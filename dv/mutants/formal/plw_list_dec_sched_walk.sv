// Schedule walker node invariant

module plw_list_dec_sched_walk
  import plw_pkg::*;
(
  input  logic [         1:0] both__u_sched__walk_q,
  input  logic [         3:0] both__u_sched__stage_q,
  input  logic [N_MAX_LOG2:0] both__u_sched__lo_q,
  input  logic [         3:0] both__held_n_log2_q,
  output logic                holds
);

  // Walk states that visit a node next
  localparam logic [1:0] WALK_VISIT = 2'd1;
  localparam logic [1:0] WALK_RIGHT = 2'd2;

  logic [N_MAX_LOG2+1:0] node_size;
  logic [N_MAX_LOG2+1:0] node_end;
  logic                  aligned;
  logic                  within_code;

  // The next node starts on a multiple of its size and ends within the code
  assign node_size = (N_MAX_LOG2 + 2)'(1) << both__u_sched__stage_q;
  assign node_end = (N_MAX_LOG2 + 2)'(both__u_sched__lo_q) + node_size;
  assign aligned = ((N_MAX_LOG2 + 2)'(both__u_sched__lo_q) & (node_size - 1'b1)) == '0;
  assign within_code = (both__u_sched__stage_q <= both__held_n_log2_q)
                  && (node_end <= ((N_MAX_LOG2 + 2)'(1) << both__held_n_log2_q));

  assign holds = (both__held_n_log2_q <= 4'(N_MAX_LOG2))
                 && (((both__u_sched__walk_q != WALK_VISIT) && (both__u_sched__walk_q != WALK_RIGHT))
                     || (aligned && within_code));

endmodule
