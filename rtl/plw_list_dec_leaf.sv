// Decoder node analysis of one path

module plw_list_dec_leaf
  import plw_pkg::*;
  import plw_dec_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    load_i,
  input  logic                    first_i,
  input  lane_mask_t              lane_valid_i,
  input  llr_row_t                alpha_i,
  output sum_t                    neg_sum_o,
  output sum_t                    pos_sum_o,
  output lane_mask_t              hard_o,
  output logic                    parity_o,
  output lane_t      [RANKED-1:0] order_o,
  output mag_t       [RANKED-1:0] mag_o
);

  localparam int unsigned KEY_WIDTH = MAG_WIDTH + 1;

  // Capture the row
  logic       load_q;
  logic       first_q;
  lane_mask_t lane_valid_q;
  llr_row_t   alpha_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
    end else begin
      load_q <= load_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else if (load_i) begin
      lane_valid_q <= lane_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      first_q <= first_i;
      alpha_q <= alpha_i;
    end
  end

  // Sum the penalties and rank the magnitudes
  mag_t [LANES-1:0]                mag;
  logic [LANES-1:0][KEY_WIDTH-1:0] key;
  sum_t                            row_neg;
  sum_t                            row_pos;
  logic [LANES-1:0][    LANES-1:0] before_d;

  always_comb begin
    sum_t [LANES-1:0] neg_part;
    sum_t [LANES-1:0] pos_part;
    for (int i = 0; i < LANES; i++) begin
      mag[i] = alpha_q[i][LLR_WIDTH-1] ? mag_t'(-alpha_q[i]) : mag_t'(alpha_q[i]);
      key[i] = {~lane_valid_q[i], mag[i]};
      neg_part[i] = (lane_valid_q[i] && alpha_q[i][LLR_WIDTH-1]) ? sum_t'(mag[i]) : '0;
      pos_part[i] = (lane_valid_q[i] && !alpha_q[i][LLR_WIDTH-1]) ? sum_t'(mag[i]) : '0;
    end

    // Add pairs level by level, an adder tree rather than a chain
    for (int width = LANES / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        neg_part[i] = neg_part[2*i] + neg_part[2*i+1];
        pos_part[i] = pos_part[2*i] + pos_part[2*i+1];
      end
    end
    row_neg = neg_part[0];
    row_pos = pos_part[0];
  end

  // Compare each pair once, the lower lane winning a tie
  always_comb begin
    before_d = '0;
    for (int i = 0; i < LANES; i++) begin
      for (int j = 0; j < i; j++) begin
        before_d[i][j] = key[j] <= key[i];
        before_d[j][i] = !before_d[i][j];
      end
    end
  end

  logic                        rank_valid_q;
  logic [LANES-1:0][LANES-1:0] before_q;
  mag_t [LANES-1:0]            mag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_valid_q <= 1'b0;
    end else begin
      rank_valid_q <= load_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_q) begin
      neg_sum_o <= (first_q ? '0 : neg_sum_o) + row_neg;
      pos_sum_o <= (first_q ? '0 : pos_sum_o) + row_pos;
      for (int i = 0; i < LANES; i++) begin
        hard_o[i] <= lane_valid_q[i] & alpha_q[i][LLR_WIDTH-1];
      end
      before_q <= before_d;
      mag_q <= mag;
    end
  end

  assign parity_o = ^hard_o;

  // Pick the least reliable positions in order
  logic [LANES-1:0][LANE_LOG2:0] rank;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      rank[i] = (LANE_LOG2 + 1)'($countones(before_q[i]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_valid_q) begin
      for (int t = 0; t < RANKED; t++) begin
        order_o[t] <= '0;
        mag_o[t]   <= '0;
        for (int i = 0; i < LANES; i++) begin
          if (rank[i] == (LANE_LOG2 + 1)'(t)) begin
            order_o[t] <= lane_t'(i);
            mag_o[t]   <= mag_q[i];
          end
        end
      end
    end
  end

  // Assertions
  plw_leaf_first_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i && !first_i |-> load_q)
  else $error("node rows not back to back");

endmodule
