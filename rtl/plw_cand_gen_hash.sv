// Search space hashing offsets

module plw_cand_gen_hash
  import plw_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  start_i,
  input  logic  [          1:0]                 coreset_i,
  input  slot_t                                 slot_i,
  input  rnti_t                                 c_rnti_i,
  input  cce_t                                  num_cces_i,
  input  n_ci_t [NUM_CELLS-1:0]                 n_ci_i,
  output logic                                  done_o,
  output cce_t  [NUM_CELLS-1:0][NUM_LEVELS-1:0] offset_o
);

  localparam int unsigned HASH_WIDTH = 17;
  localparam int unsigned PRODUCT_WIDTH = 32;
  localparam int unsigned HALF_WIDTH = PRODUCT_WIDTH / 2;
  localparam int unsigned RNTI_HALF_WIDTH = $bits(rnti_t) / 2;
  localparam int unsigned PART_WIDTH = HASH_WIDTH + RNTI_HALF_WIDTH;
  localparam int unsigned NUM_OFFSETS = NUM_CELLS * NUM_LEVELS;
  localparam logic [HASH_WIDTH:0] HASH_MODULUS = 18'd65537;

  typedef logic [HASH_WIDTH-1:0] hash_t;

  typedef struct packed {
    cell_idx_t cell_entry;
    al_log2_t  level;
  } offset_tag_t;

  logic power_valid_q;
  logic part_valid_q;
  logic product_valid_q;
  logic hash_valid_q;
  logic issue_q;
  offset_tag_t issue_tag_q;
  logic last_issue;

  hash_t power;
  hash_t power_q;
  rnti_t c_rnti_q;
  cce_t num_cces_q;
  n_ci_t [NUM_CELLS-1:0] n_ci_q;
  logic [PART_WIDTH-1:0] part_low_q;
  logic [PART_WIDTH-1:0] part_high_q;
  logic [PRODUCT_WIDTH-1:0] product_q;
  logic [HASH_WIDTH:0] product_low;
  logic [HASH_WIDTH:0] product_high;
  hash_t folded;
  hash_t hash_q;

  logic value_valid_q;
  hash_t value_q;
  cce_t divisor_q;
  offset_tag_t value_tag_q;

  logic mod_valid;
  cce_t mod_remainder;
  offset_tag_t mod_tag;
  cce_t [NUM_CELLS-1:0][NUM_LEVELS-1:0] offset_q;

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
      n_ci_q <= n_ci_i;
    end
  end

  // Multiply by C-RNTI halves
  always_ff @(posedge clk_i) begin
    part_low_q  <= PART_WIDTH'(power_q) * PART_WIDTH'(c_rnti_q[RNTI_HALF_WIDTH-1:0]);
    part_high_q <= PART_WIDTH'(power_q) * PART_WIDTH'(c_rnti_q[$bits(rnti_t)-1:RNTI_HALF_WIDTH]);
  end

  // Sum the halves
  // The product stays below 2^32 because A_p^(n+1) mod D is at most 2^16.
  always_ff @(posedge clk_i) begin
    product_q <= PRODUCT_WIDTH'(part_low_q) + (PRODUCT_WIDTH'(part_high_q) << RNTI_HALF_WIDTH);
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
  assign last_issue = issue_tag_q.cell_entry == cell_idx_t'(NUM_CELLS - 1)
    && issue_tag_q.level == al_log2_t'(NUM_LEVELS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= 1'b0;
      part_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      hash_valid_q <= 1'b0;
      issue_q <= 1'b0;
      issue_tag_q <= '0;
      value_valid_q <= 1'b0;
    end else begin
      power_valid_q <= start_i;
      part_valid_q <= power_valid_q;
      product_valid_q <= part_valid_q;
      hash_valid_q <= product_valid_q;
      value_valid_q <= issue_q;
      if (hash_valid_q) begin
        issue_q <= 1'b1;
        issue_tag_q <= '0;
      end else if (issue_q) begin
        issue_q <= !last_issue;
        issue_tag_q.level <= issue_tag_q.level + 1'b1;
        if (issue_tag_q.level == al_log2_t'(NUM_LEVELS - 1)) begin
          issue_tag_q.level <= '0;
          issue_tag_q.cell_entry <= issue_tag_q.cell_entry + 1'b1;
        end
      end
    end
  end

  // Add each cell's n_CI
  always_ff @(posedge clk_i) begin
    value_q <= hash_q + hash_t'(n_ci_q[issue_tag_q.cell_entry]);
    divisor_q <= num_cces_q >> issue_tag_q.level;
    value_tag_q <= issue_tag_q;
  end

  // Reduce by each level's CCE span
  plw_cand_gen_mod #(
    .tag_t(offset_tag_t)
  ) u_mod (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (value_valid_q),
    .value_i    (value_q),
    .divisor_i  (divisor_q),
    .tag_i      (value_tag_q),
    .valid_o    (mod_valid),
    .remainder_o(mod_remainder),
    .tag_o      (mod_tag)
  );

  always_ff @(posedge clk_i) begin
    if (mod_valid) begin
      offset_q[mod_tag.cell_entry][mod_tag.level] <= mod_remainder;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= mod_valid && mod_tag.cell_entry == cell_idx_t'(NUM_CELLS - 1)
        && mod_tag.level == al_log2_t'(NUM_LEVELS - 1);
    end
  end

  assign offset_o = offset_q;

  // Assertions
  plw_hash_no_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !power_valid_q && !part_valid_q && !product_valid_q && !hash_valid_q && !issue_q
      && !value_valid_q && !mod_valid);

  plw_hash_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    product_valid_q |=> hash_q <= hash_t'(HASH_MODULUS - 1'b1));

  plw_hash_level_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mod_valid |-> mod_tag.level < al_log2_t'(NUM_LEVELS));

  plw_hash_issue_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hash_valid_q |=> issue_q [* NUM_OFFSETS] ##1 !issue_q);

  // Idle in reset, past the power-up edge
  plw_hash_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !done_o);

endmodule
