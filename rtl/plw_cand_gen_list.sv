// Candidate list with duplicate merging

module plw_cand_gen_list
  import plw_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         clear_i,
  input  logic         valid_i,
  input  plw_cand_t    cand_i,
  input  payload_len_t payload_size_i,
  input  logic         last_i,
  output logic         done_o,
  output cand_idx_t    distinct_o,
  input  logic         read_i,
  input  cand_idx_t    read_idx_i,
  output plw_cand_t    read_cand_o
);

  localparam int unsigned DEPTH = MAX_RAW_CANDIDATES;
  localparam int unsigned GROUP_WIDTH = 16;
  localparam int unsigned NUM_COMPARE_GROUPS = (DEPTH + GROUP_WIDTH - 1) / GROUP_WIDTH;
  localparam int unsigned GROUP_IDX_WIDTH = $clog2(GROUP_WIDTH);
  localparam int unsigned GROUP_SEL_WIDTH = $clog2(NUM_COMPARE_GROUPS);
  localparam int unsigned PADDED_DEPTH = NUM_COMPARE_GROUPS * GROUP_WIDTH;

  typedef struct packed {
    cce_t first_cce;
    al_log2_t al_log2;
    payload_len_t payload_size;
    logic ue_scrambling;
  } key_t;

  // Size class and wake-up flag of the candidate itself, before any merge
  typedef struct packed {
    class_idx_t size_class;
    logic wake;
  } own_t;

  typedef struct packed {
    ss_mask_t ss_mask;
    cell_mask_t cell_mask;
    rnti_mask_t rnti_mask;
    logic wake;
  } merge_t;

  typedef struct packed {
    plw_cand_kind_e kind;
    cand_idx_t dup_of;
    ss_idx_t ss_idx;
    cell_idx_t cell_entry;
    logic [2:0] m;
  } attr_t;

  typedef struct packed {
    cand_idx_t raw_idx;
    logic feasible;
    key_t key;
    own_t own;
    ss_idx_t ss_idx;
    cell_idx_t cell_entry;
    logic [2:0] m;
    merge_t merge;
    logic last;
  } entry_t;

  // An earlier candidate still in the compare pipeline that matches the new one
  typedef struct packed {
    logic match;
    cand_idx_t raw_idx;
  } near_t;

  typedef logic [GROUP_IDX_WIDTH-1:0] group_idx_t;
  typedef logic [GROUP_SEL_WIDTH-1:0] group_sel_t;

  key_t [DEPTH-1:0] key_q;
  own_t [DEPTH-1:0] own_q;
  logic [DEPTH-1:0] written_q;
  logic [DEPTH-1:0] original_q;
  merge_t [DEPTH-1:0] merge_q;

  entry_t entry_in;
  logic [PADDED_DEPTH-1:0] match;
  near_t near_compare;
  near_t near_group;

  logic compare_valid_q;
  entry_t compare_entry_q;
  logic [PADDED_DEPTH-1:0] match_q;
  near_t [1:0] compare_near_q;

  logic group_valid_q;
  entry_t group_entry_q;
  logic [NUM_COMPARE_GROUPS-1:0] group_any_q;
  group_idx_t [NUM_COMPARE_GROUPS-1:0] group_first_q;
  near_t [1:0] group_near_q;

  group_sel_t group_sel;
  logic older;
  logic near_older_ok;
  logic near_newer_ok;
  logic duplicate;
  cand_idx_t dup_of;
  plw_cand_kind_e kind;
  attr_t attr_write;
  attr_t attr_read;
  cand_idx_t distinct_q;

  cand_idx_t read_idx_q;
  cce_t read_first_cce_q;
  al_log2_t read_al_log2_q;
  logic read_ue_scrambling_q;
  class_idx_t read_size_class_q;
  merge_t read_merge_q;

  function automatic group_idx_t lowest_match(logic [GROUP_WIDTH-1:0] match_bits);
    logic found;
    found = 1'b0;
    lowest_match = '0;
    for (int unsigned i = 0; i < GROUP_WIDTH; i++) begin
      if (match_bits[i] && !found) begin
        found = 1'b1;
        lowest_match = GROUP_IDX_WIDTH'(i);
      end
    end
  endfunction

  // Two candidates merge on equal keys with one size class, or with neither a wake-up candidate
  function automatic logic mergeable(key_t key_a, own_t own_a, key_t key_b, own_t own_b);
    return key_a == key_b && (own_a.size_class == own_b.size_class || !own_a.wake && !own_b.wake);
  endfunction

  // Describe the new candidate
  always_comb begin
    entry_in.raw_idx = cand_i.raw_idx;
    entry_in.feasible = cand_i.kind == CAND_NORMAL;
    entry_in.key.first_cce = cand_i.first_cce;
    entry_in.key.al_log2 = cand_i.al_log2;
    entry_in.key.payload_size = payload_size_i;
    entry_in.key.ue_scrambling = cand_i.ue_scrambling;
    entry_in.own.size_class = cand_i.size_class;
    entry_in.own.wake = cand_i.wake;
    entry_in.ss_idx = cand_i.ss_idx;
    entry_in.cell_entry = cand_i.cell_entry;
    entry_in.m = cand_i.m;
    entry_in.merge.ss_mask = cand_i.ss_mask;
    entry_in.merge.cell_mask = cand_i.cell_mask;
    entry_in.merge.rnti_mask = cand_i.rnti_mask;
    entry_in.merge.wake = cand_i.wake;
    entry_in.last = last_i;
  end

  // Compare against every settled original
  // An original is settled once its kind is known, two stages after it arrives. The two
  // candidates still in the compare and group stages are compared on their own and checked
  // against their kind when the new candidate reaches the group stage.
  always_comb begin
    match = '0;
    for (int unsigned k = 0; k < DEPTH; k++) begin
      match[k] = original_q[k] && mergeable(key_q[k], own_q[k], entry_in.key, entry_in.own);
    end
  end

  always_comb begin
    near_compare.match = compare_valid_q && compare_entry_q.feasible &&
      mergeable(compare_entry_q.key, compare_entry_q.own, entry_in.key, entry_in.own);
    near_compare.raw_idx = compare_entry_q.raw_idx;
    near_group.match = group_valid_q && group_entry_q.feasible &&
      mergeable(group_entry_q.key, group_entry_q.own, entry_in.key, entry_in.own);
    near_group.raw_idx = group_entry_q.raw_idx;
  end

  // Store the key in arrival order
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      key_q[cand_i.raw_idx] <= entry_in.key;
      own_q[cand_i.raw_idx] <= entry_in.own;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (clear_i) begin
      written_q <= '0;
    end else if (valid_i) begin
      written_q[cand_i.raw_idx] <= 1'b1;
    end
  end

  // Stage the match vector
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      group_valid_q   <= 1'b0;
    end else begin
      compare_valid_q <= valid_i;
      group_valid_q   <= compare_valid_q;
    end
  end

  // Index 0 is the candidate in the group stage, the older of the two
  always_ff @(posedge clk_i) begin
    compare_entry_q <= entry_in;
    match_q <= entry_in.feasible ? match : '0;
    compare_near_q[0] <= '{
      match: entry_in.feasible && near_group.match,
      raw_idx: near_group.raw_idx
    };
    compare_near_q[1] <= '{
      match: entry_in.feasible && near_compare.match,
      raw_idx: near_compare.raw_idx
    };
  end

  // Reduce each group of sixteen
  always_ff @(posedge clk_i) begin
    group_entry_q <= compare_entry_q;
    group_near_q  <= compare_near_q;
    for (int unsigned g = 0; g < NUM_COMPARE_GROUPS; g++) begin
      group_any_q[g]   <= match_q[g*GROUP_WIDTH+:GROUP_WIDTH] != '0;
      group_first_q[g] <= lowest_match(match_q[g*GROUP_WIDTH+:GROUP_WIDTH]);
    end
  end

  // Pick the earliest original
  always_comb begin
    logic found;
    found = 1'b0;
    group_sel = '0;
    for (int unsigned g = 0; g < NUM_COMPARE_GROUPS; g++) begin
      if (group_any_q[g] && !found) begin
        found = 1'b1;
        group_sel = GROUP_SEL_WIDTH'(g);
      end
    end
  end

  // The two near candidates have their kind settled by now
  assign older = group_any_q != '0;
  assign near_older_ok = group_near_q[0].match && original_q[group_near_q[0].raw_idx];
  assign near_newer_ok = group_near_q[1].match && original_q[group_near_q[1].raw_idx];
  assign duplicate = older || near_older_ok || near_newer_ok;

  always_comb begin
    dup_of = group_near_q[1].raw_idx;
    if (older) begin
      dup_of = cand_idx_t'({group_sel, group_first_q[group_sel]});
    end else if (near_older_ok) begin
      dup_of = group_near_q[0].raw_idx;
    end
  end

  always_comb begin
    kind = CAND_INFEASIBLE;
    if (duplicate) begin
      kind = CAND_DUPLICATE;
    end else if (group_entry_q.feasible) begin
      kind = CAND_NORMAL;
    end
  end

  // Settle the kind
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      original_q <= '0;
    end else if (clear_i) begin
      original_q <= '0;
    end else if (group_valid_q && kind == CAND_NORMAL) begin
      original_q[group_entry_q.raw_idx] <= 1'b1;
    end
  end

  // Record the entry and merge into its original
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < DEPTH; k++) begin
      if (group_valid_q && cand_idx_t'(k) == group_entry_q.raw_idx) begin
        merge_q[k] <= group_entry_q.merge;
      end else if (group_valid_q && duplicate && cand_idx_t'(k) == dup_of) begin
        merge_q[k].ss_mask <= merge_q[k].ss_mask | group_entry_q.merge.ss_mask;
        merge_q[k].cell_mask <= merge_q[k].cell_mask | group_entry_q.merge.cell_mask;
        merge_q[k].rnti_mask <= merge_q[k].rnti_mask | group_entry_q.merge.rnti_mask;
        merge_q[k].wake <= merge_q[k].wake && group_entry_q.merge.wake;
      end
    end
  end

  always_comb begin
    attr_write.kind = kind;
    attr_write.dup_of = duplicate ? dup_of : cand_idx_t'(0);
    attr_write.ss_idx = group_entry_q.ss_idx;
    attr_write.cell_entry = group_entry_q.cell_entry;
    attr_write.m = group_entry_q.m;
  end

  plw_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH($bits(attr_t))
  ) u_attr_ram (
    .clk_i         (clk_i),
    .write_enable_i(group_valid_q),
    .write_addr_i  (group_entry_q.raw_idx),
    .write_data_i  (attr_write),
    .read_enable_i (read_i),
    .read_addr_i   (read_idx_i),
    .read_data_o   (attr_read)
  );

  // Count decodes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distinct_q <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= group_valid_q && group_entry_q.last;
      if (clear_i) begin
        distinct_q <= '0;
      end else if (group_valid_q && kind == CAND_NORMAL) begin
        distinct_q <= distinct_q + 1'b1;
      end
    end
  end

  assign distinct_o = distinct_q;

  // Read out a final entry
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_idx_q <= read_idx_i;
      read_first_cce_q <= key_q[read_idx_i].first_cce;
      read_al_log2_q <= key_q[read_idx_i].al_log2;
      read_ue_scrambling_q <= key_q[read_idx_i].ue_scrambling;
      read_size_class_q <= own_q[read_idx_i].size_class;
      read_merge_q <= merge_q[read_idx_i];
    end
  end

  always_comb begin
    read_cand_o = '0;
    read_cand_o.raw_idx = read_idx_q;
    read_cand_o.kind = attr_read.kind;
    read_cand_o.dup_of = attr_read.dup_of;
    read_cand_o.ss_idx = attr_read.ss_idx;
    read_cand_o.ss_mask = read_merge_q.ss_mask;
    read_cand_o.cell_entry = attr_read.cell_entry;
    read_cand_o.cell_mask = read_merge_q.cell_mask;
    read_cand_o.al_log2 = read_al_log2_q;
    read_cand_o.m = attr_read.m;
    read_cand_o.size_class = read_size_class_q;
    read_cand_o.first_cce = read_first_cce_q;
    read_cand_o.rnti_mask = read_merge_q.rnti_mask;
    read_cand_o.ue_scrambling = read_ue_scrambling_q;
    read_cand_o.wake = read_merge_q.wake;
  end

  // Assertions
  plw_list_raw_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> cand_i.raw_idx < cand_idx_t'(DEPTH));

  plw_list_dup_of_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> cand_i.dup_of == '0);

  plw_list_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && cand_i.raw_idx != '0 |-> written_q[cand_i.raw_idx - 1'b1]
      && !written_q[cand_i.raw_idx]);

  plw_list_dup_earlier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_q && duplicate |-> dup_of < group_entry_q.raw_idx && original_q[dup_of]);

  plw_list_dup_mergeable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_q && duplicate |-> group_entry_q.feasible
      && mergeable(
    key_q[dup_of], own_q[dup_of], group_entry_q.key, group_entry_q.own
  ));

  // The near candidates are the two just ahead, so older matches never come from them
  plw_list_near_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_valid_q && older |-> (!group_near_q[0].match || dup_of < group_near_q[0].raw_idx)
      && (!group_near_q[1].match || dup_of < group_near_q[1].raw_idx));

  plw_list_no_read_while_building :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_i |-> !valid_i && !compare_valid_q && !group_valid_q);

  plw_list_read_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> written_q[read_idx_i]);

  // Idle in reset, past the power-up edge
  plw_list_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !done_o);

endmodule
