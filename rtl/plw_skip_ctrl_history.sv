// Wake-up history, window and try order

module plw_skip_ctrl_history
  import plw_pkg::*;
#(
  localparam int unsigned KEY_WIDTH = $bits(ss_idx_t) + $bits(al_log2_t) + 3
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,
  input logic open_i,
  input logic [7:0] open_tag_i,
  input logic default_i,
  input logic hit_valid_i,
  input logic [KEY_WIDTH-1:0] hit_key_i,
  input logic capture_i,
  input logic [MAX_RAW_CANDIDATES-1:0][KEY_WIDTH-1:0] key_i,
  input logic [MAX_RAW_CANDIDATES-1:0] wake_todo_i,
  input logic [MAX_RAW_CANDIDATES-1:0] normal_todo_i,
  output logic normal_any_o,
  output cand_idx_t normal_idx_o,
  output logic history_any_o,
  output logic window_valid_o,
  output logic [7:0] window_tag_o,
  output logic window_decided_o,
  output logic window_by_hit_o,
  output logic previous_by_hit_o,
  output logic next_valid_o,
  output cand_idx_t next_idx_o
);

  localparam int unsigned NUM_CLASSES = HISTORY_DEPTH + 1;

  logic [HISTORY_DEPTH-1:0] entry_valid_q;
  logic [HISTORY_DEPTH-1:0][KEY_WIDTH-1:0] entry_key_q;
  logic [HISTORY_DEPTH-1:0][MAX_RAW_CANDIDATES-1:0] match_q;

  // Move a hit to the front, dropping an equal entry or the oldest one
  logic [HISTORY_DEPTH-1:0] push_valid;
  logic [HISTORY_DEPTH-1:0][KEY_WIDTH-1:0] push_key;

  always_comb begin
    int unsigned fill;
    push_valid = '0;
    push_key = '0;
    push_valid[0] = 1'b1;
    push_key[0] = hit_key_i;
    fill = 1;
    for (int unsigned h = 0; h < HISTORY_DEPTH; h++) begin
      if (entry_valid_q[h] && (entry_key_q[h] != hit_key_i) && (fill < HISTORY_DEPTH)) begin
        push_valid[fill] = 1'b1;
        push_key[fill]   = entry_key_q[h];
        fill++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_key_q   <= '0;
    end else if (clear_i) begin
      entry_valid_q <= '0;
    end else if (hit_valid_i) begin
      entry_valid_q <= push_valid;
      entry_key_q   <= push_key;
    end
  end

  assign history_any_o = |entry_valid_q;

  // Window state
  logic window_valid_q;
  logic [7:0] window_tag_q;
  logic window_decided_q;
  logic window_by_hit_q;
  logic previous_by_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= 1'b0;
      window_tag_q <= '0;
      window_decided_q <= 1'b0;
      window_by_hit_q <= 1'b0;
      previous_by_hit_q <= 1'b0;
    end else begin
      if (open_i) begin
        window_valid_q <= 1'b1;
        window_tag_q <= open_tag_i;
        window_decided_q <= 1'b0;
        window_by_hit_q <= 1'b0;
        if (window_valid_q) begin
          previous_by_hit_q <= window_by_hit_q;
        end
      end
      if (default_i) begin
        window_decided_q <= 1'b1;
        window_by_hit_q  <= 1'b0;
      end
      if (hit_valid_i) begin
        window_decided_q <= 1'b1;
        window_by_hit_q  <= 1'b1;
      end
    end
  end

  assign window_valid_o = window_valid_q;
  assign window_tag_o = window_tag_q;
  assign window_decided_o = window_decided_q;
  assign window_by_hit_o = window_by_hit_q;
  assign previous_by_hit_o = previous_by_hit_q;

  // Capture the candidates that match each entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else if (capture_i) begin
      for (int unsigned h = 0; h < HISTORY_DEPTH; h++) begin
        for (int unsigned i = 0; i < MAX_RAW_CANDIDATES; i++) begin
          match_q[h][i] <= entry_valid_q[h] && (key_i[i] == entry_key_q[h]);
        end
      end
    end
  end

  // Pick the first class with a candidate left, then its lowest index
  logic [NUM_CLASSES-1:0][MAX_RAW_CANDIDATES-1:0] class_todo;
  logic [MAX_RAW_CANDIDATES-1:0] matched_any;
  logic [MAX_RAW_CANDIDATES-1:0] chosen;

  always_comb begin
    matched_any = '0;
    for (int unsigned h = 0; h < HISTORY_DEPTH; h++) begin
      class_todo[h] = match_q[h] & wake_todo_i;
      matched_any |= match_q[h];
    end
    class_todo[HISTORY_DEPTH] = ~matched_any & wake_todo_i;
  end

  always_comb begin
    logic found;
    found  = 1'b0;
    chosen = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (!found && (class_todo[c] != '0)) begin
        chosen = class_todo[c];
        found  = 1'b1;
      end
    end
  end

  // Lowest set bit through a log-depth prefix OR
  function automatic logic [MAX_RAW_CANDIDATES-1:0] lowest_one(
      logic [MAX_RAW_CANDIDATES-1:0] vector);
    logic [MAX_RAW_CANDIDATES-1:0] below;
    below = vector << 1;
    for (int unsigned span = 1; span < MAX_RAW_CANDIDATES; span = span * 2) begin
      below = below | (below << span);
    end
    return vector & ~below;
  endfunction

  // Lowest index of the chosen class
  logic [MAX_RAW_CANDIDATES-1:0] lowest;

  always_comb begin
    lowest = lowest_one(chosen);
    next_idx_o = '0;
    for (int unsigned i = 0; i < MAX_RAW_CANDIDATES; i++) begin
      if (lowest[i]) begin
        next_idx_o |= cand_idx_t'(i);
      end
    end
  end

  assign next_valid_o = (wake_todo_i != '0);

  // Normal candidates go in raw order
  logic [MAX_RAW_CANDIDATES-1:0] normal_lowest;

  always_comb begin
    normal_lowest = lowest_one(normal_todo_i);
    normal_idx_o  = '0;
    for (int unsigned i = 0; i < MAX_RAW_CANDIDATES; i++) begin
      if (normal_lowest[i]) begin
        normal_idx_o |= cand_idx_t'(i);
      end
    end
  end

  assign normal_any_o = (normal_todo_i != '0);

  // Assertions
  plw_history_entries_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    entry_valid_q[0] && entry_valid_q[1] |-> entry_key_q[0] != entry_key_q[1]);

  plw_history_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(entry_valid_q + 1'b1));

  plw_history_window_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (default_i || hit_valid_i) |-> window_valid_q && !window_decided_q && !(default_i && hit_valid_i));

  plw_history_next_todo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_o |-> wake_todo_i[next_idx_o]);

  // Idle in reset, past the power-up edge
  plw_history_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !window_valid_o && !next_valid_o);

endmodule
