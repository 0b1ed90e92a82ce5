// Decoder f and g lanes

module plw_list_dec_fg
  import plw_pkg::*;
  import plw_dec_pkg::*;
(
  input  logic       op_g_i,
  input  llr_row_t   alpha_a_i,
  input  llr_row_t   alpha_b_i,
  input  lane_mask_t beta_i,
  output llr_row_t   alpha_o
);

  localparam int unsigned WIDE = LLR_WIDTH + 1;
  localparam logic signed [WIDE-1:0] LLR_LIMIT = WIDE'(signed'(127));
  localparam llr_t LLR_FORBIDDEN = llr_t'(8'h80);

  always_comb begin
    logic signed [WIDE-1:0] sum;
    mag_t                   mag_a;
    mag_t                   mag_b;
    mag_t                   mag_min;
    for (int i = 0; i < LANES; i++) begin
      sum = '0;
      mag_a = alpha_a_i[i][LLR_WIDTH-1] ? mag_t'(-alpha_a_i[i]) : mag_t'(alpha_a_i[i]);
      mag_b = alpha_b_i[i][LLR_WIDTH-1] ? mag_t'(-alpha_b_i[i]) : mag_t'(alpha_b_i[i]);
      mag_min = (mag_a < mag_b) ? mag_a : mag_b;
      if (op_g_i) begin
        if (beta_i[i]) begin
          sum = WIDE'(alpha_b_i[i]) - WIDE'(alpha_a_i[i]);
        end else begin
          sum = WIDE'(alpha_b_i[i]) + WIDE'(alpha_a_i[i]);
        end
        if (sum > LLR_LIMIT) begin
          alpha_o[i] = llr_t'(LLR_LIMIT);
        end else if (sum < -LLR_LIMIT) begin
          alpha_o[i] = llr_t'(-LLR_LIMIT);
        end else begin
          alpha_o[i] = llr_t'(sum);
        end
      end else begin
        if (alpha_a_i[i][LLR_WIDTH-1] ^ alpha_b_i[i][LLR_WIDTH-1]) begin
          alpha_o[i] = -llr_t'({1'b0, mag_min});
        end else begin
          alpha_o[i] = llr_t'({1'b0, mag_min});
        end
      end
    end
  end

  // Assertions
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      plw_fg_llr_range :
      assert (alpha_o[i] != LLR_FORBIDDEN)
      else $error("f or g produced -128 in lane %0d", i);
    end
  end

endmodule
