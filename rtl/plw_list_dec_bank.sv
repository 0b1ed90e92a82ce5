// Decoder LLR bank of one path

module plw_list_dec_bank
  import plw_pkg::*;
  import plw_dec_pkg::*;
(
  input  logic     clk_i,
  input  logic     write_i,
  input  stage_t   write_stage_i,
  input  row_t     write_row_i,
  input  llr_row_t write_data_i,
  input  stage_t   read_stage_a_i,
  input  row_t     read_row_a_i,
  output llr_row_t read_data_a_o,
  input  stage_t   read_stage_b_i,
  input  row_t     read_row_b_i,
  output llr_row_t read_data_b_o
);

  llr_row_t [STAGES-1:0] stage_data_a;
  llr_row_t [STAGES-1:0] stage_data_b;

  // One array per stage, sized exactly, so the bank stays at 511 LLRs
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int unsigned ROWS = (s >= LANE_LOG2) ? (1 << (s - LANE_LOG2)) : 1;
    localparam int unsigned WIDTH = (s >= LANE_LOG2) ? LANES : (1 << s);

    llr_t [WIDTH-1:0] rows_q[ROWS];

    if (ROWS > 1) begin : g_rows
      localparam int unsigned ROW_BITS = $clog2(ROWS);

      always_ff @(posedge clk_i) begin
        if (write_i && write_stage_i == stage_t'(s)) begin
          rows_q[write_row_i[ROW_BITS-1:0]] <= write_data_i;
        end
      end

      assign stage_data_a[s] = rows_q[read_row_a_i[ROW_BITS-1:0]];
      assign stage_data_b[s] = rows_q[read_row_b_i[ROW_BITS-1:0]];
    end else begin : g_single
      always_ff @(posedge clk_i) begin
        if (write_i && write_stage_i == stage_t'(s)) begin
          rows_q[0] <= write_data_i[WIDTH-1:0];
        end
      end

      assign stage_data_a[s] = llr_row_t'(unsigned'(rows_q[0]));
      assign stage_data_b[s] = llr_row_t'(unsigned'(rows_q[0]));
    end
  end

  assign read_data_a_o = stage_data_a[read_stage_a_i];
  assign read_data_b_o = stage_data_b[read_stage_b_i];

  // Assertions
  plw_bank_write_stage :
  assert property (@(posedge clk_i) write_i |-> write_stage_i < stage_t'(STAGES))
  else $error("bank write to the channel stage");

endmodule
