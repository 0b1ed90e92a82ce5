// Input interleaver pattern for K

module plw_rate_recover_pi
  import plw_pkg::*;
  import plw_polar_tables_pkg::*;
  import plw_rate_recover_pkg::*;
#(
  parameter int unsigned READ_PORTS = 2
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic                                         start_i,
  input  ctx_idx_t                                     context_i,
  input  logic     [   K_WIDTH-1:0]                    k_i,
  output logic                                         busy_o,
  output logic                                         done_o,
  input  logic     [READ_PORTS-1:0]                    read_enable_i,
  input  ctx_idx_t [READ_PORTS-1:0]                    read_select_i,
  input  logic     [READ_PORTS-1:0][PI_ADDR_WIDTH-1:0] read_addr_i,
  output logic     [READ_PORTS-1:0][     PI_WIDTH-1:0] read_data_o
);

  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_WIDTH = $clog2(LANES);
  localparam int unsigned GROUPS = PI_MAX_LENGTH / LANES;
  localparam int unsigned GROUP_WIDTH = $clog2(GROUPS);
  localparam int unsigned COUNT_WIDTH = $clog2(LANES + 1);

  typedef logic [PI_WIDTH-1:0] pi_t;

  logic running_q;
  ctx_idx_t context_q;
  pi_t base_q;
  logic [GROUP_WIDTH-1:0] group_q;

  // Walk PI_MAX and keep the entries at or above 164 - K
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      group_q   <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      group_q   <= '0;
    end else if (running_q) begin
      running_q <= group_q != GROUP_WIDTH'(GROUPS - 1);
      group_q   <= group_q + GROUP_WIDTH'(1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      context_q <= context_i;
      base_q <= pi_t'(K_WIDTH'(PI_MAX_LENGTH) - k_i);
    end
  end

  logic [LANES-1:0][PI_WIDTH-1:0] entry;

  plw_rate_recover_rom_pi u_pattern (
    .clk_i        (clk_i),
    .read_enable_i(running_q),
    .read_addr_i  (group_q),
    .read_data_o  (entry)
  );

  logic r_valid_q;
  logic r_last_q;

  always_ff @(posedge clk_i) begin
    if (running_q) begin
      r_last_q <= group_q == GROUP_WIDTH'(GROUPS - 1);
    end
  end

  logic p1_valid_q;
  logic p1_last_q;
  logic [LANES-1:0] p1_keep_q;
  pi_t [LANES-1:0] p1_value_q;

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      p1_last_q <= r_last_q;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        p1_keep_q[lane]  <= entry[lane] >= base_q;
        p1_value_q[lane] <= entry[lane] - base_q;
      end
    end
  end

  // Pack the kept entries to the low lanes
  pi_t [LANES-1:0] packed_value;
  logic [COUNT_WIDTH-1:0] packed_count;

  always_comb begin
    packed_value = '0;
    packed_count = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (p1_keep_q[lane]) begin
        packed_value[packed_count[LANE_WIDTH-1:0]] = p1_value_q[lane];
        packed_count = packed_count + COUNT_WIDTH'(1'b1);
      end
    end
  end

  logic p2_valid_q;
  logic p2_last_q;
  logic [COUNT_WIDTH-1:0] p2_count_q;
  pi_t [LANES-1:0] p2_value_q;
  pi_t write_pointer_q;

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_last_q  <= p1_last_q;
      p2_count_q <= packed_count;
      p2_value_q <= packed_value;
    end
  end

  // Store in four banks by address modulo four, one write per bank and cycle
  pi_t [NUM_CONTEXTS-1:0][PI_MAX_LENGTH-1:0] store_q;

  for (genvar bank = 0; bank < LANES; bank++) begin : gen_bank
    logic [LANE_WIDTH-1:0] lane;
    logic write;
    pi_t address;
    logic [GROUP_WIDTH-1:0] row;

    assign lane = LANE_WIDTH'(bank) - write_pointer_q[LANE_WIDTH-1:0];
    assign write = p2_valid_q && (COUNT_WIDTH'(lane) < p2_count_q);
    assign address = write_pointer_q + pi_t'(lane);
    assign row = GROUP_WIDTH'(address >> LANE_WIDTH);

    for (genvar slot = 0; slot < NUM_CONTEXTS; slot++) begin : gen_slot
      for (genvar index = 0; index < GROUPS; index++) begin : gen_row
        always_ff @(posedge clk_i) begin
          if (write && context_q == ctx_idx_t'(slot) && row == GROUP_WIDTH'(index)) begin
            store_q[slot][LANES*index+bank] <= p2_value_q[lane];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      write_pointer_q <= '0;
    end else begin
      r_valid_q  <= running_q;
      p1_valid_q <= r_valid_q;
      p2_valid_q <= p1_valid_q;
      if (start_i) begin
        write_pointer_q <= '0;
      end else if (p2_valid_q) begin
        write_pointer_q <= write_pointer_q + pi_t'(p2_count_q);
      end
    end
  end

  assign done_o = p2_valid_q && p2_last_q;
  assign busy_o = running_q || r_valid_q || p1_valid_q || p2_valid_q;

  // Read ports, one per core
  for (genvar port = 0; port < READ_PORTS; port++) begin : gen_port
    always_ff @(posedge clk_i) begin
      if (read_enable_i[port]) begin
        read_data_o[port] <= store_q[read_select_i[port]][read_addr_i[port]];
      end
    end
  end

  // Assertions
  plw_rate_recover_pi_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);
  plw_rate_recover_pi_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_o |-> K_WIDTH'(write_pointer_q) + K_WIDTH'(p2_count_q) == K_WIDTH'(
                   PI_MAX_LENGTH) - K_WIDTH'(base_q));
  for (genvar port = 0; port < READ_PORTS; port++) begin : gen_port_checks
    plw_rate_recover_pi_read_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     read_enable_i[port] |-> read_addr_i[port] < PI_ADDR_WIDTH'(PI_MAX_LENGTH));
  end
  // Idle in reset, past the power-up edge
  plw_rate_recover_pi_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !busy_o && !done_o);

endmodule
