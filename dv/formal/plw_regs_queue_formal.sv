// Occasion queue proof harness

module plw_regs_queue_formal
  import plw_pkg::*;
#(
  parameter  int unsigned DEPTH       = 4,
  localparam int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             push_i,
  input plw_queue_entry_t push_entry_i,
  input logic             flush_i,
  input logic             ready_i,
  input logic             pick_i
);

  typedef logic [LEVEL_WIDTH-1:0] level_t;

  logic                   valid;
  plw_queue_entry_t       entry;
  logic                   full;
  level_t                 level;
  logic                   pop;

  // Unit under proof
  // Yosys reads the unit on its own, with DEPTH set on its command line,
  // because the unit's assertions use implications that its proof front end
  // rejects. The override is therefore left to the simulator.
  plw_regs_queue #(
`ifndef FORMAL
    .DEPTH(DEPTH)
`endif
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (push_i),
    .push_entry_i(push_entry_i),
    .flush_i     (flush_i),
    .valid_o     (valid),
    .entry_o     (entry),
    .ready_i     (ready_i),
    .full_o      (full),
    .level_o     (level)
  );

  assign pop = valid && ready_i;

  // Count entries
  level_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push_i && !pop) begin
      count_q <= count_q + 1'b1;
    end else if (pop && !push_i) begin
      count_q <= count_q - 1'b1;
    end
  end

  // Track one chosen entry
  // Any push can be chosen while no entry is tracked, so the proof covers
  // every position in the push sequence rather than a bounded push index.
  logic             tracking_q;
  level_t           ahead_q;
  plw_queue_entry_t tracked_q;
  logic             flushed_q;
  logic             start;
  logic             tracked_pop;

  assign start = push_i && pick_i && (!tracking_q || tracked_pop);
  assign tracked_pop = tracking_q && pop && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      flushed_q  <= 1'b0;
    end else begin
      if (start) begin
        tracking_q <= 1'b1;
        ahead_q    <= pop ? level_t'(count_q - 1'b1) : count_q;
        flushed_q  <= push_entry_i.flushed;
      end else if (tracked_pop) begin
        tracking_q <= 1'b0;
      end else if (tracking_q) begin
        if (pop) begin
          ahead_q <= ahead_q - 1'b1;
        end
        if (flush_i && !tracked_q.marker) begin
          flushed_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      tracked_q <= push_entry_i;
    end
  end

  // Compare the tracked entry as it leaves
  logic match;

  assign match = entry.marker == tracked_q.marker
                 && entry.wake_changed == tracked_q.wake_changed
                 && entry.cmd == tracked_q.cmd
                 && entry.flushed == flushed_q;

  // Count checked entries
  int unsigned checks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_q <= 0;
    end else if (tracked_pop) begin
      checks_q <= checks_q + 1;
    end
  end

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Drive the queue as the register block does
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!push_i || !full);
      assume (!push_i || !push_entry_i.flushed);
    end
  end
`endif

  // Assertions
  // verible-verilog-format: off
  plw_formal_queue_count :
  assert property (@(posedge clk_i) !rst_ni || level == count_q);

  plw_formal_queue_bound :
  assert property (@(posedge clk_i) !rst_ni || count_q <= level_t'(DEPTH));

  plw_formal_queue_valid :
  assert property (@(posedge clk_i) !rst_ni || valid == (count_q != '0));

  plw_formal_queue_full :
  assert property (@(posedge clk_i) !rst_ni || full == (count_q == level_t'(DEPTH)));

  plw_formal_queue_tracked_held :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || ahead_q < count_q);

  plw_formal_queue_tracked_pop :
  assert property (@(posedge clk_i) !rst_ni || !tracked_pop || match);

  plw_formal_queue_marker_clean :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || !tracked_q.marker || !flushed_q);

`ifndef FORMAL
  plw_queue_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full);

  plw_queue_level_tracks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i && !pop |=> level == $past(level) + 1'b1);

  plw_queue_level_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop && !push_i |=> level == $past(level) - 1'b1);

  plw_queue_level_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i == pop |=> level == $past(level));

  plw_queue_level_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level <= level_t'(DEPTH));

  plw_queue_valid_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid == (level != '0));

  plw_queue_full_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full |-> level == level_t'(DEPTH));

  plw_queue_level_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level == level_t'(DEPTH) |-> full);

  plw_queue_chosen_in_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracking_q |-> ahead_q < level);

  plw_queue_chosen_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracking_q && pop && ahead_q == '0 |-> entry.cmd == tracked_q.cmd
      && entry.marker == tracked_q.marker && entry.wake_changed == tracked_q.wake_changed);

  plw_queue_chosen_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_pop |-> entry.flushed == flushed_q);

  plw_queue_marker_unflushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracking_q && tracked_q.marker |-> !flushed_q);
`endif
  // verible-verilog-format: on

endmodule
