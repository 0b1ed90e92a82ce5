// Hash value remainder pipeline

module plw_cand_gen_mod
  import plw_pkg::*;
#(
  parameter type tag_t = logic,
  localparam int unsigned VALUE_WIDTH = 17,
  localparam int unsigned RECIP_WIDTH = 24,
  localparam int unsigned RECIP_SHIFT = 23
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   valid_i,
  input  logic [VALUE_WIDTH-1:0] value_i,
  input  cce_t                   divisor_i,
  input  tag_t                   tag_i,
  output logic                   valid_o,
  output cce_t                   remainder_o,
  output tag_t                   tag_o
);

  localparam int unsigned HALF_WIDTH = RECIP_WIDTH / 2;
  localparam int unsigned PART_WIDTH = VALUE_WIDTH + HALF_WIDTH;
  localparam int unsigned PRODUCT_WIDTH = VALUE_WIDTH + RECIP_WIDTH;
  localparam int unsigned NUM_STAGES = 5;
  // Largest Y plus largest n_CI
  localparam int unsigned VALUE_MAX = 65543;

  typedef logic [VALUE_WIDTH-1:0] value_t;

  logic [NUM_STAGES-1:0] valid_q;
  tag_t [NUM_STAGES-1:0] tag_q;
  value_t [NUM_STAGES-2:0] value_q;
  cce_t [NUM_STAGES-1:0] divisor_q;

  logic [RECIP_WIDTH-1:0] recip;
  logic [RECIP_WIDTH-1:0] recip_q;
  logic [PART_WIDTH-1:0] part_low_q;
  logic [PART_WIDTH-1:0] part_high_q;
  logic [PRODUCT_WIDTH-1:0] product;
  value_t quotient_q;
  value_t multiple_q;
  cce_t remainder_q;

  plw_cand_gen_rom_span u_rom_span (
    .index_i(divisor_i),
    .data_o (recip)
  );

  // Advance valid flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NUM_STAGES-2:0], valid_i};
    end
  end

  // Carry operands and tags
  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_i;
    value_q[0] <= value_i;
    divisor_q[0] <= divisor_i;
    for (int unsigned i = 1; i < NUM_STAGES; i++) begin
      tag_q[i] <= tag_q[i-1];
      divisor_q[i] <= divisor_q[i-1];
    end
    for (int unsigned i = 1; i < NUM_STAGES - 1; i++) begin
      value_q[i] <= value_q[i-1];
    end
  end

  // Look up reciprocal
  // The quotient is exact for values up to 65,543 and spans up to 135 only.
  always_ff @(posedge clk_i) begin
    recip_q <= recip;
  end

  // Multiply by reciprocal halves
  always_ff @(posedge clk_i) begin
    part_low_q  <= PART_WIDTH'(value_q[0]) * PART_WIDTH'(recip_q[HALF_WIDTH-1:0]);
    part_high_q <= PART_WIDTH'(value_q[0]) * PART_WIDTH'(recip_q[RECIP_WIDTH-1:HALF_WIDTH]);
  end

  // Sum halves into quotient
  assign product = PRODUCT_WIDTH'(part_low_q) + (PRODUCT_WIDTH'(part_high_q) << HALF_WIDTH);

  always_ff @(posedge clk_i) begin
    quotient_q <= value_t'(product >> RECIP_SHIFT);
  end

  // Subtract quotient multiple
  always_ff @(posedge clk_i) begin
    multiple_q <= quotient_q * value_t'(divisor_q[2]);
  end

  always_ff @(posedge clk_i) begin
    remainder_q <= cce_t'(value_q[3] - multiple_q);
  end

  assign valid_o = valid_q[NUM_STAGES-1];
  assign remainder_o = remainder_q;
  assign tag_o = tag_q[NUM_STAGES-1];

  // Assertions
  plw_mod_remainder_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && (divisor_q[NUM_STAGES-1] != '0) |-> remainder_o < divisor_q[NUM_STAGES-1]);

  plw_mod_divisor_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> divisor_i <= cce_t'(MAX_CCES));

  plw_mod_value_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> value_i <= value_t'(VALUE_MAX));

  // Idle in reset, past the power-up edge
  plw_mod_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !valid_o);

endmodule
