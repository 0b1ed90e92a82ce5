// Wake-up decision queue

module plw_dci_extract_queue #(
  parameter type entry_t = logic,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned PTR_WIDTH = $clog2(DEPTH),
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     push_i,
  input  entry_t                   push_data_i,
  input  logic                     pop_i,
  output logic                     valid_o,
  output entry_t                   head_o,
  output logic   [COUNT_WIDTH-1:0] count_o
);

  entry_t entry_q[DEPTH];
  logic [PTR_WIDTH-1:0] write_ptr_q;
  logic [PTR_WIDTH-1:0] read_ptr_q;
  logic [COUNT_WIDTH-1:0] count_q;

  // Pointers and level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (32'(write_ptr_q) == DEPTH - 1) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= (32'(read_ptr_q) == DEPTH - 1) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_WIDTH'(push_i) - COUNT_WIDTH'(pop_i);
    end
  end

  // Entries
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[write_ptr_q] <= push_data_i;
    end
  end

  assign valid_o = (count_q != '0);
  assign head_o  = entry_q[read_ptr_q];
  assign count_o = count_q;

  // Assertions
  plw_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> (32'(count_q) < DEPTH) || pop_i);

  plw_queue_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o);

  plw_queue_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH);

  // Idle in reset, past the power-up edge
  plw_queue_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !valid_o);

endmodule
