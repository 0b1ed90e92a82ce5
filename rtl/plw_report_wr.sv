// Report writer and decoder clock-gate control

module plw_report_wr
  import plw_pkg::*;
#(
    parameter type axi_req_t = plw_axi_req_t,
    parameter type axi_rsp_t = plw_axi_rsp_t,
    parameter logic [AXI_ID_BITS-1:0] AXI_ID = '0,
    parameter int unsigned AXI_MAX_OUTSTANDING = 4,
    parameter int unsigned DEC_CORES = DEC_CORES_MAX
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            rec_valid_i,
  input  plw_record_t                     rec_i,
  output logic                            rec_ready_o,
  output axi_req_t                        axi_req_o,
  input  axi_rsp_t                        axi_rsp_i,
  input  plw_ring_cfg_t                   ring_cfg_i,
  input  logic                            ring_reset_i,
  input  logic                            axi_error_clear_i,
  output ring_ptr_t                       ring_wr_ptr_o,
  output logic                            ring_idle_o,
  output logic                            ring_full_event_o,
  output logic                            axi_error_o,
  output ring_ptr_t                       axi_error_index_o,
  output logic                            occ_done_o,
  input  plw_clock_ctrl_t                 clock_ctrl_i,
  input  logic            [DEC_CORES-1:0] dec_busy_i,
  input  logic            [DEC_CORES-1:0] ctx_held_i,
  input  logic                            dec_abort_i,
  output logic            [DEC_CORES-1:0] dec_clk_en_o
);

  localparam int unsigned SLOTS = AXI_MAX_OUTSTANDING;
  localparam int unsigned SLOT_BITS = $clog2(SLOTS);
  localparam int unsigned BEAT_BITS = $clog2(RECORD_BEATS);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_ISSUED,
    ENTRY_OKAY,
    ENTRY_FAILED
  } entry_state_e;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_BURST,
    ISSUE_REPLAY
  } issue_state_e;

  // In-flight records, indexed by ring pointer modulo SLOTS
  plw_record_t [SLOTS-1:0] entry_record_q;
  entry_state_e [SLOTS-1:0] entry_state_q;
  logic [SLOTS-1:0] entry_summary_q;

  ring_ptr_t retire_ptr_q;
  ring_ptr_t alloc_ptr_q;
  ring_ptr_t burst_ptr_q;
  ring_ptr_t replay_ptr_q;
  issue_state_e issue_state_q;
  logic replay_active_q;
  logic replay_needed_q;
  logic aw_done_q;
  logic w_done_q;
  logic [BEAT_BITS-1:0] beat_q;
  logic halted_q;
  ring_ptr_t error_index_q;
  logic waiting_full_q;
  logic ring_full_event_q;

  // Response order queue: bursts answer in issue order
  ring_ptr_t [SLOTS-1:0] resp_ptr_q;
  logic [SLOT_BITS-1:0] resp_head_q;
  logic [SLOT_BITS-1:0] resp_tail_q;
  logic [SLOT_BITS:0] resp_count_q;

  ring_ptr_t ring_mask;
  ring_ptr_t slots_used;
  ring_ptr_t entries_used;
  logic reset_done_q;
  logic ring_full_q;
  logic entries_full;
  logic accept;
  logic [SLOT_BITS-1:0] alloc_slot;
  logic [SLOT_BITS-1:0] burst_slot;
  logic [SLOT_BITS-1:0] retire_slot;
  logic [SLOT_BITS-1:0] replay_slot;
  logic [SLOT_BITS-1:0] resp_slot;
  logic aw_fire;
  logic w_fire;
  logic last_beat;
  logic w_last_fire;
  logic burst_done;
  logic b_fire;
  logic b_error;
  logic retire;
  logic replay_start;
  logic replay_hit;
  logic replay_end;
  ring_ptr_t next_ptr;
  ring_ptr_t slot_index;
  logic [AXI_ADDR_BITS-1:0] burst_addr;
  logic [AXI_ADDR_BITS-1:0] aw_addr_q;

  // Ring occupancy
  assign ring_mask = ring_ptr_t'((32'd1 << ring_cfg_i.size_log2) - 32'd1);
  assign slots_used = alloc_ptr_q - ring_cfg_i.read_ptr;
  assign entries_used = alloc_ptr_q - retire_ptr_q;
  assign entries_full = entries_used >= ring_ptr_t'(SLOTS);

  // Register the full flag with the allocation of this cycle counted, so the software read
  // pointer does not reach rec_ready_o in the same cycle. A read pointer that moves on frees
  // its slot one cycle later, and the ring size changes only together with a ring reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_full_q <= 1'b0;
    end else if (ring_reset_i) begin
      ring_full_q <= 1'b0;
    end else if (accept) begin
      ring_full_q <= slots_used >= ring_mask;
    end else begin
      ring_full_q <= slots_used > ring_mask;
    end
  end

  // Rise one edge after reset release, so the record ready needs no reset net in logic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  // Accept a record into a free entry
  assign rec_ready_o = reset_done_q && !ring_full_q && !entries_full && !halted_q &&
      !replay_needed_q && (issue_state_q == ISSUE_IDLE) && !ring_reset_i;
  assign accept = rec_valid_i && rec_ready_o;
  assign alloc_slot = alloc_ptr_q[SLOT_BITS-1:0];
  assign burst_slot = burst_ptr_q[SLOT_BITS-1:0];
  assign retire_slot = retire_ptr_q[SLOT_BITS-1:0];
  assign replay_slot = replay_ptr_q[SLOT_BITS-1:0];
  assign resp_slot = resp_ptr_q[resp_head_q][SLOT_BITS-1:0];

  // Burst handshakes
  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign last_beat = beat_q == BEAT_BITS'(RECORD_BEATS - 1);
  assign w_last_fire = w_fire && last_beat;
  assign burst_done = (w_done_q || w_last_fire) && (aw_done_q || aw_fire);
  assign b_fire = axi_rsp_i.b_valid && axi_req_o.b_ready;
  assign b_error = axi_rsp_i.b.resp != RESP_OKAY;
  assign retire = (entries_used != '0) && (entry_state_q[retire_slot] == ENTRY_OKAY);

  // Replay scan after an error clear
  assign replay_start = (issue_state_q == ISSUE_IDLE) && replay_needed_q && !halted_q;
  assign replay_end = replay_ptr_q == alloc_ptr_q;
  assign replay_hit = (issue_state_q == ISSUE_REPLAY) && !halted_q && !replay_end &&
      (entry_state_q[replay_slot] == ENTRY_FAILED);

  // Slot address of the next burst, registered at its start
  assign next_ptr = (issue_state_q == ISSUE_REPLAY) ? replay_ptr_q : alloc_ptr_q;
  assign slot_index = next_ptr & ring_mask;
  assign burst_addr = {ring_cfg_i.base, 6'd0} +
      {{(AXI_ADDR_BITS - RING_PTR_WIDTH - 6) {1'b0}}, slot_index, 6'd0};

  always_ff @(posedge clk_i) begin
    if ((issue_state_q == ISSUE_IDLE && accept) || replay_hit) begin
      aw_addr_q <= burst_addr;
    end
  end

  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw_valid = (issue_state_q == ISSUE_BURST) && !aw_done_q;
    axi_req_o.aw.id = AXI_ID;
    axi_req_o.aw.addr = aw_addr_q;
    axi_req_o.aw.len = 8'(RECORD_BEATS - 1);
    axi_req_o.aw.size = SIZE_8_BYTES;
    axi_req_o.aw.burst = BURST_INCR;
    axi_req_o.w_valid = (issue_state_q == ISSUE_BURST) && !w_done_q;
    axi_req_o.w.data = entry_record_q[burst_slot][beat_q];
    axi_req_o.w.strb = '1;
    axi_req_o.w.last = last_beat;
    axi_req_o.b_ready = resp_count_q != '0;
  end

  // Issue state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_state_q <= ISSUE_IDLE;
      burst_ptr_q <= '0;
      replay_ptr_q <= '0;
      replay_active_q <= 1'b0;
      aw_done_q <= 1'b0;
      w_done_q <= 1'b0;
      beat_q <= '0;
    end else if (ring_reset_i) begin
      issue_state_q <= ISSUE_IDLE;
      burst_ptr_q <= '0;
      replay_ptr_q <= '0;
      replay_active_q <= 1'b0;
      aw_done_q <= 1'b0;
      w_done_q <= 1'b0;
      beat_q <= '0;
    end else begin
      case (issue_state_q)
        ISSUE_IDLE: begin
          if (replay_start) begin
            replay_ptr_q <= retire_ptr_q;
            replay_active_q <= 1'b1;
            issue_state_q <= ISSUE_REPLAY;
          end else if (accept) begin
            burst_ptr_q   <= alloc_ptr_q;
            issue_state_q <= ISSUE_BURST;
          end
        end
        ISSUE_REPLAY: begin
          if (halted_q || replay_end) begin
            replay_active_q <= 1'b0;
            issue_state_q   <= ISSUE_IDLE;
          end else if (replay_hit) begin
            burst_ptr_q   <= replay_ptr_q;
            replay_ptr_q  <= replay_ptr_q + 1'b1;
            issue_state_q <= ISSUE_BURST;
          end else begin
            replay_ptr_q <= replay_ptr_q + 1'b1;
          end
        end
        ISSUE_BURST: begin
          if (aw_fire) begin
            aw_done_q <= 1'b1;
          end
          if (w_fire) begin
            beat_q <= beat_q + 1'b1;
          end
          if (w_last_fire) begin
            w_done_q <= 1'b1;
          end
          if (burst_done) begin
            aw_done_q <= 1'b0;
            w_done_q <= 1'b0;
            beat_q <= '0;
            issue_state_q <= replay_active_q ? ISSUE_REPLAY : ISSUE_IDLE;
          end
        end
        default: issue_state_q <= ISSUE_IDLE;
      endcase
    end
  end

  // Entries and pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_state_q <= '{default: ENTRY_FREE};
      entry_summary_q <= '0;
      alloc_ptr_q <= '0;
      retire_ptr_q <= '0;
    end else if (ring_reset_i) begin
      entry_state_q <= '{default: ENTRY_FREE};
      entry_summary_q <= '0;
      alloc_ptr_q <= '0;
      retire_ptr_q <= '0;
    end else begin
      if (accept) begin
        entry_state_q[alloc_slot] <= ENTRY_ISSUED;
        entry_summary_q[alloc_slot] <= rec_i[0][7:0] == REC_SUMMARY;
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (replay_hit) begin
        entry_state_q[replay_slot] <= ENTRY_ISSUED;
      end
      if (b_fire) begin
        entry_state_q[resp_slot] <= b_error ? ENTRY_FAILED : ENTRY_OKAY;
      end
      if (retire) begin
        entry_state_q[retire_slot] <= ENTRY_FREE;
        retire_ptr_q <= retire_ptr_q + 1'b1;
      end
    end
  end

  // Record storage, written once per accepted record
  always_ff @(posedge clk_i) begin
    if (accept) begin
      entry_record_q[alloc_slot] <= rec_i;
    end
  end

  // Response order queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_ptr_q   <= '0;
      resp_head_q  <= '0;
      resp_tail_q  <= '0;
      resp_count_q <= '0;
    end else if (ring_reset_i) begin
      resp_head_q  <= '0;
      resp_tail_q  <= '0;
      resp_count_q <= '0;
    end else begin
      if (aw_fire) begin
        resp_ptr_q[resp_tail_q] <= burst_ptr_q;
        resp_tail_q <= resp_tail_q + 1'b1;
      end
      if (b_fire) begin
        resp_head_q <= resp_head_q + 1'b1;
      end
      resp_count_q <= resp_count_q + (SLOT_BITS + 1)'(aw_fire) - (SLOT_BITS + 1)'(b_fire);
    end
  end

  // Error halt and replay request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
      replay_needed_q <= 1'b0;
      error_index_q <= '0;
    end else if (ring_reset_i) begin
      halted_q <= 1'b0;
      replay_needed_q <= 1'b0;
    end else begin
      if (b_fire && b_error) begin
        replay_needed_q <= 1'b1;
      end else if (replay_start) begin
        replay_needed_q <= 1'b0;
      end
      if (b_fire && b_error && !halted_q) begin
        halted_q <= 1'b1;
        error_index_q <= resp_ptr_q[resp_head_q];
      end else if (axi_error_clear_i) begin
        halted_q <= 1'b0;
      end
    end
  end

  // Ring full event, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_full_q <= 1'b0;
      ring_full_event_q <= 1'b0;
    end else begin
      waiting_full_q <= rec_valid_i && ring_full_q;
      ring_full_event_q <= rec_valid_i && ring_full_q && !waiting_full_q;
    end
  end

  assign ring_full_event_o = ring_full_event_q;
  assign ring_wr_ptr_o = retire_ptr_q;
  assign ring_idle_o = !rec_valid_i && (entries_used == '0) && !halted_q && !replay_needed_q &&
      (issue_state_q == ISSUE_IDLE);
  assign axi_error_o = halted_q;
  assign axi_error_index_o = error_index_q;
  assign occ_done_o = retire && entry_summary_q[retire_slot];

  // Decoder clock enables, each core with its own hold-off
  logic [DEC_CORES-1:0][7:0] holdoff_q;
  logic [DEC_CORES-1:0] clock_needed;

  for (genvar core = 0; core < DEC_CORES; core++) begin : g_core_clock
    assign clock_needed[core] = dec_busy_i[core] || ctx_held_i[core] || dec_abort_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        holdoff_q[core] <= '0;
      end else if (clock_needed[core]) begin
        holdoff_q[core] <= clock_ctrl_i.holdoff;
      end else if (holdoff_q[core] != '0) begin
        holdoff_q[core] <= holdoff_q[core] - 1'b1;
      end
    end

    assign dec_clk_en_o[core] = clock_ctrl_i.force_clock || clock_needed[core] ||
        (holdoff_q[core] != '0);
  end

  // Assertions
  initial begin
    assert ((SLOTS & (SLOTS - 1)) == 0 && SLOTS >= 2)
    else $fatal(1, "AXI_MAX_OUTSTANDING must be a power of two");
    assert (DEC_CORES >= 1 && DEC_CORES <= DEC_CORES_MAX)
    else $fatal(1, "DEC_CORES must be 1 or 2");
  end

  plw_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> $stable(
      axi_req_o.aw
  ) && axi_req_o.aw_valid);

  plw_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && !axi_rsp_i.w_ready |=> $stable(
      axi_req_o.w
  ) && axi_req_o.w_valid);

  plw_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.b_valid |-> resp_count_q != '0);

  plw_b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> axi_rsp_i.b.id == AXI_ID);

  plw_entries_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_used <= ring_ptr_t'(SLOTS));

  plw_ring_not_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> slots_used <= ring_mask);

  plw_no_issue_while_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_q |-> !accept);

  plw_resp_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_count_q <= (SLOT_BITS + 1)'(SLOTS));

  // Keep the write pointer at or behind the oldest burst still waiting for its response
  plw_wr_ptr_behind_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_count_q != '0 |-> ring_ptr_t'(resp_ptr_q[resp_head_q] - ring_wr_ptr_o) <
      ring_ptr_t'(SLOTS));

  // Keep the write pointer at or behind the failed slot until the error is cleared
  plw_wr_ptr_behind_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_error_o |-> ring_ptr_t'(axi_error_index_o - ring_wr_ptr_o) < ring_ptr_t'(SLOTS));

  // Idle in reset, past the power-up edge
  plw_report_wr_idle_in_reset :
  assert property (@(posedge clk_i)
      ##1 !rst_ni |-> !rec_ready_o && !axi_req_o.aw_valid && !axi_req_o.w_valid
      && !axi_req_o.b_ready && !ring_full_event_o && !occ_done_o && dec_clk_en_o == '0);

endmodule
