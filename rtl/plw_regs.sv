// Register block and occasion queue

module plw_regs
  import plw_pkg::*;
#(
  parameter type apb_req_t = plw_apb_req_t,
  parameter type apb_rsp_t = plw_apb_rsp_t,
  parameter int unsigned OCC_QUEUE_DEPTH = 8,
  parameter int unsigned LIST_MAX = LIST_SIZE_MAX,
  parameter int unsigned DEC_CORES = DEC_CORES_MAX
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  apb_req_t         apb_req_i,
  output apb_rsp_t         apb_rsp_o,
  output logic             queue_valid_o,
  output plw_queue_entry_t queue_entry_o,
  input  logic             queue_ready_i,
  output plw_cfg_t         cfg_o,
  output epoch_t           epoch_o,
  output logic             abort_valid_o,
  output occ_tag_t         abort_tag_o,
  output plw_ring_cfg_t    ring_cfg_o,
  output logic             ring_reset_o,
  output logic             axi_error_clear_o,
  output plw_clock_ctrl_t  clock_ctrl_o,
  input  ring_ptr_t        ring_wr_ptr_i,
  input  logic             ring_idle_i,
  input  logic             ring_full_event_i,
  input  logic             axi_error_i,
  input  ring_ptr_t        axi_error_index_i,
  input  logic             occ_done_i,
  input  logic             llr_release_valid_i,
  input  occ_tag_t         llr_release_tag_i,
  input  logic             trial_done_i,
  input  logic             trial_hit_i,
  input  logic             wake_decision_i,
  output logic             irq_o
);

  localparam int unsigned WORD_BYTES = APB_DATA_WIDTH / 8;
  localparam int unsigned LEVEL_WIDTH = $clog2(OCC_QUEUE_DEPTH + 1);
  localparam int unsigned QUEUE_LEVEL_BITS = 4;
  localparam int unsigned CFG_INDEX_WIDTH = 4;
  localparam int unsigned COUNTER_WIDTH = 32;

  // CTRL bits
  localparam int unsigned CTRL_COMMIT = 0;
  localparam int unsigned CTRL_FLUSH = 1;
  localparam int unsigned CTRL_ABORT = 2;
  localparam int unsigned CTRL_AXI_ERROR_CLEAR = 3;

  typedef logic [APB_DATA_WIDTH-1:0] word_t;
  typedef logic [NUM_INTERRUPTS-1:0] irq_bits_t;
  typedef logic [COUNTER_WIDTH-1:0] counter_t;

  // Transfer kind, decoded one cycle ahead of the access
  typedef struct packed {
    logic write;
    logic push;
    logic overflow;
    logic commit;
    logic refused_pending;
    logic refused_full;
  } access_t;

  // APB request fields
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic  [  APB_ADDR_WIDTH-1:0] paddr;
  word_t                        pwdata;
  logic  [APB_DATA_WIDTH/8-1:0] pstrb;
  word_t                        byte_mask;

  assign psel    = apb_req_i.psel;
  assign penable = apb_req_i.penable;
  assign pwrite  = apb_req_i.pwrite;
  assign paddr   = apb_req_i.paddr;
  assign pwdata  = apb_req_i.pwdata;
  assign pstrb   = apb_req_i.pstrb;

  // PPROT is ignored
  (* unused *) logic unused_pprot;
  assign unused_pprot = ^apb_req_i.pprot;

  // Expand byte strobes
  always_comb begin
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      byte_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  // Control and status state
  logic                                   commit_pending_q;
  plw_cfg_t                               pending_q;
  plw_cfg_t                               active_q;
  epoch_t                                 epoch_q;
  occ_tag_t                               first_tag_q;
  logic                                   first_tag_valid_q;
  irq_bits_t                              int_status_q;
  irq_bits_t                              int_enable_q;
  plw_cfg_error_e                         cfg_error_code_q;
  logic             [CFG_INDEX_WIDTH-1:0] cfg_error_index_q;
  occ_tag_t                               release_tag_q;
  logic             [                7:0] release_count_q;
  plw_occ_cmd_t                           staging_q;
  plw_ring_cfg_t                          ring_cfg_q;
  plw_clock_ctrl_t                        clock_ctrl_q;
  counter_t                               occasion_count_q;
  counter_t                               trial_count_q;
  counter_t                               hit_count_q;
  counter_t                               decision_count_q;
  logic                                   axi_error_q;
  logic                                   abort_valid_q;
  occ_tag_t                               abort_tag_q;
  logic                                   ring_reset_q;
  logic                                   axi_error_clear_q;

  // Next state
  irq_bits_t                              int_set;
  irq_bits_t                              int_clear;
  irq_bits_t                              int_status_d;
  irq_bits_t                              int_enable_d;
  plw_occ_cmd_t                           staging_d;
  plw_ring_cfg_t                          ring_cfg_d;
  plw_clock_ctrl_t                        clock_ctrl_d;

  // Register views
  word_t                                  ctrl_status_rdata;
  logic                                   ctrl_status_hit;
  logic                                   read_only;
  word_t                                  staging0_word;
  word_t                                  staging1_word;
  word_t                                  ring_base_word;
  word_t                                  ring_size_word;
  word_t                                  ring_read_word;
  word_t                                  clock_ctrl_word;
  word_t                                  int_enable_word;

  // Shadow bank
  plw_cfg_t                               shadow;
  logic                                   shadow_hit;
  word_t                                  shadow_rdata;
  logic                                   shadow_write;

  // Commit check
  logic                                   check_start_q;
  logic                                   check_finishing;
  logic                                   check_done;
  plw_cfg_error_e                         check_code;
  logic             [CFG_INDEX_WIDTH-1:0] check_index;
  logic                                   check_wake_changed;

  // Queue
  logic                                   queue_push;
  plw_queue_entry_t                       queue_push_entry;
  logic                                   queue_flush;
  logic                                   queue_full;
  logic             [    LEVEL_WIDTH-1:0] queue_level;
  logic                                   queue_pop;
  logic                                   marker_pop;
  logic                                   command_pop;

  // Access decode
  logic                                   apb_decode;
  logic                                   apb_ready;
  logic                                   transfer_done;
  logic                                   write_done;
  logic                                   decoded_q;
  logic                                   ready_q;
  logic                                   error_q;
  logic             [ APB_DATA_WIDTH-1:0] read_data_q;
  access_t                                access_d;
  access_t                                access_q;
  logic                                   access_error;
  logic                                   mapped;
  logic                                   ring_select;
  logic                                   ring_busy;
  logic                                   queue_full_next;
  logic                                   commit_pending_next;
  logic                                   ctrl_write;
  logic                                   commit_request;
  logic                                   push_request;
  logic                                   register_write;
  logic                                   commit_accept;
  logic                                   commit_check_fail;
  logic                                   commit_refused_pending;
  logic                                   commit_refused_full;
  logic                                   push_accept;
  logic                                   push_overflow;
  logic                                   flush_request;
  logic                                   abort_request;
  logic                                   clear_request;

  // Pack register views
  always_comb begin
    staging0_word                       = '0;
    staging0_word[7:0]                  = staging_q.tag;
    staging0_word[14:8]                 = staging_q.slot;
    staging0_word[17:16]                = staging_q.coreset;
    staging0_word[20]                   = staging_q.wake_occasion;
    staging0_word[21]                   = staging_q.window_last;
    staging0_word[31:24]                = staging_q.window_tag;

    staging1_word                       = '0;
    staging1_word[9:0]                  = staging_q.search_space_mask;
    staging1_word[25:16]                = staging_q.llr_base;
    staging1_word[31:28]                = staging_q.cell_mask;

    ring_base_word                      = '0;
    ring_base_word[AXI_ADDR_BITS-1:6]   = ring_cfg_q.base;

    ring_size_word                      = '0;
    ring_size_word[3:0]                 = ring_cfg_q.size_log2;

    ring_read_word                      = '0;
    ring_read_word[RING_PTR_WIDTH-1:0]  = ring_cfg_q.read_ptr;

    clock_ctrl_word                     = '0;
    clock_ctrl_word[0]                  = clock_ctrl_q.force_clock;
    clock_ctrl_word[15:8]               = clock_ctrl_q.holdoff;

    int_enable_word                     = '0;
    int_enable_word[NUM_INTERRUPTS-1:0] = int_enable_q;
  end

  // Decode control and status addresses
  always_comb begin
    ctrl_status_rdata = '0;
    ctrl_status_hit   = 1'b1;
    read_only         = 1'b0;
    case (paddr)
      REG_ID: begin
        ctrl_status_rdata = BLOCK_ID;
        read_only         = 1'b1;
      end
      REG_CTRL, REG_CMD_PUSH: begin
        ctrl_status_rdata = '0;
      end
      REG_STATUS: begin
        ctrl_status_rdata[0]     = commit_pending_q;
        ctrl_status_rdata[1]     = first_tag_valid_q;
        ctrl_status_rdata[15:8]  = epoch_q;
        ctrl_status_rdata[23:16] = first_tag_q;
        read_only                = 1'b1;
      end
      REG_INT_STATUS: begin
        ctrl_status_rdata[NUM_INTERRUPTS-1:0] = int_status_q;
      end
      REG_INT_ENABLE: begin
        ctrl_status_rdata = int_enable_word;
      end
      REG_CFG_ERROR: begin
        ctrl_status_rdata[4:0]  = cfg_error_code_q;
        ctrl_status_rdata[11:8] = cfg_error_index_q;
        read_only               = 1'b1;
      end
      REG_LLR_RELEASE: begin
        ctrl_status_rdata[7:0]  = release_tag_q;
        ctrl_status_rdata[15:8] = release_count_q;
        read_only               = 1'b1;
      end
      REG_QUEUE_STATUS: begin
        ctrl_status_rdata[LEVEL_WIDTH-1:0] = queue_level;
        read_only                          = 1'b1;
      end
      REG_CMD0: begin
        ctrl_status_rdata = staging0_word;
      end
      REG_CMD1: begin
        ctrl_status_rdata = staging1_word;
      end
      REG_RING_BASE: begin
        ctrl_status_rdata = ring_base_word;
      end
      REG_RING_SIZE: begin
        ctrl_status_rdata = ring_size_word;
      end
      REG_RING_RD_PTR: begin
        ctrl_status_rdata = ring_read_word;
      end
      REG_RING_WR_PTR: begin
        ctrl_status_rdata[RING_PTR_WIDTH-1:0] = ring_wr_ptr_i;
        read_only                             = 1'b1;
      end
      // Read HALTED as cleared while the clear strobe is on its way to the writer, because
      // an access right after the CTRL write decodes in that cycle
      REG_AXI_ERROR: begin
        ctrl_status_rdata[0]     = axi_error_i && !axi_error_clear_q;
        ctrl_status_rdata[31:16] = axi_error_index_i;
        read_only                = 1'b1;
      end
      REG_CLK_CTRL: begin
        ctrl_status_rdata = clock_ctrl_word;
      end
      REG_CNT_OCCASIONS: begin
        ctrl_status_rdata = occasion_count_q;
        read_only         = 1'b1;
      end
      REG_CNT_TRIALS: begin
        ctrl_status_rdata = trial_count_q;
        read_only         = 1'b1;
      end
      REG_CNT_HITS: begin
        ctrl_status_rdata = hit_count_q;
        read_only         = 1'b1;
      end
      REG_CNT_DECISIONS: begin
        ctrl_status_rdata = decision_count_q;
        read_only         = 1'b1;
      end
      default: begin
        ctrl_status_hit = 1'b0;
      end
    endcase
  end

  // Classify the transfer in its setup phase. PADDR, PWRITE, PWDATA and PSTRB hold from
  // setup to the end of the access, so PREADY and PSLVERR come from flops and only PSEL and
  // PENABLE gate them. The queue and the pending commit are taken as they will stand in the
  // access phase, because a pop can happen during setup but a push cannot.
  assign mapped = ctrl_status_hit || shadow_hit;
  assign ring_select = paddr == REG_RING_BASE || paddr == REG_RING_SIZE;
  assign ring_busy = ring_select && !ring_idle_i;
  assign queue_full_next = queue_full && !queue_pop;
  assign commit_pending_next = commit_pending_q && !marker_pop;

  assign ctrl_write = pwrite && paddr == REG_CTRL && pstrb[0];
  assign commit_request = ctrl_write && pwdata[CTRL_COMMIT];
  assign push_request = pwrite && paddr == REG_CMD_PUSH && pstrb[0] && pwdata[0];

  // A commit is refused at once while another is pending or the queue is full,
  // so only a commit whose marker can be placed waits for the check.
  always_comb begin
    access_d                 = '0;
    access_d.write           = pwrite && mapped && !read_only && !ring_busy;
    access_d.push            = push_request && !queue_full_next;
    access_d.overflow        = push_request && queue_full_next;
    access_d.commit          = commit_request && !commit_pending_next && !queue_full_next;
    access_d.refused_pending = commit_request && commit_pending_next;
    access_d.refused_full    = commit_request && !commit_pending_next && queue_full_next;
  end

  assign access_error = !mapped
                     || (pwrite && read_only)
                     || (pwrite && ring_busy)
                     || access_d.overflow
                     || access_d.refused_pending
                     || access_d.refused_full;

  // Decode in the first cycle of every transfer. That is the setup phase, or an access
  // phase whose setup fell in reset, which then takes one wait state.
  assign apb_decode = psel && !decoded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q     <= 1'b0;
      ready_q       <= 1'b0;
      error_q       <= 1'b0;
      check_start_q <= 1'b0;
      access_q      <= '0;
    end else begin
      decoded_q     <= psel && !transfer_done;
      ready_q       <= apb_decode ? !access_d.commit : check_finishing;
      error_q       <= apb_decode && access_error;
      check_start_q <= apb_decode && access_d.commit;
      if (apb_decode) begin
        access_q <= access_d;
      end
    end
  end

  // Sample read data with the decode, so no port-to-port path runs from PADDR
  // through the read multiplexers to PRDATA.
  always_ff @(posedge clk_i) begin
    if (apb_decode) begin
      read_data_q <= ctrl_status_rdata | shadow_rdata;
    end
  end

  // Complete the transfer, after the commit check if one runs
  assign apb_ready = psel && penable && ready_q;
  assign transfer_done = apb_ready;
  assign write_done = transfer_done && pwrite;

  assign register_write = write_done && access_q.write;
  assign shadow_write = register_write && shadow_hit;

  // Commit outcomes, flush first
  assign flush_request = write_done && ctrl_write && pwdata[CTRL_FLUSH];
  assign commit_accept = write_done && access_q.commit && check_code == CFG_ERR_NONE;
  assign commit_check_fail = write_done && access_q.commit && check_code != CFG_ERR_NONE;
  assign commit_refused_pending = write_done && access_q.refused_pending;
  assign commit_refused_full = write_done && access_q.refused_full;
  assign abort_request = write_done && ctrl_write && pwdata[CTRL_ABORT];
  assign clear_request = write_done && ctrl_write && pwdata[CTRL_AXI_ERROR_CLEAR];

  assign push_accept = write_done && access_q.push;
  assign push_overflow = write_done && access_q.overflow;

  // Gate read data with the ready flop alone, high only in the last access cycle
  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = apb_ready;
    apb_rsp_o.pslverr = psel && penable && error_q;
    apb_rsp_o.prdata  = ready_q ? read_data_q : '0;
  end

  // Shadow configuration
  plw_regs_shadow u_shadow (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .write_i (shadow_write),
    .addr_i  (paddr),
    .wdata_i (pwdata),
    .strb_i  (pstrb),
    .hit_o   (shadow_hit),
    .rdata_o (shadow_rdata),
    .shadow_o(shadow)
  );

  // Configuration check
  plw_regs_check #(
    .LIST_MAX (LIST_MAX),
    .DEC_CORES(DEC_CORES)
  ) u_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (check_start_q),
    .shadow_i      (shadow),
    .active_i      (active_q),
    .finishing_o   (check_finishing),
    .done_o        (check_done),
    .code_o        (check_code),
    .index_o       (check_index),
    .wake_changed_o(check_wake_changed)
  );

  // Occasion queue
  always_comb begin
    queue_push_entry = '0;
    if (commit_accept) begin
      queue_push_entry.marker       = 1'b1;
      queue_push_entry.wake_changed = check_wake_changed;
    end else begin
      queue_push_entry.cmd = staging_q;
    end
  end

  assign queue_push  = push_accept || commit_accept;
  assign queue_flush = flush_request;

  plw_regs_queue #(
    .DEPTH(OCC_QUEUE_DEPTH)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (queue_push),
    .push_entry_i(queue_push_entry),
    .flush_i     (queue_flush),
    .valid_o     (queue_valid_o),
    .entry_o     (queue_entry_o),
    .ready_i     (queue_ready_i),
    .full_o      (queue_full),
    .level_o     (queue_level)
  );

  assign queue_pop   = queue_valid_o && queue_ready_i;
  assign marker_pop  = queue_pop && queue_entry_o.marker;
  assign command_pop = queue_pop && !queue_entry_o.marker;

  // Configuration banks and epoch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q  <= 1'b0;
      pending_q         <= '0;
      active_q          <= '0;
      epoch_q           <= '0;
      first_tag_q       <= '0;
      first_tag_valid_q <= 1'b0;
    end else begin
      if (commit_accept) begin
        commit_pending_q <= 1'b1;
        pending_q        <= shadow;
      end

      if (marker_pop) begin
        commit_pending_q  <= 1'b0;
        active_q          <= pending_q;
        epoch_q           <= epoch_q + 1'b1;
        first_tag_valid_q <= 1'b0;
      end

      if (command_pop && !first_tag_valid_q) begin
        first_tag_q       <= queue_entry_o.cmd.tag;
        first_tag_valid_q <= 1'b1;
      end
    end
  end

  // Configuration error report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_error_code_q  <= CFG_ERR_NONE;
      cfg_error_index_q <= '0;
    end else if (commit_accept || commit_check_fail) begin
      cfg_error_code_q  <= check_code;
      cfg_error_index_q <= check_index;
    end else if (commit_refused_pending) begin
      cfg_error_code_q  <= CFG_ERR_PENDING;
      cfg_error_index_q <= '0;
    end
  end

  // Interrupt events, set wins over a clear of the same bit
  always_comb begin
    int_set                     = '0;
    int_set[INT_OCC_DONE]       = occ_done_i;
    int_set[INT_LLR_RELEASE]    = llr_release_valid_i;
    int_set[INT_QUEUE_OVERFLOW] = push_overflow || commit_refused_full;
    int_set[INT_CFG_ERROR]      = commit_check_fail || commit_refused_pending;
    int_set[INT_AXI_ERROR]      = axi_error_i && !axi_error_q;
    int_set[INT_RING_FULL]      = ring_full_event_i;
    int_set[INT_WAKE]           = wake_decision_i;

    int_clear                   = '0;
    if (register_write && paddr == REG_INT_STATUS && pstrb[0]) begin
      int_clear = pwdata[NUM_INTERRUPTS-1:0];
    end

    int_status_d = (int_status_q & ~int_clear) | int_set;
  end

  // Merge written bytes into the addressed register
  always_comb begin
    word_t merged;

    merged       = '0;
    int_enable_d = int_enable_q;
    staging_d    = staging_q;
    ring_cfg_d   = ring_cfg_q;
    clock_ctrl_d = clock_ctrl_q;

    if (register_write) begin
      case (paddr)
        REG_INT_ENABLE: begin
          merged       = (int_enable_word & ~byte_mask) | (pwdata & byte_mask);
          int_enable_d = merged[NUM_INTERRUPTS-1:0];
        end
        REG_CMD0: begin
          merged                  = (staging0_word & ~byte_mask) | (pwdata & byte_mask);
          staging_d.tag           = merged[7:0];
          staging_d.slot          = merged[14:8];
          staging_d.coreset       = merged[17:16];
          staging_d.wake_occasion = merged[20];
          staging_d.window_last   = merged[21];
          staging_d.window_tag    = merged[31:24];
        end
        REG_CMD1: begin
          merged                      = (staging1_word & ~byte_mask) | (pwdata & byte_mask);
          staging_d.search_space_mask = merged[9:0];
          staging_d.llr_base          = merged[25:16];
          staging_d.cell_mask         = merged[31:28];
        end
        REG_RING_BASE: begin
          merged              = (ring_base_word & ~byte_mask) | (pwdata & byte_mask);
          ring_cfg_d.base     = merged[AXI_ADDR_BITS-1:6];
          ring_cfg_d.read_ptr = '0;
        end
        REG_RING_SIZE: begin
          merged               = (ring_size_word & ~byte_mask) | (pwdata & byte_mask);
          ring_cfg_d.size_log2 = merged[3:0];
          ring_cfg_d.read_ptr  = '0;
        end
        REG_RING_RD_PTR: begin
          merged              = (ring_read_word & ~byte_mask) | (pwdata & byte_mask);
          ring_cfg_d.read_ptr = merged[RING_PTR_WIDTH-1:0];
        end
        REG_CLK_CTRL: begin
          merged                   = (clock_ctrl_word & ~byte_mask) | (pwdata & byte_mask);
          clock_ctrl_d.force_clock = merged[0];
          clock_ctrl_d.holdoff     = merged[15:8];
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      axi_error_q  <= 1'b0;
      staging_q    <= '0;
      ring_cfg_q   <= '0;
      clock_ctrl_q <= '0;
      ring_reset_q <= 1'b0;
    end else begin
      int_status_q <= int_status_d;
      int_enable_q <= int_enable_d;
      axi_error_q  <= axi_error_i;
      staging_q    <= staging_d;
      ring_cfg_q   <= ring_cfg_d;
      clock_ctrl_q <= clock_ctrl_d;
      // Hold the writer in ring reset during the access, because it was found idle in the
      // setup phase and must not take a record into the old ring before the write lands.
      ring_reset_q <= apb_decode && access_d.write && ring_select;
    end
  end

  assign irq_o = |(int_status_q & int_enable_q);

  // Abort and error clear pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_q     <= 1'b0;
      abort_tag_q       <= '0;
      axi_error_clear_q <= 1'b0;
    end else begin
      abort_valid_q     <= abort_request;
      axi_error_clear_q <= clear_request;
      if (abort_request) begin
        abort_tag_q <= pwdata[15:8] & byte_mask[15:8];
      end
    end
  end

  // Release and event counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_tag_q    <= '0;
      release_count_q  <= '0;
      occasion_count_q <= '0;
      trial_count_q    <= '0;
      hit_count_q      <= '0;
      decision_count_q <= '0;
    end else begin
      if (llr_release_valid_i) begin
        release_tag_q   <= llr_release_tag_i;
        release_count_q <= release_count_q + 1'b1;
      end
      if (occ_done_i) begin
        occasion_count_q <= occasion_count_q + 1'b1;
      end
      if (trial_done_i) begin
        trial_count_q <= trial_count_q + 1'b1;
      end
      if (trial_hit_i) begin
        hit_count_q <= hit_count_q + 1'b1;
      end
      if (wake_decision_i) begin
        decision_count_q <= decision_count_q + 1'b1;
      end
    end
  end

  // Outputs
  assign cfg_o             = active_q;
  assign epoch_o           = epoch_q;
  assign abort_valid_o     = abort_valid_q;
  assign abort_tag_o       = abort_tag_q;
  assign ring_cfg_o        = ring_cfg_q;
  assign ring_reset_o      = ring_reset_q;
  assign axi_error_clear_o = axi_error_clear_q;
  assign clock_ctrl_o      = clock_ctrl_q;

  // Assertions
  // verible-verilog-format: off
  initial begin
    plw_regs_level_fits :
    assert (OCC_QUEUE_DEPTH >= 2 && LEVEL_WIDTH <= QUEUE_LEVEL_BITS)
    else $fatal(1, "OCC_QUEUE_DEPTH does not fit QUEUE_STATUS.LEVEL");
  end

  plw_regs_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |-> psel && penable);

  plw_regs_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> apb_rsp_o.pready);

  plw_regs_apb_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel && penable && !apb_rsp_o.pready |=> psel && penable
      && $stable(
      pwrite
  ) && $stable(
      paddr
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  plw_regs_decode_in_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel && !penable |-> apb_decode);

  plw_regs_decode_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_decode |=> queue_full == $past(
      queue_full_next
  ) && commit_pending_q == $past(
      commit_pending_next
  ));

  plw_regs_error_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_q |-> ready_q && !access_q.commit);

  plw_regs_ready_last_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> psel && penable);

  plw_regs_check_holds_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_start_q |-> psel && penable && commit_request && !commit_pending_q && !queue_full);

  plw_regs_check_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_start_q |-> ##[1:16] check_done);

  plw_regs_check_done_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_done |-> apb_ready && access_q.commit);

  plw_regs_one_pending_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_accept |-> !commit_pending_q && !marker_pop);

  plw_regs_marker_pop_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_valid_o && queue_entry_o.marker |-> commit_pending_q);

  plw_regs_push_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_accept && commit_accept));

  plw_regs_epoch_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marker_pop |=> epoch_q == $past(
      epoch_q
  ) + 1'b1 && !commit_pending_q);

  plw_regs_active_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !marker_pop |=> active_q == $past(
      active_q
  ) && epoch_q == $past(
      epoch_q
  ));

  plw_regs_active_list_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_o.list_size <= 4'(LIST_MAX));

  plw_regs_active_cores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    marker_pop |=> cfg_o.cores != '0 && 32'(cfg_o.cores) <= DEC_CORES);

  plw_regs_pending_cores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_pending_q |-> pending_q.cores != '0 && 32'(pending_q.cores) <= DEC_CORES);

  plw_regs_pulse_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_valid_o |=> !abort_valid_o);

  plw_regs_ring_write_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    register_write && ring_select |-> ring_reset_o && $past(
      ring_idle_i
  ));

  // Check in reset, so no disable. The first edge is skipped, because a reset that is
  // low from power-up has no falling edge to clear the flops before it.
  plw_regs_quiet_in_reset :
  assert property (@(posedge clk_i) 1'b1 ##1 !rst_ni |->
    !apb_rsp_o.pready && !apb_rsp_o.pslverr && !queue_valid_o && !abort_valid_o
      && !ring_reset_o && !axi_error_clear_o && !irq_o);

  // verible-verilog-format: on

endmodule
