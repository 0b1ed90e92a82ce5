// Occasion command queue

module plw_regs_queue
  import plw_pkg::*;
#(
  parameter int unsigned DEPTH = 8,
  localparam int unsigned POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               push_i,
  input  plw_queue_entry_t                   push_entry_i,
  input  logic                               flush_i,
  output logic                               valid_o,
  output plw_queue_entry_t                   entry_o,
  input  logic                               ready_i,
  output logic                               full_o,
  output logic             [LEVEL_WIDTH-1:0] level_o
);

  typedef logic [POINTER_WIDTH-1:0] pointer_t;
  typedef logic [LEVEL_WIDTH-1:0] level_t;

  plw_queue_entry_t [DEPTH-1:0] entries_q;
  pointer_t                     read_pointer_q;
  pointer_t                     write_pointer_q;
  level_t                       level_q;
  logic                         pop;

  // Step a pointer around the ring
  function automatic pointer_t next_pointer(pointer_t pointer);
    return (pointer == pointer_t'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign pop     = valid_o && ready_i;
  assign valid_o = level_q != '0;
  assign full_o  = level_q == level_t'(DEPTH);
  assign level_o = level_q;
  assign entry_o = entries_q[read_pointer_q];

  // Store and flush entries
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (push_i && write_pointer_q == pointer_t'(i)) begin
        entries_q[i] <= push_entry_i;
      end else if (flush_i && !entries_q[i].marker) begin
        entries_q[i].flushed <= 1'b1;
      end
    end
  end

  // Pointers and level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pointer_q  <= '0;
      write_pointer_q <= '0;
      level_q         <= '0;
    end else begin
      if (push_i) begin
        write_pointer_q <= next_pointer(write_pointer_q);
      end
      if (pop) begin
        read_pointer_q <= next_pointer(read_pointer_q);
      end
      if (push_i && !pop) begin
        level_q <= level_q + 1'b1;
      end else if (pop && !push_i) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // Assertions
  // verible-verilog-format: off
  plw_regs_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);

  // Check the level bound only where the level counter can pass it
  if (DEPTH < (1 << LEVEL_WIDTH) - 1) begin : g_level_bound
    plw_regs_queue_level_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) level_q <= level_t'(DEPTH));
  end

  plw_regs_queue_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> level_q != '0);

  plw_regs_queue_pointers_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (level_q == '0 || level_q == level_t'(DEPTH)) == (read_pointer_q == write_pointer_q));

  plw_regs_queue_push_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !$isunknown(push_entry_i));

  plw_regs_queue_head_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(entry_o));

  // A flush may set the flushed bit of a waiting head; every other field holds.
  plw_regs_queue_head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && !ready_i |=> valid_o
      && entry_o.marker == $past(
      entry_o.marker
  ) && entry_o.wake_changed == $past(
      entry_o.wake_changed
  ) && entry_o.cmd == $past(
      entry_o.cmd
  ) && (entry_o.flushed || !$past(
      entry_o.flushed
  )));

  plw_regs_queue_flush_marks_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_i && valid_o && !ready_i && !entry_o.marker |=> entry_o.flushed);

  plw_regs_queue_marker_not_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && entry_o.marker |-> !entry_o.flushed);

  // Check in reset, so no disable. The first edge is skipped, because a reset that is
  // low from power-up has no falling edge to clear the flops before it.
  plw_regs_queue_quiet_in_reset :
  assert property (@(posedge clk_i) 1'b1 ##1 !rst_ni |-> !valid_o && !full_o);

  // verible-verilog-format: on

endmodule
