// DCI input deinterleaver

module plw_dci_extract_deint
  import plw_pkg::*;
  import plw_polar_tables_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           start_i,
  input  info_bits_t                     bits_i,
  input  payload_len_t                   payload_size_i,
  output logic                           done_o,
  output logic         [PAYLOAD_MAX-1:0] payload_o
);

  localparam int unsigned LANES = 4;
  localparam int unsigned STEPS = (PI_MAX_LENGTH + LANES - 1) / LANES;
  localparam int unsigned STEP_WIDTH = $clog2(STEPS + 1);
  localparam int unsigned LANE_WIDTH = $clog2(LANES);

  typedef logic [PI_MAX_LENGTH-1:0][7:0] position_table_t;

  // Invert the pattern so that every value has a constant step and lane
  function automatic position_table_t invert_pattern();
    position_table_t position;
    for (int unsigned m = 0; m < PI_MAX_LENGTH; m++) begin
      position[PI_MAX[m]] = 8'(m);
    end
    return position;
  endfunction

  localparam position_table_t PI_MAX_INVERSE = invert_pattern();

  logic [STEP_WIDTH-1:0] step_q;
  logic active_q;
  logic done_q;
  info_bits_t bits_q;
  logic [PI_MAX_LENGTH-1:0] by_value_q;
  logic [7:0] offset_q;
  payload_len_t payload_size_q;

  // Lanes of this step in decode order
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_bit;
  logic [LANE_WIDTH:0] lane_count;

  always_comb begin
    lane_count = '0;
    for (int unsigned j = 0; j < LANES; j++) begin
      int unsigned m;
      m = 32'(step_q) * LANES + j;
      lane_valid[j] = (m < PI_MAX_LENGTH) && (PI_MAX[m[7:0]] >= offset_q);
      lane_bit[j] = bits_q[8'(lane_count)];
      lane_count = lane_count + (LANE_WIDTH + 1)'(lane_valid[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      done_q   <= 1'b0;
      step_q   <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        active_q <= 1'b1;
        step_q   <= '0;
      end else if (active_q) begin
        step_q <= step_q + 1'b1;
        if (32'(step_q) == STEPS - 1) begin
          active_q <= 1'b0;
          done_q   <= 1'b1;
        end
      end
    end
  end

  // Walk the pattern, consuming decoded bits in order
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      bits_q <= bits_i;
      offset_q <= 8'(K_MAX) - 8'(CRC_LENGTH) - payload_size_i;
      payload_size_q <= payload_size_i;
    end else if (active_q) begin
      bits_q <= bits_q >> lane_count;
      for (int unsigned v = 0; v < PI_MAX_LENGTH; v++) begin
        if (32'(step_q) == 32'(PI_MAX_INVERSE[v]) / LANES) begin
          by_value_q[v] <= lane_bit[32'(PI_MAX_INVERSE[v])%LANES];
        end
      end
    end
  end

  // Payload bit i sits at pattern value i + offset
  logic [PI_MAX_LENGTH-1:0] shifted;
  always_comb begin
    shifted = by_value_q >> offset_q;
    for (int unsigned i = 0; i < PAYLOAD_MAX; i++) begin
      payload_o[i] = shifted[i] && (i < 32'(payload_size_q));
    end
  end

  assign done_o = done_q;

  // Assertions
  plw_deint_payload_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (payload_size_i >= payload_len_t'(PAYLOAD_MIN)) &&
                (payload_size_i <= payload_len_t'(PAYLOAD_MAX)));

  plw_deint_no_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q);

  plw_deint_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);

  // Idle in reset, past the power-up edge
  plw_deint_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !done_o);

endmodule
