// Sub-block de-interleaving into a trial context

module plw_rate_recover_copy
  import plw_pkg::*;
  import plw_polar_tables_pkg::*;
  import plw_rate_recover_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          start_i,
  input  logic                          bank_i,
  input  ctx_idx_t                      context_i,
  input  logic     [               3:0] n_log2_i,
  output logic                          busy_o,
  output logic                          done_o,
  output logic                          ram_bank_o,
  output logic                          ram_read_enable_o,
  output logic     [ CTX_ROW_WIDTH-1:0] ram_read_addr_o,
  input  acc_row_t                      ram_read_data_i,
  output logic                          ctx_write_enable_o,
  output logic     [CTX_ADDR_WIDTH-1:0] ctx_write_addr_o,
  output llr_row_t                      ctx_write_data_o
);

  localparam int unsigned LANE_WIDTH = $clog2(LLRS_PER_BEAT);
  localparam int unsigned LAST_BLOCK = SUBBLOCK_BLOCKS - 1;

  // Walk codeword blocks in order
  logic running_q;
  logic bank_q;
  ctx_idx_t context_q;
  logic [3:0] n_log2_q;
  logic [BLOCK_WIDTH-1:0] block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      block_q   <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      block_q   <= '0;
    end else if (running_q) begin
      running_q <= block_q != BLOCK_WIDTH'(LAST_BLOCK);
      block_q   <= block_q + BLOCK_WIDTH'(1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      bank_q <= bank_i;
      context_q <= context_i;
      n_log2_q <= n_log2_i;
    end
  end

  // Look up the buffer block of each codeword block
  logic [BLOCK_WIDTH-1:0] buffer_block;
  logic lookup_valid_q;
  logic [BLOCK_WIDTH-1:0] lookup_block_q;

  plw_rate_recover_rom_subblock u_subblock (
    .clk_i        (clk_i),
    .read_enable_i(running_q),
    .read_addr_i  (block_q),
    .read_data_o  (buffer_block)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= running_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (running_q) begin
      lookup_block_q <= block_q;
    end
  end

  // Locate the block in the rate-matching buffer
  logic [2:0] group_log2;
  logic [BLOCK_WIDTH-1:0] group_mask;
  logic [LANE_WIDTH-1:0] lane_offset;

  always_comb begin
    group_log2  = 3'(4'(N_MAX_LOG2) - n_log2_q);
    group_mask  = (BLOCK_WIDTH'(1'b1) << group_log2) - BLOCK_WIDTH'(1'b1);
    lane_offset = LANE_WIDTH'((buffer_block & group_mask) << (LANE_WIDTH - 32'(group_log2)));
  end

  assign ram_bank_o = bank_q;
  assign ram_read_enable_o = lookup_valid_q;
  assign ram_read_addr_o = buffer_block >> group_log2;

  logic chunk_valid_q;
  logic chunk_row_end_q;
  logic chunk_last_q;
  logic [LANE_WIDTH-1:0] chunk_offset_q;
  logic [CTX_ROW_WIDTH-1:0] chunk_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
    end else begin
      chunk_valid_q <= lookup_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_q) begin
      chunk_row_end_q <= (lookup_block_q & group_mask) == group_mask;
      chunk_last_q <= lookup_block_q == BLOCK_WIDTH'(LAST_BLOCK);
      chunk_offset_q <= lane_offset;
      chunk_row_q <= lookup_block_q >> group_log2;
    end
  end

  // Clip and shift the chunk into the assembled row
  logic [LANE_WIDTH:0] block_lanes;
  llr_row_t clipped;
  llr_row_t assembled_next;
  llr_row_t assembled_q;

  always_comb begin
    block_lanes = (LANE_WIDTH + 1)'(LLRS_PER_BEAT) >> group_log2;
    for (int unsigned lane = 0; lane < LLRS_PER_BEAT; lane++) begin
      clipped[lane] = rr_clip(ram_read_data_i[lane]);
    end
    for (int unsigned lane = 0; lane < LLRS_PER_BEAT; lane++) begin
      logic [LANE_WIDTH+1:0] source;
      source = (LANE_WIDTH + 2)'(lane) + (LANE_WIDTH + 2)'(block_lanes);
      if (source < (LANE_WIDTH + 2)'(LLRS_PER_BEAT)) begin
        assembled_next[lane] = assembled_q[source[LANE_WIDTH-1:0]];
      end else begin
        assembled_next[lane] = clipped[source[LANE_WIDTH-1:0]+chunk_offset_q];
      end
    end
  end

  logic write_pending_q;
  logic write_last_q;
  logic [CTX_ROW_WIDTH-1:0] write_row_q;

  always_ff @(posedge clk_i) begin
    if (chunk_valid_q) begin
      assembled_q <= assembled_next;
      write_row_q <= chunk_row_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pending_q <= 1'b0;
      write_last_q <= 1'b0;
    end else begin
      write_pending_q <= chunk_valid_q && chunk_row_end_q;
      write_last_q <= chunk_valid_q && chunk_last_q;
    end
  end

  assign ctx_write_enable_o = write_pending_q;
  assign ctx_write_addr_o = {context_q, write_row_q};
  assign ctx_write_data_o = assembled_q;
  assign done_o = write_last_q;
  assign busy_o = running_q || lookup_valid_q || chunk_valid_q || write_pending_q;

  // Assertions
  plw_rate_recover_copy_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);
  plw_rate_recover_copy_code_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> n_log2_i >= 4'(N_MIN_LOG2) && n_log2_i <= 4'(N_MAX_LOG2));
  plw_rate_recover_copy_last_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> write_pending_q);
  // Idle in reset, past the power-up edge
  plw_rate_recover_copy_idle_in_reset :
  assert property (@(posedge clk_i)
                   ##1 !rst_ni |-> !busy_o && !done_o && !ram_read_enable_o && !ctx_write_enable_o);

endmodule
