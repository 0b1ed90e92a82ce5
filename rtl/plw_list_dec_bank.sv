// Decoder LLR bank of one path

module plw_list_dec_bank
  import plw_pkg::*;
  import plw_dec_pkg::*;
#(
  localparam int unsigned SPLIT_STAGE    = LANE_LOG2 + 1,
  localparam int unsigned HALF_ROW_WIDTH = ROW_SELECT_WIDTH - 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          write_i,
  input  stage_t                        write_stage_i,
  input  row_t                          write_row_i,
  input  llr_row_t                      write_data_i,
  input  stage_t                        read_stage_i,
  input  logic     [HALF_ROW_WIDTH-1:0] read_row_i,
  output llr_row_t                      read_data_a_o,
  output llr_row_t                      read_data_b_o
);


  // Route the write to the half that holds its row
  logic                      write_upper;
  logic [HALF_ROW_WIDTH-1:0] write_half_row;

  always_comb begin
    write_upper = 1'b0;
    write_half_row = write_row_i[HALF_ROW_WIDTH-1:0];
    for (int s = SPLIT_STAGE; s < STAGES; s++) begin
      if (write_stage_i == stage_t'(s)) begin
        write_upper = write_row_i[s-SPLIT_STAGE];
        write_half_row = write_row_i[HALF_ROW_WIDTH-1:0] & HALF_ROW_WIDTH'((1 << (s - SPLIT_STAGE)) - 1);
      end
    end
  end

  llr_row_t [STAGES-1:0] lower_data;
  llr_row_t [STAGES-1:0] upper_data;

  // Keep the lower and upper rows of a stage apart, so one row index reads both halves of a step
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int unsigned HALF_ROWS = (s >= SPLIT_STAGE) ? (1 << (s - SPLIT_STAGE)) : 1;
    localparam int unsigned WIDTH = (s >= LANE_LOG2) ? LANES : (1 << s);

    llr_t [WIDTH-1:0] lower_q[HALF_ROWS];

    if (HALF_ROWS > 1) begin : g_rows
      localparam int unsigned ROW_BITS = $clog2(HALF_ROWS);

      llr_t [WIDTH-1:0] upper_q[HALF_ROWS];

      always_ff @(posedge clk_i) begin
        if (write_i && write_stage_i == stage_t'(s)) begin
          if (write_upper) begin
            upper_q[write_half_row[ROW_BITS-1:0]] <= write_data_i;
          end else begin
            lower_q[write_half_row[ROW_BITS-1:0]] <= write_data_i;
          end
        end
      end

      assign lower_data[s] = lower_q[read_row_i[ROW_BITS-1:0]];
      assign upper_data[s] = upper_q[read_row_i[ROW_BITS-1:0]];
    end else if (s == SPLIT_STAGE) begin : g_pair
      llr_t [WIDTH-1:0] upper_q;

      always_ff @(posedge clk_i) begin
        if (write_i && write_stage_i == stage_t'(s)) begin
          if (write_upper) begin
            upper_q <= write_data_i;
          end else begin
            lower_q[0] <= write_data_i;
          end
        end
      end

      assign lower_data[s] = lower_q[0];
      assign upper_data[s] = upper_q;
    end else begin : g_single
      always_ff @(posedge clk_i) begin
        if (write_i && write_stage_i == stage_t'(s)) begin
          lower_q[0] <= write_data_i[WIDTH-1:0];
        end
      end

      assign lower_data[s] = llr_row_t'(unsigned'(lower_q[0]));
      assign upper_data[s] = '0;
    end
  end

  assign read_data_a_o = lower_data[read_stage_i];
  assign read_data_b_o = upper_data[read_stage_i];

  // Assertions
  plw_bank_write_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_i |-> write_stage_i < stage_t'(STAGES))
  else $error("bank write to the channel stage");

endmodule
