// Decoder partial-sum store of one path

module plw_list_dec_psum
  import plw_pkg::*;
  import plw_dec_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    write_i,
  input  stage_t                  write_stage_i,
  input  row_t                    write_row_i,
  input  lane_mask_t              write_data_i,
  input  row_t                    read_row_i,
  output lane_mask_t [STAGES-1:0] read_data_o
);

  // One row per stage is read at a time; stages with fewer rows wrap the row index
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int unsigned ROWS = (s >= LANE_LOG2) ? (1 << (s - LANE_LOG2)) : 1;
    localparam int unsigned WIDTH = (s >= LANE_LOG2) ? LANES : (1 << s);

    logic [WIDTH-1:0] rows_q[ROWS];

    if (ROWS > 1) begin : g_rows
      localparam int unsigned ROW_BITS = $clog2(ROWS);

      always_ff @(posedge clk_i) begin
        if (write_i && write_stage_i == stage_t'(s)) begin
          rows_q[write_row_i[ROW_BITS-1:0]] <= write_data_i;
        end
      end

      assign read_data_o[s] = rows_q[read_row_i[ROW_BITS-1:0]];
    end else begin : g_single
      always_ff @(posedge clk_i) begin
        if (write_i && write_stage_i == stage_t'(s)) begin
          rows_q[0] <= write_data_i[WIDTH-1:0];
        end
      end

      assign read_data_o[s] = lane_mask_t'(rows_q[0]);
    end
  end

  // Assertions
  plw_psum_write_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_i |-> write_stage_i < stage_t'(STAGES))
  else $error("partial-sum write past the top stage");

endmodule
