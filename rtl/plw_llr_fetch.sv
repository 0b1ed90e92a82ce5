// CCE-to-REG demapper and LLR fetch

module plw_llr_fetch
  import plw_pkg::*;
#(
  parameter type llr_req_t = plw_llr_req_t,
  parameter type llr_rsp_t = plw_llr_rsp_t,
  parameter int unsigned LLR_READ_LATENCY = 2
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          trial_valid_i,
  input  plw_trial_t    trial_i,
  output logic          trial_ready_o,
  output llr_req_t      llr_req_o,
  input  llr_rsp_t      llr_rsp_i,
  output logic          trial_valid_o,
  output plw_trial_t    trial_o,
  input  logic          trial_ready_i,
  output logic          beat_valid_o,
  output plw_llr_beat_t beat_o,
  input  logic          beat_ready_i,
  output logic          release_valid_o,
  output occ_tag_t      release_tag_o
);

  localparam int unsigned MAX_PRBS = 6 * MAX_GROUPS;
  localparam int unsigned SKID_DEPTH = 32'd1 << $clog2(LLR_READ_LATENCY + 32'd4);
  localparam int unsigned SKID_COUNT_WIDTH = unsigned'($clog2(SKID_DEPTH + 32'd1));
  localparam int unsigned TRIAL_DEPTH = 2;
  localparam int unsigned AHEAD_WIDTH = 4;

  // Trial queue toward the descrambler
  plw_trial_t trial_mem_q[TRIAL_DEPTH];
  logic trial_write_q;
  logic trial_read_q;
  logic [1:0] trial_count_q;
  logic [AHEAD_WIDTH-1:0] trials_ahead_q;
  logic trial_push;
  logic trial_pop;
  logic beat_done;

  // Map to walk
  logic map_valid;
  logic map_ready;
  logic map_room;
  logic walk_ready;
  plw_trial_t map_trial;
  logic [MAX_PRBS-1:0] map_prbs;

  // Walk to pack
  logic [SKID_COUNT_WIDTH-1:0] skid_count;
  logic return_valid;
  logic [3:0] return_first;
  logic [3:0] return_final;
  logic return_last;

  plw_llr_fetch_map u_map (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .trial_valid_i(trial_valid_i),
    .trial_i      (trial_i),
    .trial_ready_o(trial_ready_o),
    .map_valid_o  (map_valid),
    .map_trial_o  (map_trial),
    .map_prbs_o   (map_prbs),
    .map_ready_i  (map_ready)
  );

  plw_llr_fetch_walk #(
    .llr_req_t       (llr_req_t),
    .LLR_READ_LATENCY(LLR_READ_LATENCY),
    .SKID_DEPTH      (SKID_DEPTH)
  ) u_walk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .map_valid_i    (map_valid && map_room),
    .map_release_i  (map_trial.release_only),
    .map_tag_i      (map_trial.occ_tag),
    .map_duration_i (map_trial.geom.duration),
    .map_base_i     (map_trial.llr_base),
    .map_stride_i   (map_trial.geom.row_stride),
    .map_prbs_i     (map_prbs),
    .map_ready_o    (walk_ready),
    .llr_req_o      (llr_req_o),
    .skid_count_i   (skid_count),
    .return_valid_o (return_valid),
    .return_first_o (return_first),
    .return_final_o (return_final),
    .return_last_o  (return_last),
    .release_valid_o(release_valid_o),
    .release_tag_o  (release_tag_o)
  );

  plw_llr_fetch_pack #(
    .SKID_DEPTH(SKID_DEPTH)
  ) u_pack (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .return_valid_i(return_valid),
    .return_data_i (llr_rsp_i.data),
    .return_first_i(return_first),
    .return_final_i(return_final),
    .return_last_i (return_last),
    .skid_count_o  (skid_count),
    .beat_allow_i  (trials_ahead_q != '0),
    .beat_valid_o  (beat_valid_o),
    .beat_o        (beat_o),
    .beat_ready_i  (beat_ready_i)
  );

  // Queue every trial that reads as the walk takes it
  assign map_room = map_trial.release_only || (trial_count_q != 2'(TRIAL_DEPTH));
  assign map_ready = walk_ready && map_room;
  assign trial_push = map_valid && map_ready && !map_trial.release_only;
  assign trial_valid_o = (trial_count_q != '0);
  assign trial_o = trial_mem_q[trial_read_q];
  assign trial_pop = trial_valid_o && trial_ready_i;
  assign beat_done = beat_valid_o && beat_ready_i && beat_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trial_write_q <= 1'b0;
      trial_read_q <= 1'b0;
      trial_count_q <= '0;
      trials_ahead_q <= '0;
    end else begin
      if (trial_push) begin
        trial_write_q <= !trial_write_q;
      end
      if (trial_pop) begin
        trial_read_q <= !trial_read_q;
      end
      trial_count_q <= trial_count_q + 2'(trial_push) - 2'(trial_pop);

      // Count trials sent ahead of their beats
      trials_ahead_q <= trials_ahead_q + AHEAD_WIDTH'(trial_pop) - AHEAD_WIDTH'(beat_done);
    end
  end

  always_ff @(posedge clk_i) begin
    if (trial_push) begin
      trial_mem_q[trial_write_q] <= map_trial;
    end
  end

  // Assertions
  plw_fetch_trial_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trial_push |-> trial_count_q != 2'(TRIAL_DEPTH));

  plw_fetch_trial_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trial_valid_o && !trial_ready_i |=> trial_valid_o && $stable(trial_o));

  plw_fetch_beat_after_trial :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o |-> trials_ahead_q != '0);

  plw_fetch_ahead_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trial_pop |-> trials_ahead_q != '1);

  plw_fetch_beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o |-> beat_o.count inside {[1 : LLRS_PER_BEAT]}
        && (beat_o.last || beat_o.count == 5'(LLRS_PER_BEAT)));

  // Idle in reset, past the power-up edge
  plw_fetch_idle_in_reset :
  assert property (@(posedge clk_i)
    ##1 !rst_ni |-> !trial_ready_o && !llr_req_o.en && !trial_valid_o && !beat_valid_o
      && !release_valid_o);

  initial begin
    assert (LLR_READ_LATENCY >= 1)
    else $fatal(1, "LLR_READ_LATENCY must be at least 1");
  end

endmodule
