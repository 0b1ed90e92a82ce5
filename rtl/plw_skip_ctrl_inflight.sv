// Skip controller in-flight trials

module plw_skip_ctrl_inflight
  import plw_pkg::*;
#(
  parameter int unsigned DEPTH = 8,
  localparam int unsigned PTR_WIDTH = $clog2(DEPTH),
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic push_i,
  input logic push_bank_i,
  input logic push_wake_i,
  input plw_cand_t push_cand_i,
  input logic pop_i,
  output logic head_bank_o,
  output logic head_wake_o,
  output plw_cand_t head_cand_o,
  output logic [COUNT_WIDTH-1:0] count_o,
  output logic [1:0][COUNT_WIDTH-1:0] bank_count_o,
  output logic [1:0] wake_count_o
);

  typedef struct packed {
    logic      bank;
    logic      wake;
    plw_cand_t cand;
  } entry_t;

  entry_t entry_q[DEPTH];
  logic [PTR_WIDTH-1:0] write_ptr_q;
  logic [PTR_WIDTH-1:0] read_ptr_q;
  logic [COUNT_WIDTH-1:0] count_q;
  logic [1:0][COUNT_WIDTH-1:0] bank_count_q;
  logic [1:0] wake_count_q;
  entry_t head;

  assign head = entry_q[read_ptr_q];

  // Levels in total, per bank and of wake-up tries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      bank_count_q <= '0;
      wake_count_q <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_WIDTH'(push_i) - COUNT_WIDTH'(pop_i);
      for (int unsigned b = 0; b < 2; b++) begin
        bank_count_q[b] <= bank_count_q[b] + COUNT_WIDTH'(push_i && (push_bank_i == 1'(b))) -
            COUNT_WIDTH'(pop_i && (head.bank == 1'(b)));
      end
      wake_count_q <= wake_count_q + 2'(push_i && push_wake_i) - 2'(pop_i && head.wake);
    end
  end

  // Entries
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[write_ptr_q] <= '{bank: push_bank_i, wake: push_wake_i, cand: push_cand_i};
    end
  end

  assign head_bank_o = head.bank;
  assign head_wake_o = head.wake;
  assign head_cand_o = head.cand;
  assign count_o = count_q;
  assign bank_count_o = bank_count_q;
  assign wake_count_o = wake_count_q;

  // Assertions
  plw_inflight_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> (32'(count_q) < DEPTH) || pop_i);

  plw_inflight_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> count_q != '0);

  plw_inflight_bank_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(bank_count_q[0]) + 32'(bank_count_q[1]) == 32'(count_q));

  plw_inflight_wake_serial :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_count_q <= 2'd1);

endmodule
