// Rate-matching buffer accumulation

module plw_rate_recover_accum
  import plw_pkg::*;
  import plw_rate_recover_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              start_i,
  input  logic                              bank_i,
  // Only the fields this engine needs are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  plw_rr_code_t                      code_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                              ready_o,
  output logic                              done_o,
  output logic                              done_bank_o,
  input  logic                              beat_valid_i,
  input  plw_llr_beat_t                     beat_i,
  output logic                              beat_ready_o,
  output logic                              ram_bank_o,
  output logic                              ram_read_enable_o,
  output logic          [CTX_ROW_WIDTH-1:0] ram_read_addr_o,
  input  acc_row_t                          ram_read_data_i,
  output logic                              ram_write_enable_o,
  output logic          [CTX_ROW_WIDTH-1:0] ram_write_addr_o,
  output acc_row_t                          ram_write_data_o
);

  localparam int unsigned LANE_WIDTH = $clog2(LLRS_PER_BEAT);

  typedef llr_t [2*LLRS_PER_BEAT-1:0] window_t;

  // Trial state
  logic reset_done_q;
  logic running_q;
  logic bank_q;
  logic shortening_q;
  logic [3:0] n_log2_q;
  logic [E_WIDTH-1:0] e_q;
  logic [CTX_ROW_WIDTH-1:0] fill_rows_q;
  logic [3:0] fill_lanes_q;
  logic [ROW_COUNT_WIDTH-1:0] rows_q;
  logic [ROW_COUNT_WIDTH-1:0] beats_q;
  logic [ROW_COUNT_WIDTH-1:0] end_row_q;
  logic [3:0] end_lane_q;
  logic [ROW_COUNT_WIDTH-1:0] row_q;
  llr_row_t held_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      shortening_q <= code_i.mode == MODE_SHORTENING;
      fill_rows_q <= code_i.fill_rows;
      fill_lanes_q <= code_i.fill_lanes;
      n_log2_q <= code_i.n_log2;
      beats_q <= code_i.beats;
      rows_q <= code_i.rows;
      end_row_q <= code_i.end_row;
      end_lane_q <= code_i.end_lane;
      e_q <= code_i.e;
      bank_q <= bank_i;
    end
  end

  // Row source and lane masks
  logic [ROW_COUNT_WIDTH-1:0] fill_rows;
  logic [ROW_COUNT_WIDTH-1:0] buffer_rows;
  logic [ROW_COUNT_WIDTH-1:0] beat_index;
  logic after_fill;
  logic needs_beat;
  logic emit;
  logic accumulate;
  logic last_row;
  llr_t fill_high;
  window_t window;
  llr_row_t row_data;

  always_comb begin
    fill_rows = ROW_COUNT_WIDTH'(fill_rows_q);
    buffer_rows = ROW_COUNT_WIDTH'(1'b1) << (n_log2_q - 4'(LANE_WIDTH));
    beat_index = row_q - fill_rows;
    after_fill = row_q >= fill_rows;
    needs_beat = running_q && after_fill && (beat_index < beats_q);
    emit = running_q && (!needs_beat || beat_valid_i);
    accumulate = row_q >= buffer_rows;
    last_row = row_q == rows_q - ROW_COUNT_WIDTH'(1'b1);
    fill_high = shortening_q ? LLR_MAX : llr_t'(0);

    // Lanes below the fill offset come from the previous beat
    window = window_t'({beat_i.llr, held_q});
    for (int unsigned lane = 0; lane < LLRS_PER_BEAT; lane++) begin
      logic past_start;
      logic before_end;
      logic [LANE_WIDTH:0] source;
      source = (LANE_WIDTH + 1)'(LLRS_PER_BEAT + lane) - (LANE_WIDTH + 1)'(fill_lanes_q);
      past_start = (row_q > fill_rows) || (row_q == fill_rows && LANE_WIDTH'(lane) >= fill_lanes_q);
      before_end = (row_q < end_row_q) || (row_q == end_row_q && LANE_WIDTH'(lane) < end_lane_q);
      if (!past_start) begin
        row_data[lane] = '0;
      end else if (!before_end) begin
        row_data[lane] = fill_high;
      end else begin
        row_data[lane] = window[source];
      end
    end
  end

  assign beat_ready_o = needs_beat;

  // Rise one edge after reset release, so the ready needs no reset net in logic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      row_q <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      row_q <= '0;
    end else if (emit) begin
      running_q <= !last_row;
      row_q <= row_q + ROW_COUNT_WIDTH'(1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (needs_beat && beat_valid_i) begin
      held_q <= beat_i.llr;
    end
  end

  // Read for repeated copies, write one cycle later
  logic [CTX_ROW_WIDTH-1:0] row_addr;

  assign row_addr = CTX_ROW_WIDTH'(row_q) & CTX_ROW_WIDTH'(buffer_rows - ROW_COUNT_WIDTH'(1'b1));
  assign ram_bank_o = bank_q;
  assign ram_read_enable_o = emit && accumulate;
  assign ram_read_addr_o = row_addr;

  logic pending_q;
  logic pending_add_q;
  logic pending_last_q;
  logic [CTX_ROW_WIDTH-1:0] pending_addr_q;
  llr_row_t pending_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_last_q <= 1'b0;
    end else begin
      pending_q <= emit;
      pending_last_q <= emit && last_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      pending_add_q  <= accumulate;
      pending_addr_q <= row_addr;
      pending_data_q <= row_data;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LLRS_PER_BEAT; lane++) begin
      ram_write_data_o[lane] = acc_t'(pending_data_q[lane]);
      if (pending_add_q) begin
        ram_write_data_o[lane] = ram_read_data_i[lane] + acc_t'(pending_data_q[lane]);
      end
    end
  end

  assign ram_write_enable_o = pending_q;
  assign ram_write_addr_o = pending_addr_q;
  assign done_o = pending_q && pending_last_q;
  assign done_bank_o = bank_q;
  assign ready_o = reset_done_q && !running_q;

  // Assertions
  logic beat_has_minimum;

  always_comb begin
    beat_has_minimum = 1'b0;
    for (int unsigned lane = 0; lane < LLRS_PER_BEAT; lane++) begin
      if (5'(lane) < beat_i.count && beat_i.llr[lane] == -8'sd128) begin
        beat_has_minimum = 1'b1;
      end
    end
  end

  plw_rate_recover_accum_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !running_q);
  plw_rate_recover_accum_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(
    beat_i
  ));
  plw_rate_recover_accum_beat_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   needs_beat && beat_valid_i |->
                   beat_i.last == (beat_index == beats_q - ROW_COUNT_WIDTH'(1'b1)));
  plw_rate_recover_accum_beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   needs_beat && beat_valid_i |->
                   E_WIDTH'(beat_i.count) == (beat_i.last
                   ? e_q - (E_WIDTH'(beats_q - ROW_COUNT_WIDTH'(1'b1)) << LANE_WIDTH)
                   : E_WIDTH'(LLRS_PER_BEAT)));
  plw_rate_recover_accum_llr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   needs_beat && beat_valid_i |-> !beat_has_minimum);
  plw_rate_recover_accum_no_hazard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_read_enable_o && pending_q |-> ram_read_addr_o != pending_addr_q);
  // Idle in reset, past the power-up edge
  plw_rate_recover_accum_idle_in_reset :
  assert property (@(posedge clk_i)
                   ##1 !rst_ni |-> !ready_o && !done_o && !beat_ready_o && !ram_read_enable_o
                   && !ram_write_enable_o);

endmodule
