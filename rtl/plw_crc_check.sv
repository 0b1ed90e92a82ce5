// CRC check with RNTI unmasking and early stop

module plw_crc_check
  import plw_pkg::*;
  import plw_dec_pkg::*;
#(
  parameter int unsigned LIST_MAX = plw_pkg::LIST_SIZE_MAX,
  parameter int unsigned QUEUE_DEPTH = 4
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                start_i,
  input  logic                                clear_i,
  input  payload_len_t                        payload_size_i,
  input  bit_idx_t                            k_i,
  input  rnti_mask_t                          rnti_mask_i,
  input  rnti_t               [NUM_RNTIS-1:0] rnti_value_i,
  output logic                                pi_rd_en_o,
  output logic                [          7:0] pi_rd_addr_o,
  input  logic                [          7:0] pi_rd_data_i,
  input  logic                                event_valid_i,
  input  plw_dec_event_t                      event_i,
  output logic                                event_ready_o,
  output logic                                early_stop_o,
  output logic                                result_valid_o,
  output plw_dec_crc_result_t                 result_o
);

  localparam int unsigned QUEUE_PTR_WIDTH = $clog2(QUEUE_DEPTH);
  localparam int unsigned RNTI_BITS = CRC_LENGTH - 8;

  // Trial parameters
  logic                         active_q;
  payload_len_t                 payload_size_q;
  bit_idx_t                     k_q;
  rnti_mask_t                   rnti_mask_q;
  rnti_t        [NUM_RNTIS-1:0] rnti_value_q;
  syndrome_t                    check_q;
  syndrome_t                    expect_q;
  syndrome_t                    check_d;
  syndrome_t                    expect_d;

  // Find the parity bits every RNTI of the candidate agrees on
  always_comb begin
    logic ones;
    logic zeros;
    check_d  = '0;
    expect_d = '0;
    for (int j = 0; j < 8; j++) begin
      check_d[j] = 1'b1;
    end
    for (int b = 0; b < RNTI_BITS; b++) begin
      ones  = 1'b1;
      zeros = 1'b1;
      for (int r = 0; r < NUM_RNTIS; r++) begin
        if (rnti_mask_i[r]) begin
          ones  = ones & rnti_value_i[r][RNTI_BITS-1-b];
          zeros = zeros & ~rnti_value_i[r][RNTI_BITS-1-b];
        end
      end
      check_d[8+b]  = ones | zeros;
      expect_d[8+b] = ones;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
    end else if (clear_i) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      payload_size_q <= payload_size_i;
      k_q <= k_i;
      rnti_mask_q <= rnti_mask_i;
      rnti_value_q <= rnti_value_i;
      check_q <= check_d;
      expect_q <= expect_d;
    end
  end

  // Interleaver table load
  logic     [K_MAX-1:0] entry_crc_q;
  bit_idx_t [K_MAX-1:0] entry_index_q;
  bit_idx_t             issue_count_q;
  bit_idx_t             load_count_q;
  logic                 load_pending_q;

  assign pi_rd_en_o   = active_q && (issue_count_q < k_q);
  assign pi_rd_addr_o = issue_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_count_q  <= '0;
      load_count_q   <= '0;
      load_pending_q <= 1'b0;
    end else if (start_i || clear_i) begin
      issue_count_q  <= '0;
      load_count_q   <= '0;
      load_pending_q <= 1'b0;
    end else begin
      load_pending_q <= pi_rd_en_o;
      if (pi_rd_en_o) begin
        issue_count_q <= issue_count_q + 1'b1;
      end
      if (load_pending_q) begin
        load_count_q <= load_count_q + 1'b1;
      end
    end
  end

  // Store each decoded bit's role: payload bit with its remainder index, or parity bit j
  always_ff @(posedge clk_i) begin
    if (load_pending_q) begin
      if (pi_rd_data_i >= payload_size_q) begin
        entry_crc_q[load_count_q]   <= 1'b1;
        entry_index_q[load_count_q] <= pi_rd_data_i - payload_size_q;
      end else begin
        entry_crc_q[load_count_q]   <= 1'b0;
        entry_index_q[load_count_q] <= payload_size_q - 8'd1 - pi_rd_data_i;
      end
    end
  end

  // Event queue
  plw_dec_event_t [    QUEUE_DEPTH-1:0] queue_q;
  logic           [QUEUE_PTR_WIDTH-1:0] write_ptr_q;
  logic           [QUEUE_PTR_WIDTH-1:0] read_ptr_q;
  logic           [  QUEUE_PTR_WIDTH:0] level_q;
  logic                                 push;
  logic                                 pop;
  plw_dec_event_t                       head;

  assign event_ready_o = active_q && (level_q < (QUEUE_PTR_WIDTH + 1)'(QUEUE_DEPTH));
  assign push = event_valid_i && event_ready_o;
  assign head = queue_q[read_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
    end else if (start_i || clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      level_q <= level_q + (QUEUE_PTR_WIDTH + 1)'(push) - (QUEUE_PTR_WIDTH + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[write_ptr_q] <= event_i;
    end
  end

  // Path syndromes and fail flags
  syndrome_t   [LIST_MAX-1:0] syndrome_q;
  logic        [LIST_MAX-1:0] fail_q;
  path_count_t                paths_q;
  logic        [ LANE_LOG2:0] bit_q;
  syndrome_t                  start_syndrome;
  syndrome_t                  remainder;
  bit_idx_t                   bit_index;
  logic                       bit_crc;
  bit_idx_t                   bit_entry;
  logic                       bit_ready;
  syndrome_t                  bit_contribution;
  logic                       head_valid;
  logic        [LIST_MAX-1:0] path_active;

  assign head_valid = active_q && (level_q != '0);
  assign bit_index = head.k_start + bit_idx_t'(bit_q);
  assign bit_crc = entry_crc_q[bit_index];
  assign bit_entry = entry_index_q[bit_index];
  assign bit_ready = load_count_q > bit_index;
  assign bit_contribution = bit_crc ? (syndrome_t'(1) << bit_entry[4:0]) : remainder;

  always_comb begin
    for (int p = 0; p < LIST_MAX; p++) begin
      path_active[p] = path_count_t'(p) < paths_q;
    end
  end

  plw_crc_rom u_rom (
    .index_i       (bit_entry),
    .remainder_o   (remainder),
    .payload_size_i(payload_size_i),
    .start_o       (start_syndrome)
  );

  // Apply one event, or one decoded bit of a bits event, per cycle
  logic                                              result_valid_q;
  plw_dec_crc_result_t                               result_q;
  logic                [LIST_MAX-1:0][NUM_RNTIS-1:0] pass;
  plw_dec_crc_result_t                               final_result;

  always_comb begin
    pop = 1'b0;
    if (head_valid) begin
      case (head.kind)
        EV_PERM:   pop = 1'b1;
        EV_BITS:   pop = bit_ready && ((bit_q + 1'b1) >= head.bit_count);
        EV_FINISH: pop = 1'b1;
        default:   pop = 1'b1;
      endcase
    end
  end

  // Final check against every RNTI of the candidate
  always_comb begin
    logic found;
    logic found_rnti;
    for (int p = 0; p < LIST_MAX; p++) begin
      for (int r = 0; r < NUM_RNTIS; r++) begin
        syndrome_t target;
        target = '0;
        for (int b = 0; b < RNTI_BITS; b++) begin
          target[8+b] = rnti_value_q[r][RNTI_BITS-1-b];
        end
        pass[p][r] = path_active[p] && !fail_q[p] && rnti_mask_q[r] && (syndrome_q[p] == target);
      end
    end
    final_result = '0;
    found = 1'b0;
    found_rnti = 1'b0;
    for (int p = 0; p < LIST_MAX; p++) begin
      if (!found && |pass[p]) begin
        found = 1'b1;
        final_result.winner = path_t'(p);
        found_rnti = 1'b0;
        for (int r = 0; r < NUM_RNTIS; r++) begin
          if (!found_rnti && pass[p][r]) begin
            found_rnti = 1'b1;
            final_result.rnti_idx = rnti_idx_t'(r);
          end
        end
      end
    end
    if (found) begin
      final_result.result = RES_HIT;
    end else if (&(fail_q | ~path_active)) begin
      final_result.result = RES_EARLY_STOP;
    end else begin
      final_result.result = RES_CRC_FAIL;
    end
  end

  // Select a parent path with the index bits of this build. The event carries the package's
  // eight path entries, and every parent it names is below LIST_MAX.
  localparam int unsigned PARENT_WIDTH = LIST_MAX > 1 ? $clog2(LIST_MAX) : 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= '0;
      paths_q <= '0;
      bit_q <= '0;
      result_valid_q <= 1'b0;
      result_q <= '0;
    end else if (start_i) begin
      fail_q <= '0;
      paths_q <= path_count_t'(1);
      bit_q <= '0;
      result_valid_q <= 1'b0;
    end else if (clear_i) begin
      bit_q <= '0;
      result_valid_q <= 1'b0;
    end else if (head_valid) begin
      case (head.kind)
        EV_PERM: begin
          for (int i = 0; i < LIST_MAX; i++) begin
            fail_q[i] <= fail_q[head.parent[i][PARENT_WIDTH-1:0]];
          end
          paths_q <= head.paths;
        end
        EV_BITS: begin
          if (bit_ready) begin
            bit_q <= pop ? '0 : bit_q + 1'b1;
            for (int p = 0; p < LIST_MAX; p++) begin
              if (bit_crc && check_q[bit_entry[4:0]]
                  && ((syndrome_q[p][bit_entry[4:0]] ^ head.bits[p][bit_q[LANE_LOG2-1:0]])
                      != expect_q[bit_entry[4:0]])) begin
                fail_q[p] <= 1'b1;
              end
            end
          end
        end
        EV_FINISH: begin
          result_valid_q <= 1'b1;
          result_q <= final_result;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int p = 0; p < LIST_MAX; p++) begin
        syndrome_q[p] <= start_syndrome;
      end
    end else if (head_valid && head.kind == EV_PERM) begin
      for (int i = 0; i < LIST_MAX; i++) begin
        syndrome_q[i] <= syndrome_q[head.parent[i][PARENT_WIDTH-1:0]];
      end
    end else if (head_valid && head.kind == EV_BITS && bit_ready) begin
      for (int p = 0; p < LIST_MAX; p++) begin
        if (head.bits[p][bit_q[LANE_LOG2-1:0]]) begin
          syndrome_q[p] <= syndrome_q[p] ^ bit_contribution;
        end
      end
    end
  end

  assign early_stop_o = active_q && (&(fail_q | ~path_active));
  assign result_valid_o = result_valid_q;
  assign result_o = result_q;

  // Assertions
  if (QUEUE_DEPTH < 2 || (QUEUE_DEPTH & (QUEUE_DEPTH - 1)) != 0) begin : g_depth_check
    $error("QUEUE_DEPTH must be a power of two of at least 2");
  end

  plw_crc_queue_level_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    level_q <= (QUEUE_PTR_WIDTH + 1)'(QUEUE_DEPTH))
  else $error("CRC event queue overflow");

  plw_crc_queue_level_tracks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    level_q[QUEUE_PTR_WIDTH-1:0] == QUEUE_PTR_WIDTH'(write_ptr_q - read_ptr_q))
  else $error("CRC event queue level does not match its pointers");

  plw_crc_queue_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> level_q != '0)
  else $error("CRC event queue underflow");

  plw_crc_bits_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid && head.kind == EV_BITS |-> head.bit_count != '0
    && (head.k_start + bit_idx_t'(head.bit_count)) <= k_q)
  else $error("decoded bits past K");

  for (genvar i = 0; i < LIST_MAX; i++) begin : g_parent
    plw_crc_parent_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid && head.kind == EV_PERM |-> 32'(head.parent[i]) < LIST_MAX)
    else $error("parent of path %0d past LIST_MAX", i);
  end

  plw_crc_paths_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q |-> paths_q != '0 && paths_q <= path_count_t'(LIST_MAX))
  else $error("active path count out of range");

  plw_crc_rom_index_in_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid && head.kind == EV_BITS && bit_ready && !bit_crc
    |-> bit_entry < bit_idx_t'(PAYLOAD_MAX))
  else $error("CRC remainder index past the table");

  // Check from the second edge in reset, because a reset that is already low at power-up has
  // no falling edge in simulation and only the first edge clears the flops
  plw_crc_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !pi_rd_en_o && !event_ready_o && !early_stop_o
      && !result_valid_o)
  else $error("CRC check output active in reset");

endmodule
