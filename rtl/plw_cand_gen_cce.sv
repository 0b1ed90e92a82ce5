// First CCE of a candidate

module plw_cand_gen_cce
  import plw_pkg::*;
#(
  parameter type side_t = logic,
  localparam int unsigned RECIP_WIDTH = 14,
  localparam int unsigned RECIP_SHIFT = 13
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           valid_i,
  input  logic     [2:0] index_i,
  input  logic     [3:0] count_i,
  input  al_log2_t       level_i,
  input  cce_t           num_cces_i,
  input  cce_t           offset_i,
  input  side_t          side_i,
  output logic           valid_o,
  output cce_t           first_cce_o,
  output side_t          side_o
);

  localparam int unsigned SCALED_WIDTH = 11;
  localparam int unsigned PRODUCT_WIDTH = SCALED_WIDTH + RECIP_WIDTH;
  localparam int unsigned SUM_WIDTH = $bits(cce_t) + 1;

  logic [2:0] valid_q;
  side_t [2:0] side_q;
  al_log2_t [2:0] level_q;
  cce_t [2:0] span_q;
  cce_t [1:0] offset_q;

  logic [RECIP_WIDTH-1:0] recip;
  logic [RECIP_WIDTH-1:0] recip_q;
  logic [SCALED_WIDTH-1:0] scaled_q;
  logic [PRODUCT_WIDTH-1:0] product;
  cce_t step_q;
  logic [SUM_WIDTH-1:0] start_sum;
  cce_t start;
  cce_t first_cce_q;

  plw_cand_gen_rom_count u_rom_count (
    .index_i(count_i),
    .data_o (recip)
  );

  // Advance valid flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  // Carry side data
  always_ff @(posedge clk_i) begin
    side_q[0]   <= side_i;
    level_q[0]  <= level_i;
    span_q[0]   <= num_cces_i >> level_i;
    offset_q[0] <= offset_i;
    for (int unsigned i = 1; i < 3; i++) begin
      side_q[i]  <= side_q[i-1];
      level_q[i] <= level_q[i-1];
      span_q[i]  <= span_q[i-1];
    end
    offset_q[1] <= offset_q[0];
  end

  // Scale index by CCE count over level
  // Shifting by the level first is exact, floor(floor(x / L) / M) equals floor(x / (L * M)).
  always_ff @(posedge clk_i) begin
    scaled_q <= (SCALED_WIDTH'(index_i) * SCALED_WIDTH'(num_cces_i)) >> level_i;
    recip_q  <= recip;
  end

  // Divide by candidate count
  assign product = PRODUCT_WIDTH'(scaled_q) * PRODUCT_WIDTH'(recip_q);

  always_ff @(posedge clk_i) begin
    step_q <= cce_t'(product >> RECIP_SHIFT);
  end

  // Wrap start into span
  assign start_sum = SUM_WIDTH'(offset_q[1]) + SUM_WIDTH'(step_q);

  always_comb begin
    start = cce_t'(start_sum);
    if (start_sum >= SUM_WIDTH'(span_q[1])) begin
      start = cce_t'(start_sum - SUM_WIDTH'(span_q[1]));
    end
  end

  always_ff @(posedge clk_i) begin
    first_cce_q <= start << level_q[1];
  end

  assign valid_o = valid_q[2];
  assign first_cce_o = first_cce_q;
  assign side_o = side_q[2];

  // Assertions
  plw_cce_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> count_i <= 4'(MAX_CANDIDATES_PER_LEVEL) && 4'(index_i) < count_i);

  plw_cce_span_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> num_cces_i <= cce_t'(MAX_CCES) && (offset_i < (num_cces_i >> level_i)
      || (num_cces_i >> level_i) == '0));

  plw_cce_first_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && span_q[2] != '0 |-> (first_cce_o >> level_q[2]) < span_q[2]);

  // Idle in reset, past the power-up edge
  plw_cce_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !valid_o);

endmodule
