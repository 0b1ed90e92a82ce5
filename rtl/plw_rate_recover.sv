// Polar rate recovery and code construction

module plw_rate_recover
  import plw_pkg::*;
#(
  parameter int unsigned DEC_CORES = DEC_CORES_MAX
) (
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  input  logic                                                trial_valid_i,
  input  plw_trial_t                                          trial_i,
  output logic                                                trial_ready_o,
  input  logic                                                beat_valid_i,
  input  plw_llr_beat_t                                       beat_i,
  output logic                                                beat_ready_o,
  output logic          [NUM_CONTEXTS-1:0]                    ctx_valid_o,
  output plw_ctx_info_t [NUM_CONTEXTS-1:0]                    ctx_info_o,
  input  logic          [NUM_CONTEXTS-1:0]                    ctx_release_i,
  input  logic          [   DEC_CORES-1:0]                    ctx_llr_rd_en_i,
  input  ctx_idx_t      [   DEC_CORES-1:0]                    ctx_llr_rd_sel_i,
  input  logic          [   DEC_CORES-1:0][CTX_ROW_WIDTH-1:0] ctx_llr_rd_addr_i,
  output llr_t          [   DEC_CORES-1:0][LLRS_PER_BEAT-1:0] ctx_llr_rd_data_o,
  input  logic          [   DEC_CORES-1:0]                    ctx_pi_rd_en_i,
  input  ctx_idx_t      [   DEC_CORES-1:0]                    ctx_pi_rd_sel_i,
  input  logic          [   DEC_CORES-1:0][              7:0] ctx_pi_rd_addr_i,
  output logic          [   DEC_CORES-1:0][              7:0] ctx_pi_rd_data_o
);
  import plw_rate_recover_pkg::*;

  localparam int unsigned NUM_BANKS = 2;

  typedef enum logic [2:0] {
    BANK_FREE,
    BANK_SETUP,
    BANK_QUEUED,
    BANK_ACCUM,
    BANK_FULL
  } bank_state_e;

  typedef enum logic [1:0] {
    CTX_FREE,
    CTX_FILL,
    CTX_VALID
  } ctx_state_e;

  bank_state_e [NUM_BANKS-1:0] bank_state_q;
  ctx_state_e [NUM_CONTEXTS-1:0] ctx_state_q;
  plw_rr_code_t [NUM_BANKS-1:0] bank_code_q;
  logic intake_ptr_q;
  logic reset_done_q;
  logic accum_ptr_q;
  logic finish_bank_q;
  ctx_idx_t fill_ptr_q;

  // Trial intake and code parameters
  logic trial_accept;
  logic params_valid;
  logic params_bank;
  plw_rr_code_t params_code;

  // Rise one edge after reset release, so the trial ready needs no reset net in logic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  // Accept a trial into a free bank
  assign trial_ready_o = reset_done_q && bank_state_q[intake_ptr_q] == BANK_FREE;
  assign trial_accept  = trial_valid_i && trial_ready_o;

  plw_rate_recover_params u_params (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(trial_accept),
    .bank_i (intake_ptr_q),
    .trial_i(trial_i),
    .valid_o(params_valid),
    .bank_o (params_bank),
    .code_o (params_code)
  );

  always_ff @(posedge clk_i) begin
    if (params_valid) begin
      bank_code_q[params_bank] <= params_code;
    end
  end

  // Accumulation into the bank of the oldest queued trial
  logic accum_start;
  logic accum_ready;
  logic accum_done;
  logic accum_done_bank;
  logic accum_ram_bank;
  logic accum_read_enable;
  logic [CTX_ROW_WIDTH-1:0] accum_read_addr;
  acc_row_t accum_read_data;
  logic accum_write_enable;
  logic [CTX_ROW_WIDTH-1:0] accum_write_addr;
  acc_row_t accum_write_data;

  assign accum_start = (bank_state_q[accum_ptr_q] == BANK_QUEUED) && accum_ready;

  plw_rate_recover_accum u_accum (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (accum_start),
    .bank_i            (accum_ptr_q),
    .code_i            (bank_code_q[accum_ptr_q]),
    .ready_o           (accum_ready),
    .done_o            (accum_done),
    .done_bank_o       (accum_done_bank),
    .beat_valid_i      (beat_valid_i),
    .beat_i            (beat_i),
    .beat_ready_o      (beat_ready_o),
    .ram_bank_o        (accum_ram_bank),
    .ram_read_enable_o (accum_read_enable),
    .ram_read_addr_o   (accum_read_addr),
    .ram_read_data_i   (accum_read_data),
    .ram_write_enable_o(accum_write_enable),
    .ram_write_addr_o  (accum_write_addr),
    .ram_write_data_o  (accum_write_data)
  );

  // Trial context finish: frozen set, interleaver and copy
  logic finish_busy_q;
  logic copy_started_q;
  logic frozen_seen_q;
  logic pi_seen_q;
  logic copy_seen_q;
  logic finish_start;
  logic finish_end;
  logic copy_start;
  logic copy_busy;
  logic copy_done;
  logic frozen_busy;
  logic frozen_done;
  logic pi_busy;
  logic pi_done;
  logic copy_ram_bank;
  logic copy_read_enable;
  logic [CTX_ROW_WIDTH-1:0] copy_read_addr;
  acc_row_t copy_read_data;
  logic ctx_write_enable;
  logic [CTX_ADDR_WIDTH-1:0] ctx_write_addr;
  llr_row_t ctx_write_data;
  logic [NUM_CONTEXTS-1:0][N_MAX-1:0] frozen;

  // Finish the banks in turn into the contexts in fill order
  assign finish_start = !finish_busy_q && (ctx_state_q[fill_ptr_q] == CTX_FREE)
      && (bank_state_q[finish_bank_q] inside {BANK_QUEUED, BANK_ACCUM, BANK_FULL});
  assign copy_start = finish_busy_q && !copy_started_q && (bank_state_q[finish_bank_q] == BANK_FULL);
  assign finish_end = finish_busy_q && (frozen_seen_q || frozen_done) && (pi_seen_q || pi_done)
      && (copy_seen_q || copy_done);

  plw_rate_recover_frozen u_frozen (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (finish_start),
    .context_i(fill_ptr_q),
    .code_i   (bank_code_q[finish_bank_q]),
    .busy_o   (frozen_busy),
    .done_o   (frozen_done),
    .frozen_o (frozen)
  );

  plw_rate_recover_pi #(
    .READ_PORTS(DEC_CORES)
  ) u_pi (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (finish_start),
    .context_i    (fill_ptr_q),
    .k_i          (bank_code_q[finish_bank_q].k),
    .busy_o       (pi_busy),
    .done_o       (pi_done),
    .read_enable_i(ctx_pi_rd_en_i),
    .read_select_i(ctx_pi_rd_sel_i),
    .read_addr_i  (ctx_pi_rd_addr_i),
    .read_data_o  (ctx_pi_rd_data_o)
  );

  plw_rate_recover_copy u_copy (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (copy_start),
    .bank_i            (finish_bank_q),
    .context_i         (fill_ptr_q),
    .n_log2_i          (bank_code_q[finish_bank_q].n_log2),
    .busy_o            (copy_busy),
    .done_o            (copy_done),
    .ram_bank_o        (copy_ram_bank),
    .ram_read_enable_o (copy_read_enable),
    .ram_read_addr_o   (copy_read_addr),
    .ram_read_data_i   (copy_read_data),
    .ctx_write_enable_o(ctx_write_enable),
    .ctx_write_addr_o  (ctx_write_addr),
    .ctx_write_data_o  (ctx_write_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_busy_q <= 1'b0;
      copy_started_q <= 1'b0;
      frozen_seen_q <= 1'b0;
      pi_seen_q <= 1'b0;
      copy_seen_q <= 1'b0;
    end else if (finish_start) begin
      finish_busy_q <= 1'b1;
      copy_started_q <= 1'b0;
      frozen_seen_q <= 1'b0;
      pi_seen_q <= 1'b0;
      copy_seen_q <= 1'b0;
    end else if (finish_end) begin
      finish_busy_q <= 1'b0;
    end else begin
      copy_started_q <= copy_started_q || copy_start;
      frozen_seen_q <= frozen_seen_q || frozen_done;
      pi_seen_q <= pi_seen_q || pi_done;
      copy_seen_q <= copy_seen_q || copy_done;
    end
  end

  // Track bank and context states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_state_q <= {NUM_BANKS{BANK_FREE}};
      ctx_state_q <= {NUM_CONTEXTS{CTX_FREE}};
      intake_ptr_q <= 1'b0;
      accum_ptr_q <= 1'b0;
      finish_bank_q <= 1'b0;
      fill_ptr_q <= '0;
    end else begin
      if (trial_accept) begin
        intake_ptr_q <= !intake_ptr_q;
      end
      if (accum_start) begin
        accum_ptr_q <= !accum_ptr_q;
      end
      if (finish_end) begin
        finish_bank_q <= !finish_bank_q;
        fill_ptr_q <= fill_ptr_q + 1'b1;
      end

      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (trial_accept && intake_ptr_q == 1'(bank)) begin
          bank_state_q[bank] <= BANK_SETUP;
        end
        if (params_valid && params_bank == 1'(bank)) begin
          bank_state_q[bank] <= BANK_QUEUED;
        end
        if (accum_start && accum_ptr_q == 1'(bank)) begin
          bank_state_q[bank] <= BANK_ACCUM;
        end
        if (accum_done && accum_done_bank == 1'(bank)) begin
          bank_state_q[bank] <= BANK_FULL;
        end
        if (copy_done && copy_ram_bank == 1'(bank)) begin
          bank_state_q[bank] <= BANK_FREE;
        end
      end

      for (int unsigned slot = 0; slot < NUM_CONTEXTS; slot++) begin
        if (finish_start && fill_ptr_q == ctx_idx_t'(slot)) begin
          ctx_state_q[slot] <= CTX_FILL;
        end
        if (finish_end && fill_ptr_q == ctx_idx_t'(slot)) begin
          ctx_state_q[slot] <= CTX_VALID;
        end
        if (ctx_release_i[slot] && ctx_state_q[slot] == CTX_VALID) begin
          ctx_state_q[slot] <= CTX_FREE;
        end
      end
    end
  end

  // Accumulator banks
  logic [NUM_BANKS-1:0] acc_read_enable;
  logic [NUM_BANKS-1:0][CTX_ROW_WIDTH-1:0] acc_read_addr;
  acc_row_t [NUM_BANKS-1:0] acc_read_data;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_acc_bank
    localparam logic BANK_INDEX = 1'(unsigned'(bank));
    logic accum_owns;
    logic [$bits(acc_row_t)-1:0] read_word;

    assign accum_owns = accum_read_enable && accum_ram_bank == BANK_INDEX;
    assign acc_read_enable[bank] = accum_owns || (copy_read_enable && copy_ram_bank == BANK_INDEX);
    assign acc_read_addr[bank] = accum_owns ? accum_read_addr : copy_read_addr;

    plw_ram_1r1w #(
      .DEPTH(CTX_ROWS),
      .WIDTH($bits(acc_row_t))
    ) u_acc_ram (
      .clk_i         (clk_i),
      .write_enable_i(accum_write_enable && accum_ram_bank == BANK_INDEX),
      .write_addr_i  (accum_write_addr),
      .write_data_i  (unsigned'(accum_write_data)),
      .read_enable_i (acc_read_enable[bank]),
      .read_addr_i   (acc_read_addr[bank]),
      .read_data_o   (read_word)
    );

    assign acc_read_data[bank] = acc_row_t'(read_word);
  end

  assign accum_read_data = acc_read_data[accum_ram_bank];
  assign copy_read_data  = acc_read_data[copy_ram_bank];

  // Channel LLRs, one RAM per context so that two cores read two contexts at once
  ctx_idx_t write_context;
  logic [CTX_ROW_WIDTH-1:0] write_row;
  logic [NUM_CONTEXTS-1:0][LLR_BEAT_WIDTH-1:0] ctx_read_word;

  assign write_context = ctx_write_addr[CTX_ROW_WIDTH+:CTX_IDX_WIDTH];
  assign write_row = ctx_write_addr[CTX_ROW_WIDTH-1:0];

  for (genvar slot = 0; slot < NUM_CONTEXTS; slot++) begin : gen_ctx_ram
    logic read_enable;
    logic [CTX_ROW_WIDTH-1:0] read_addr;

    // Take the read of the core that holds the context
    always_comb begin
      read_enable = 1'b0;
      read_addr = '0;
      for (int unsigned core = 0; core < DEC_CORES; core++) begin
        if (ctx_llr_rd_en_i[core] && ctx_llr_rd_sel_i[core] == ctx_idx_t'(slot)) begin
          read_enable = 1'b1;
          read_addr = ctx_llr_rd_addr_i[core];
        end
      end
    end

    plw_ram_1r1w #(
      .DEPTH(CTX_ROWS),
      .WIDTH(LLR_BEAT_WIDTH)
    ) u_ctx_ram (
      .clk_i         (clk_i),
      .write_enable_i(ctx_write_enable && write_context == ctx_idx_t'(slot)),
      .write_addr_i  (write_row),
      .write_data_i  (unsigned'(ctx_write_data)),
      .read_enable_i (read_enable),
      .read_addr_i   (read_addr),
      .read_data_o   (ctx_read_word[slot])
    );
  end

  // Return each core the word of the context it read
  ctx_idx_t [DEC_CORES-1:0] llr_read_context_q;

  for (genvar core = 0; core < DEC_CORES; core++) begin : gen_llr_port
    always_ff @(posedge clk_i) begin
      if (ctx_llr_rd_en_i[core]) begin
        llr_read_context_q[core] <= ctx_llr_rd_sel_i[core];
      end
    end

    assign ctx_llr_rd_data_o[core] = llr_row_t'(ctx_read_word[llr_read_context_q[core]]);
  end

  // Context descriptors
  plw_trial_t [NUM_CONTEXTS-1:0] ctx_trial_q;
  logic [NUM_CONTEXTS-1:0][3:0] ctx_n_log2_q;
  logic [NUM_CONTEXTS-1:0][7:0] ctx_k_q;

  always_ff @(posedge clk_i) begin
    if (finish_start) begin
      ctx_trial_q[fill_ptr_q] <= bank_code_q[finish_bank_q].trial;
      ctx_n_log2_q[fill_ptr_q] <= bank_code_q[finish_bank_q].n_log2;
      ctx_k_q[fill_ptr_q] <= 8'(bank_code_q[finish_bank_q].k);
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NUM_CONTEXTS; slot++) begin
      ctx_valid_o[slot] = ctx_state_q[slot] == CTX_VALID;
      ctx_info_o[slot].trial = ctx_trial_q[slot];
      ctx_info_o[slot].n_log2 = ctx_n_log2_q[slot];
      ctx_info_o[slot].k = ctx_k_q[slot];
      ctx_info_o[slot].frozen = frozen[slot];
    end
  end

  // Assertions
  plw_rate_recover_trial_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trial_valid_i && !trial_ready_o |=> trial_valid_i && $stable(
    trial_i
  ));
  plw_rate_recover_no_release_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trial_valid_i |-> !trial_i.release_only);
  plw_rate_recover_bank_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accum_read_enable && copy_read_enable |-> accum_ram_bank != copy_ram_bank);
  plw_rate_recover_ctx_write_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctx_write_enable |-> write_context == fill_ptr_q
                   && ctx_state_q[write_context] == CTX_FILL);

  // Fill the pool in issue order, one context at a time
  logic [NUM_CONTEXTS-1:0] ctx_fill;

  always_comb begin
    for (int unsigned slot = 0; slot < NUM_CONTEXTS; slot++) begin
      ctx_fill[slot] = ctx_state_q[slot] == CTX_FILL;
    end
  end

  plw_rate_recover_fill_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $countones(ctx_fill) <= 1 && (ctx_fill == '0 || ctx_fill[fill_ptr_q]));
  plw_rate_recover_engines_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   finish_start |-> !frozen_busy && !pi_busy && !copy_busy);

  for (genvar core = 0; core < DEC_CORES; core++) begin : g_port_checks
    plw_rate_recover_llr_read_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ctx_llr_rd_en_i[core] |-> ctx_valid_o[ctx_llr_rd_sel_i[core]]);
    plw_rate_recover_pi_read_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ctx_pi_rd_en_i[core] |-> ctx_valid_o[ctx_pi_rd_sel_i[core]]);

    // Never let two cores read one context
    for (genvar other = core + 1; other < DEC_CORES; other++) begin : g_pair
      plw_rate_recover_llr_read_shared :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       ctx_llr_rd_en_i[core] && ctx_llr_rd_en_i[other]
                       |-> ctx_llr_rd_sel_i[core] != ctx_llr_rd_sel_i[other]);
      plw_rate_recover_pi_read_shared :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       ctx_pi_rd_en_i[core] && ctx_pi_rd_en_i[other]
                       |-> ctx_pi_rd_sel_i[core] != ctx_pi_rd_sel_i[other]);
    end
  end

  for (genvar slot = 0; slot < NUM_CONTEXTS; slot++) begin : g_ctx_checks
    // Release only a full context
    plw_rate_recover_release_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ctx_release_i[slot] |-> ctx_valid_o[slot]);

    // Hold each context until its release
    plw_rate_recover_ctx_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ctx_valid_o[slot] && !ctx_release_i[slot] |=> ctx_valid_o[slot] && $stable(
      ctx_info_o[slot]
    ));

    // Count K information positions in each context mask
    plw_rate_recover_info_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ctx_valid_o[slot] |->
                     $countones(~ctx_info_o[slot].frozen) == 32'(ctx_info_o[slot].k));
  end

  // Idle in reset, past the power-up edge
  plw_rate_recover_idle_in_reset :
  assert property (@(posedge clk_i)
                   ##1 !rst_ni |-> !trial_ready_o && !beat_ready_o && ctx_valid_o == '0);

endmodule
