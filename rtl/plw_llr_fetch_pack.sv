// LLR fetch skid buffer and beat packer

module plw_llr_fetch_pack
  import plw_pkg::*;
#(
  parameter int unsigned SKID_DEPTH = 8,
  localparam int unsigned SKID_COUNT_WIDTH = $clog2(SKID_DEPTH + 1)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        return_valid_i,
  input  logic [LLR_BEAT_WIDTH-1:0]   return_data_i,
  input  logic [3:0]                  return_first_i,
  input  logic [3:0]                  return_final_i,
  input  logic                        return_last_i,
  output logic [SKID_COUNT_WIDTH-1:0] skid_count_o,
  input  logic                        beat_allow_i,
  output logic                        beat_valid_o,
  output plw_llr_beat_t               beat_o,
  input  logic                        beat_ready_i
);

  localparam int unsigned SKID_PTR_WIDTH = $clog2(SKID_DEPTH);
  localparam int unsigned PACK_LLRS = 2 * LLRS_PER_BEAT;
  localparam int unsigned FILL_WIDTH = $clog2(PACK_LLRS);
  localparam int unsigned COUNT_WIDTH = $clog2(LLRS_PER_BEAT + 1);

  typedef logic [LLR_WIDTH-1:0] lane_t;
  typedef lane_t [LLRS_PER_BEAT-1:0] lanes_t;
  typedef lane_t [PACK_LLRS-1:0] pack_t;

  // Returned beat, aligned to lane 0
  typedef struct packed {
    lanes_t llr;
    logic [COUNT_WIDTH-1:0] count;
    logic last;
  } segment_t;

  segment_t skid_mem_q[SKID_DEPTH];
  logic [SKID_PTR_WIDTH:0] skid_write_q;
  logic [SKID_PTR_WIDTH:0] skid_read_q;
  logic [SKID_COUNT_WIDTH-1:0] skid_count_q;
  logic skid_empty;
  logic skid_pop;
  segment_t skid_head;
  segment_t arriving;

  pack_t pack_q;
  logic [FILL_WIDTH-1:0] fill_q;
  logic drain_q;
  logic pack_full;
  logic beat_fire;
  pack_t pack_base;
  logic [FILL_WIDTH-1:0] fill_base;
  pack_t pack_append;

  // Align the returned lanes and zero the rest, because the packer ORs
  // segments into place
  always_comb begin
    lanes_t shifted;
    shifted = lanes_t'(return_data_i >> (LLR_WIDTH * 32'(return_first_i)));
    arriving.count = COUNT_WIDTH'(return_final_i) - COUNT_WIDTH'(return_first_i)
        + COUNT_WIDTH'(1'b1);
    arriving.last = return_last_i;
    for (int unsigned j = 0; j < LLRS_PER_BEAT; j++) begin
      arriving.llr[j] = (j < 32'(arriving.count)) ? shifted[j] : '0;
    end
  end

  // Skid buffer
  assign skid_empty = (skid_count_q == '0);
  assign skid_head = skid_mem_q[skid_read_q[SKID_PTR_WIDTH-1:0]];
  assign skid_count_o = skid_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_write_q <= '0;
      skid_read_q <= '0;
      skid_count_q <= '0;
    end else begin
      if (return_valid_i) begin
        skid_write_q <= skid_write_q + 1'b1;
      end
      if (skid_pop) begin
        skid_read_q <= skid_read_q + 1'b1;
      end
      skid_count_q <= skid_count_q + SKID_COUNT_WIDTH'(return_valid_i)
          - SKID_COUNT_WIDTH'(skid_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (return_valid_i) begin
      skid_mem_q[skid_write_q[SKID_PTR_WIDTH-1:0]] <= arriving;
    end
  end

  // Present a beat when sixteen LLRs are ready or the trial drains
  assign pack_full = (fill_q >= FILL_WIDTH'(LLRS_PER_BEAT));
  assign beat_valid_o = beat_allow_i && (pack_full || (drain_q && (fill_q != '0)));
  assign beat_fire = beat_valid_o && beat_ready_i;

  always_comb begin
    beat_o = '0;
    for (int unsigned j = 0; j < LLRS_PER_BEAT; j++) begin
      if (j < 32'(fill_q)) begin
        beat_o.llr[j] = $signed(pack_q[j]);
      end
    end
    beat_o.count = pack_full ? 5'(LLRS_PER_BEAT) : fill_q;
    beat_o.last = drain_q && (fill_q <= FILL_WIDTH'(LLRS_PER_BEAT));
  end

  // Take the next segment once the current trial has drained
  assign skid_pop = !skid_empty && !drain_q && (!pack_full || beat_fire);

  always_comb begin
    pack_base = pack_q;
    fill_base = fill_q;
    if (beat_fire) begin
      pack_base = pack_q >> LLR_BEAT_WIDTH;
      fill_base = pack_full ? fill_q - FILL_WIDTH'(LLRS_PER_BEAT) : '0;
    end
    pack_append = pack_base | (pack_t'({LLR_BEAT_WIDTH'(0), skid_head.llr})
        << (LLR_WIDTH * 32'(fill_base)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_q <= '0;
      fill_q <= '0;
      drain_q <= 1'b0;
    end else begin
      if (skid_pop) begin
        pack_q <= pack_append;
        fill_q <= fill_base + skid_head.count;
        drain_q <= skid_head.last;
      end else begin
        pack_q <= pack_base;
        fill_q <= fill_base;
        if (beat_fire && beat_o.last) begin
          drain_q <= 1'b0;
        end
      end
    end
  end

  // Assertions
  plw_fetch_skid_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    return_valid_i |-> 32'(skid_count_q) < SKID_DEPTH);

  plw_fetch_skid_segment :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    return_valid_i |-> return_first_i <= return_final_i);

  // Check the fill sum before it is cut to the width of fill_q
  plw_fetch_pack_fill_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_pop |-> 32'(fill_base) + 32'(skid_head.count) < PACK_LLRS);

  plw_fetch_pack_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o));

  plw_fetch_pack_clear_above_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (LLR_WIDTH * PACK_LLRS)'(pack_q) >> (LLR_WIDTH * 32'(fill_q)) == '0);

  // Idle in reset, past the power-up edge
  plw_fetch_pack_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !beat_valid_o);

endmodule
