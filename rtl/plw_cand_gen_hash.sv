// Search space hashing offsets

module plw_cand_gen_hash
  import plw_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   start_i,
  input  logic  [           1:0] coreset_i,
  input  slot_t                  slot_i,
  input  rnti_t                  c_rnti_i,
  input  cce_t                   num_cces_i,
  output logic                   done_o,
  output cce_t  [NUM_LEVELS-1:0] offset_o
);

  localparam int unsigned HASH_WIDTH = 17;
  localparam int unsigned PRODUCT_WIDTH = 32;
  localparam int unsigned HALF_WIDTH = PRODUCT_WIDTH / 2;
  localparam logic [HASH_WIDTH:0] HASH_MODULUS = 18'd65537;

  typedef logic [HASH_WIDTH-1:0] hash_t;

  logic power_valid_q;
  logic product_valid_q;
  logic hash_valid_q;
  logic issue_q;
  al_log2_t issue_level_q;

  hash_t power;
  hash_t power_q;
  rnti_t c_rnti_q;
  cce_t num_cces_q;
  logic [PRODUCT_WIDTH-1:0] product_q;
  logic [HASH_WIDTH:0] product_low;
  logic [HASH_WIDTH:0] product_high;
  hash_t folded;
  hash_t hash_q;

  logic mod_valid;
  cce_t mod_remainder;
  al_log2_t mod_level;
  cce_t [NUM_LEVELS-1:0] offset_q;

  // Look up A_p^(n+1) mod D
  plw_cand_gen_rom_power u_rom_power (
    .index_i({coreset_i, slot_i}),
    .data_o (power)
  );

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      power_q <= power;
      c_rnti_q <= c_rnti_i;
      num_cces_q <= num_cces_i;
    end
  end

  // Multiply by C-RNTI
  always_ff @(posedge clk_i) begin
    product_q <= PRODUCT_WIDTH'(power_q) * PRODUCT_WIDTH'(c_rnti_q);
  end

  // Fold the product, 2^16 is -1 mod D
  assign product_low  = (HASH_WIDTH + 1)'(product_q[HALF_WIDTH-1:0]);
  assign product_high = (HASH_WIDTH + 1)'(product_q[PRODUCT_WIDTH-1:HALF_WIDTH]);

  always_comb begin
    folded = hash_t'(product_low - product_high);
    if (product_low < product_high) begin
      folded = hash_t'(product_low + HASH_MODULUS - product_high);
    end
  end

  always_ff @(posedge clk_i) begin
    hash_q <= folded;
  end

  // Sequence the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      hash_valid_q <= 1'b0;
      issue_q <= 1'b0;
      issue_level_q <= '0;
    end else begin
      power_valid_q <= start_i;
      product_valid_q <= power_valid_q;
      hash_valid_q <= product_valid_q;
      if (hash_valid_q) begin
        issue_q <= 1'b1;
        issue_level_q <= '0;
      end else if (issue_q) begin
        issue_q <= issue_level_q != al_log2_t'(NUM_LEVELS - 1);
        issue_level_q <= issue_level_q + 1'b1;
      end
    end
  end

  // Reduce by each level's CCE span
  plw_cand_gen_mod #(
      .tag_t(al_log2_t)
  ) u_mod (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (issue_q),
    .value_i    (hash_q),
    .divisor_i  (num_cces_q >> issue_level_q),
    .tag_i      (issue_level_q),
    .valid_o    (mod_valid),
    .remainder_o(mod_remainder),
    .tag_o      (mod_level)
  );

  always_ff @(posedge clk_i) begin
    if (mod_valid) begin
      offset_q[mod_level] <= mod_remainder;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= mod_valid && mod_level == al_log2_t'(NUM_LEVELS - 1);
    end
  end

  assign offset_o = offset_q;

  // Assertions
  plw_hash_no_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !power_valid_q && !product_valid_q && !hash_valid_q && !issue_q && !mod_valid);

  plw_hash_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    product_valid_q |=> hash_q <= hash_t'(HASH_MODULUS - 1'b1));

  plw_hash_level_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mod_valid |-> mod_level < al_log2_t'(NUM_LEVELS));

  // Idle in reset, past the power-up edge
  plw_hash_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !done_o);

endmodule
