// PDCCH descrambler

module plw_descramble
  import plw_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          trial_valid_i,
  input  plw_trial_t    trial_i,
  output logic          trial_ready_o,
  input  logic          beat_valid_i,
  input  plw_llr_beat_t beat_i,
  output logic          beat_ready_o,
  output logic          trial_valid_o,
  output plw_trial_t    trial_o,
  input  logic          trial_ready_i,
  output logic          beat_valid_o,
  output plw_llr_beat_t beat_o,
  input  logic          beat_ready_i
);

  localparam int unsigned GOLD_LENGTH = 31;
  localparam int unsigned GOLD_WARMUP = 1600;
  localparam int unsigned GOLD_SPAN = GOLD_WARMUP + GOLD_LENGTH;

  typedef logic [GOLD_LENGTH-1:0] gold_state_t;

  // Bit k of a state is x(n + k) of the register sequence at position n.

  // Compute x1 after the warm-up
  function automatic gold_state_t x1_after_warmup();
    logic [GOLD_SPAN-1:0] sequence_bits;
    sequence_bits = '0;
    sequence_bits[0] = 1'b1;
    for (int unsigned n = 0; n < GOLD_WARMUP; n++) begin
      sequence_bits[n+GOLD_LENGTH] = sequence_bits[n+3] ^ sequence_bits[n];
    end
    return sequence_bits[GOLD_SPAN-1-:GOLD_LENGTH];
  endfunction

  // Compute the x2 jump matrix, one row per state bit over c_init
  function automatic gold_state_t [GOLD_LENGTH-1:0] x2_jump_matrix();
    gold_state_t sequence_rows[GOLD_SPAN];
    gold_state_t [GOLD_LENGTH-1:0] rows;
    for (int unsigned n = 0; n < GOLD_LENGTH; n++) begin
      sequence_rows[n] = gold_state_t'(1) << n;
    end
    for (int unsigned n = 0; n < GOLD_WARMUP; n++) begin
      sequence_rows[n+GOLD_LENGTH] = sequence_rows[n+3] ^ sequence_rows[n+2]
          ^ sequence_rows[n+1] ^ sequence_rows[n];
    end
    for (int unsigned k = 0; k < GOLD_LENGTH; k++) begin
      rows[k] = sequence_rows[GOLD_WARMUP+k];
    end
    return rows;
  endfunction

  localparam gold_state_t X1_START = x1_after_warmup();
  localparam gold_state_t [GOLD_LENGTH-1:0] X2_JUMP = x2_jump_matrix();

  localparam llr_t LLR_MIN = llr_t'(-128);
  localparam llr_t LLR_FLOOR = llr_t'(-127);

  logic        reset_done_q;
  logic        active_q;
  logic        trial_take;
  logic        beat_take;
  gold_state_t x1_q;
  gold_state_t x2_q;
  gold_state_t x2_start;
  gold_state_t x1_next;
  gold_state_t x2_next;
  plw_llr_beat_t beat_flipped;

  // Rise one edge after reset release, so the trial ready needs no reset net in logic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  // Handshakes
  assign trial_ready_o = reset_done_q && !active_q && (!trial_valid_o || trial_ready_i);
  assign trial_take = trial_valid_i && trial_ready_o;

  // Hold beats until the trial has left, so it always goes out first
  assign beat_ready_o = active_q && !trial_valid_o && (!beat_valid_o || beat_ready_i);
  assign beat_take = beat_valid_i && beat_ready_o;

  // Jump x2 over the warm-up
  always_comb begin
    for (int unsigned k = 0; k < GOLD_LENGTH; k++) begin
      x2_start[k] = ^(X2_JUMP[k] & trial_i.c_init);
    end
  end

  // Advance both registers by one beat
  always_comb begin
    x1_next = x1_q >> LLRS_PER_BEAT;
    x2_next = x2_q >> LLRS_PER_BEAT;
    for (int unsigned j = 0; j < LLRS_PER_BEAT; j++) begin
      x1_next[GOLD_LENGTH-LLRS_PER_BEAT+j] = x1_q[j+3] ^ x1_q[j];
      x2_next[GOLD_LENGTH-LLRS_PER_BEAT+j] = x2_q[j+3] ^ x2_q[j+2] ^ x2_q[j+1] ^ x2_q[j];
    end
  end

  // Flip signs
  always_comb begin
    beat_flipped = beat_i;
    for (int unsigned j = 0; j < LLRS_PER_BEAT; j++) begin
      llr_t clipped;
      clipped = (beat_i.llr[j] == LLR_MIN) ? LLR_FLOOR : beat_i.llr[j];
      beat_flipped.llr[j] = (x1_q[j] ^ x2_q[j]) ? -clipped : clipped;
    end
  end

  // Trial state and generator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      x1_q <= '0;
      x2_q <= '0;
    end else begin
      if (trial_take) begin
        active_q <= 1'b1;
        x1_q <= X1_START;
        x2_q <= x2_start;
      end else if (beat_take) begin
        x1_q <= x1_next;
        x2_q <= x2_next;
        if (beat_i.last) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // Output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trial_valid_o <= 1'b0;
      beat_valid_o <= 1'b0;
    end else begin
      if (trial_take) begin
        trial_valid_o <= 1'b1;
      end else if (trial_ready_i) begin
        trial_valid_o <= 1'b0;
      end
      if (beat_take) begin
        beat_valid_o <= 1'b1;
      end else if (beat_ready_i) begin
        beat_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (trial_take) begin
      trial_o <= trial_i;
    end
    if (beat_take) begin
      beat_o <= beat_flipped;
    end
  end

  // Assertions
  plw_descramble_trial_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trial_valid_o && !trial_ready_i |=> trial_valid_o && $stable(trial_o));

  plw_descramble_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o));

  plw_descramble_beat_after_trial :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i |-> active_q);

  plw_descramble_beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i |-> beat_i.count inside {[1 : LLRS_PER_BEAT]});

  plw_descramble_partial_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && (beat_i.count != 5'(LLRS_PER_BEAT)) |-> beat_i.last);

  // Idle in reset, past the power-up edge
  plw_descramble_idle_in_reset :
  assert property (@(posedge clk_i)
    ##1 !rst_ni |-> !trial_ready_o && !beat_ready_o && !trial_valid_o && !beat_valid_o);

endmodule
