// Shadow configuration registers

module plw_regs_shadow
  import plw_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            write_i,
  input  logic     [  APB_ADDR_WIDTH-1:0] addr_i,
  input  logic     [  APB_DATA_WIDTH-1:0] wdata_i,
  input  logic     [APB_DATA_WIDTH/8-1:0] strb_i,
  output logic                            hit_o,
  output logic     [  APB_DATA_WIDTH-1:0] rdata_o,
  output plw_cfg_t                        shadow_o
);

  localparam int unsigned WORD_BYTES = APB_DATA_WIDTH / 8;

  typedef logic [APB_DATA_WIDTH-1:0] word_t;

  // Register selects
  logic                                             global_sel;
  logic                                             c_rnti_sel;
  logic                                             wake_sel;
  logic     [        NUM_CELLS-1:1]                 cell_sel;
  logic     [     NUM_CORESETS-1:0]                 coreset_cfg_sel;
  logic     [     NUM_CORESETS-1:0]                 coreset_shift_sel;
  logic     [     NUM_CORESETS-1:0]                 coreset_scrambling_sel;
  logic     [NUM_SEARCH_SPACES-1:0]                 search_space_cfg_sel;
  logic     [NUM_SEARCH_SPACES-1:0]                 search_space_counts_sel;
  logic     [NUM_SEARCH_SPACES-1:0]                 search_space_classes_sel;
  logic     [NUM_SEARCH_SPACES-1:0][ NUM_CELLS-1:1] ss_cell_cfg_sel;
  logic     [NUM_SEARCH_SPACES-1:0][ NUM_CELLS-1:1] ss_cell_counts_sel;
  logic     [ NUM_SIZE_CLASSES-1:0]                 class_cfg_sel;
  logic     [ NUM_SIZE_CLASSES-1:0][NUM_FIELDS-1:0] class_field_sel;
  logic     [ NUM_SIZE_CLASSES-1:0]                 class_cif_sel;
  logic     [        NUM_RNTIS-1:0]                 rnti_sel;

  // Register views, reserved bits zero
  word_t                                            global_word;
  word_t                                            c_rnti_word;
  word_t                                            wake_word;
  word_t    [        NUM_CELLS-1:1]                 cell_word;
  word_t    [     NUM_CORESETS-1:0]                 coreset_cfg_word;
  word_t    [     NUM_CORESETS-1:0]                 coreset_shift_word;
  word_t    [     NUM_CORESETS-1:0]                 coreset_scrambling_word;
  word_t    [NUM_SEARCH_SPACES-1:0]                 search_space_cfg_word;
  word_t    [NUM_SEARCH_SPACES-1:0]                 search_space_counts_word;
  word_t    [NUM_SEARCH_SPACES-1:0]                 search_space_classes_word;
  word_t    [NUM_SEARCH_SPACES-1:0][ NUM_CELLS-1:1] ss_cell_cfg_word;
  word_t    [NUM_SEARCH_SPACES-1:0][ NUM_CELLS-1:1] ss_cell_counts_word;
  word_t    [ NUM_SIZE_CLASSES-1:0]                 class_cfg_word;
  word_t    [ NUM_SIZE_CLASSES-1:0][NUM_FIELDS-1:0] class_field_word;
  word_t    [ NUM_SIZE_CLASSES-1:0]                 class_cif_word;
  word_t    [        NUM_RNTIS-1:0]                 rnti_word;

  plw_cfg_t                                         shadow_q;
  plw_cfg_t                                         shadow_d;
  word_t                                            byte_mask;

  // Merge written bytes into a register view
  function automatic word_t merge(word_t old_word, word_t new_word, word_t mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // Expand byte strobes
  always_comb begin
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      byte_mask[8*b+:8] = {8{strb_i[b]}};
    end
  end

  // Decode addresses
  always_comb begin
    logic [APB_ADDR_WIDTH-1:0] base;

    global_sel = addr_i == REG_GLOBAL;
    c_rnti_sel = addr_i == REG_C_RNTI;
    wake_sel   = addr_i == REG_WAKE_CTRL;
    for (int unsigned c = 1; c < NUM_CELLS; c++) begin
      cell_sel[c] = addr_i == REG_CELL_BASE + 12'(CELL_STRIDE * c);
    end
    for (int unsigned p = 0; p < NUM_CORESETS; p++) begin
      base                      = REG_CORESET_BASE + 12'(CORESET_STRIDE * p);
      coreset_cfg_sel[p]        = addr_i == base;
      coreset_shift_sel[p]      = addr_i == base + 12'd4;
      coreset_scrambling_sel[p] = addr_i == base + 12'd8;
    end
    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      base                        = REG_SEARCH_SPACE_BASE + 12'(SEARCH_SPACE_STRIDE * s);
      search_space_cfg_sel[s]     = addr_i == base;
      search_space_counts_sel[s]  = addr_i == base + 12'd4;
      search_space_classes_sel[s] = addr_i == base + 12'd8;
      for (int unsigned c = 1; c < NUM_CELLS; c++) begin
        base = REG_SS_CELL_BASE + 12'(SS_CELL_SET_STRIDE * s + SS_CELL_STRIDE * c);
        ss_cell_cfg_sel[s][c] = addr_i == base;
        ss_cell_counts_sel[s][c] = addr_i == base + 12'd4;
      end
    end
    for (int unsigned c = 0; c < NUM_SIZE_CLASSES; c++) begin
      base             = REG_CLASS_BASE + 12'(CLASS_STRIDE * c);
      class_cfg_sel[c] = addr_i == base;
      for (int unsigned f = 0; f < NUM_FIELDS; f++) begin
        class_field_sel[c][f] = addr_i == base + 12'(4 + 4 * f);
      end
      class_cif_sel[c] = addr_i == base + 12'h14;
    end
    for (int unsigned r = 0; r < NUM_RNTIS; r++) begin
      rnti_sel[r] = addr_i == REG_RNTI_BASE + 12'(RNTI_STRIDE * r);
    end
  end

  assign hit_o = global_sel
               | c_rnti_sel
               | wake_sel
               | (|cell_sel)
               | (|coreset_cfg_sel)
               | (|coreset_shift_sel)
               | (|coreset_scrambling_sel)
               | (|search_space_cfg_sel)
               | (|search_space_counts_sel)
               | (|search_space_classes_sel)
               | (|ss_cell_cfg_sel)
               | (|ss_cell_counts_sel)
               | (|class_cfg_sel)
               | (|class_field_sel)
               | (|class_cif_sel)
               | (|rnti_sel);

  // Pack register views
  always_comb begin
    global_word        = '0;
    global_word[1:0]   = shadow_q.numerology;
    global_word[7:4]   = shadow_q.list_size;
    global_word[25:16] = shadow_q.cell_id;
    global_word[29:28] = shadow_q.cores;

    c_rnti_word        = '0;
    c_rnti_word[15:0]  = shadow_q.c_rnti;

    wake_word          = '0;
    wake_word[0]       = shadow_q.wake.enable;
    wake_word[7:4]     = shadow_q.wake.budget;
    wake_word[8]       = shadow_q.wake.default_wake;

    for (int unsigned c = 1; c < NUM_CELLS; c++) begin
      cell_word[c]      = '0;
      cell_word[c][2:0] = shadow_q.sched_cell[c].n_ci;
      cell_word[c][31]  = shadow_q.sched_cell[c].configured;
    end

    for (int unsigned p = 0; p < NUM_CORESETS; p++) begin
      coreset_cfg_word[p]              = '0;
      coreset_cfg_word[p][5:0]         = shadow_q.coreset[p].num_groups;
      coreset_cfg_word[p][9:8]         = shadow_q.coreset[p].duration;
      coreset_cfg_word[p][12]          = shadow_q.coreset[p].interleaved;
      coreset_cfg_word[p][18:16]       = shadow_q.coreset[p].bundle_size;
      coreset_cfg_word[p][22:20]       = shadow_q.coreset[p].interleaver_size;
      coreset_cfg_word[p][31]          = shadow_q.coreset[p].enable;

      coreset_shift_word[p]            = '0;
      coreset_shift_word[p][8:0]       = shadow_q.coreset[p].shift_index;

      coreset_scrambling_word[p]       = '0;
      coreset_scrambling_word[p][15:0] = shadow_q.coreset[p].scrambling_id;
      coreset_scrambling_word[p][31]   = shadow_q.coreset[p].scrambling_id_valid;
    end

    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      search_space_cfg_word[s]        = '0;
      search_space_cfg_word[s][1:0]   = shadow_q.search_space[s].coreset;
      search_space_cfg_word[s][4]     = shadow_q.search_space[s].common;
      search_space_cfg_word[s][5]     = shadow_q.search_space[s].wake_up;
      search_space_cfg_word[s][23:16] = shadow_q.search_space[s].rnti_mask;
      search_space_cfg_word[s][31]    = shadow_q.search_space[s].enable;

      search_space_counts_word[s]     = '0;
      for (int unsigned j = 0; j < NUM_LEVELS; j++) begin
        search_space_counts_word[s][4*j+:4] = shadow_q.search_space[s].num_candidates[j];
      end

      search_space_classes_word[s] = '0;
      search_space_classes_word[s][NUM_SIZE_CLASSES-1:0] = shadow_q.search_space[s].class_mask;

      for (int unsigned c = 1; c < NUM_CELLS; c++) begin
        ss_cell_cfg_word[s][c] = '0;
        ss_cell_cfg_word[s][c][NUM_SIZE_CLASSES-1:0] = shadow_q.ss_cell[s][c].class_mask;
        ss_cell_cfg_word[s][c][31] = shadow_q.ss_cell[s][c].configured;
        ss_cell_counts_word[s][c] = '0;
        for (int unsigned j = 0; j < NUM_LEVELS; j++) begin
          ss_cell_counts_word[s][c][4*j+:4] = shadow_q.ss_cell[s][c].num_candidates[j];
        end
      end
    end

    for (int unsigned c = 0; c < NUM_SIZE_CLASSES; c++) begin
      class_cfg_word[c]        = '0;
      class_cfg_word[c][7:0]   = shadow_q.size_class[c].payload_size;
      class_cfg_word[c][15:8]  = shadow_q.size_class[c].rnti_mask;
      class_cfg_word[c][23:16] = shadow_q.size_class[c].wake_position;
      class_cfg_word[c][26:24] = shadow_q.size_class[c].dormancy_bits;
      for (int unsigned f = 0; f < NUM_FIELDS; f++) begin
        class_field_word[c][f]       = '0;
        class_field_word[c][f][7:0]  = shadow_q.size_class[c].fields[f].offset;
        class_field_word[c][f][13:8] = shadow_q.size_class[c].fields[f].width;
      end
      class_cif_word[c]      = '0;
      class_cif_word[c][7:0] = shadow_q.size_class[c].cif_position;
      class_cif_word[c][31]  = shadow_q.size_class[c].cif_valid;
    end

    for (int unsigned r = 0; r < NUM_RNTIS; r++) begin
      rnti_word[r]       = '0;
      rnti_word[r][15:0] = shadow_q.rnti[r].value;
      rnti_word[r][16]   = shadow_q.rnti[r].enable;
      rnti_word[r][17]   = shadow_q.rnti[r].ps_rnti;
    end
  end

  // Select read data
  always_comb begin
    rdata_o = ({APB_DATA_WIDTH{global_sel}} & global_word)
            | ({APB_DATA_WIDTH{c_rnti_sel}} & c_rnti_word)
            | ({APB_DATA_WIDTH{wake_sel}} & wake_word);
    for (int unsigned c = 1; c < NUM_CELLS; c++) begin
      rdata_o |= {APB_DATA_WIDTH{cell_sel[c]}} & cell_word[c];
    end
    for (int unsigned p = 0; p < NUM_CORESETS; p++) begin
      rdata_o |= {APB_DATA_WIDTH{coreset_cfg_sel[p]}} & coreset_cfg_word[p];
      rdata_o |= {APB_DATA_WIDTH{coreset_shift_sel[p]}} & coreset_shift_word[p];
      rdata_o |= {APB_DATA_WIDTH{coreset_scrambling_sel[p]}} & coreset_scrambling_word[p];
    end
    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      rdata_o |= {APB_DATA_WIDTH{search_space_cfg_sel[s]}} & search_space_cfg_word[s];
      rdata_o |= {APB_DATA_WIDTH{search_space_counts_sel[s]}} & search_space_counts_word[s];
      rdata_o |= {APB_DATA_WIDTH{search_space_classes_sel[s]}} & search_space_classes_word[s];
      for (int unsigned c = 1; c < NUM_CELLS; c++) begin
        rdata_o |= {APB_DATA_WIDTH{ss_cell_cfg_sel[s][c]}} & ss_cell_cfg_word[s][c];
        rdata_o |= {APB_DATA_WIDTH{ss_cell_counts_sel[s][c]}} & ss_cell_counts_word[s][c];
      end
    end
    for (int unsigned c = 0; c < NUM_SIZE_CLASSES; c++) begin
      rdata_o |= {APB_DATA_WIDTH{class_cfg_sel[c]}} & class_cfg_word[c];
      for (int unsigned f = 0; f < NUM_FIELDS; f++) begin
        rdata_o |= {APB_DATA_WIDTH{class_field_sel[c][f]}} & class_field_word[c][f];
      end
      rdata_o |= {APB_DATA_WIDTH{class_cif_sel[c]}} & class_cif_word[c];
    end
    for (int unsigned r = 0; r < NUM_RNTIS; r++) begin
      rdata_o |= {APB_DATA_WIDTH{rnti_sel[r]}} & rnti_word[r];
    end
  end

  // Apply a write to the selected register
  always_comb begin
    word_t merged;

    merged   = '0;
    shadow_d = shadow_q;

    if (write_i && global_sel) begin
      merged              = merge(global_word, wdata_i, byte_mask);
      shadow_d.numerology = merged[1:0];
      shadow_d.list_size  = merged[7:4];
      shadow_d.cell_id    = merged[25:16];
      shadow_d.cores      = merged[29:28];
    end

    if (write_i && c_rnti_sel) begin
      merged          = merge(c_rnti_word, wdata_i, byte_mask);
      shadow_d.c_rnti = merged[15:0];
    end

    if (write_i && wake_sel) begin
      merged                     = merge(wake_word, wdata_i, byte_mask);
      shadow_d.wake.enable       = merged[0];
      shadow_d.wake.budget       = merged[7:4];
      shadow_d.wake.default_wake = merged[8];
    end

    for (int unsigned c = 1; c < NUM_CELLS; c++) begin
      if (write_i && cell_sel[c]) begin
        merged                            = merge(cell_word[c], wdata_i, byte_mask);
        shadow_d.sched_cell[c].n_ci       = merged[2:0];
        shadow_d.sched_cell[c].configured = merged[31];
      end
    end

    for (int unsigned p = 0; p < NUM_CORESETS; p++) begin
      if (write_i && coreset_cfg_sel[p]) begin
        merged                               = merge(coreset_cfg_word[p], wdata_i, byte_mask);
        shadow_d.coreset[p].num_groups       = merged[5:0];
        shadow_d.coreset[p].duration         = merged[9:8];
        shadow_d.coreset[p].interleaved      = merged[12];
        shadow_d.coreset[p].bundle_size      = merged[18:16];
        shadow_d.coreset[p].interleaver_size = merged[22:20];
        shadow_d.coreset[p].enable           = merged[31];
      end
      if (write_i && coreset_shift_sel[p]) begin
        merged                          = merge(coreset_shift_word[p], wdata_i, byte_mask);
        shadow_d.coreset[p].shift_index = merged[8:0];
      end
      if (write_i && coreset_scrambling_sel[p]) begin
        merged = merge(coreset_scrambling_word[p], wdata_i, byte_mask);
        shadow_d.coreset[p].scrambling_id = merged[15:0];
        shadow_d.coreset[p].scrambling_id_valid = merged[31];
      end
    end

    for (int unsigned s = 0; s < NUM_SEARCH_SPACES; s++) begin
      if (write_i && search_space_cfg_sel[s]) begin
        merged                             = merge(search_space_cfg_word[s], wdata_i, byte_mask);
        shadow_d.search_space[s].coreset   = merged[1:0];
        shadow_d.search_space[s].common    = merged[4];
        shadow_d.search_space[s].wake_up   = merged[5];
        shadow_d.search_space[s].rnti_mask = merged[23:16];
        shadow_d.search_space[s].enable    = merged[31];
      end
      if (write_i && search_space_counts_sel[s]) begin
        merged = merge(search_space_counts_word[s], wdata_i, byte_mask);
        for (int unsigned j = 0; j < NUM_LEVELS; j++) begin
          shadow_d.search_space[s].num_candidates[j] = merged[4*j+:4];
        end
      end
      if (write_i && search_space_classes_sel[s]) begin
        merged = merge(search_space_classes_word[s], wdata_i, byte_mask);
        shadow_d.search_space[s].class_mask = merged[NUM_SIZE_CLASSES-1:0];
      end
      for (int unsigned c = 1; c < NUM_CELLS; c++) begin
        if (write_i && ss_cell_cfg_sel[s][c]) begin
          merged = merge(ss_cell_cfg_word[s][c], wdata_i, byte_mask);
          shadow_d.ss_cell[s][c].class_mask = merged[NUM_SIZE_CLASSES-1:0];
          shadow_d.ss_cell[s][c].configured = merged[31];
        end
        if (write_i && ss_cell_counts_sel[s][c]) begin
          merged = merge(ss_cell_counts_word[s][c], wdata_i, byte_mask);
          for (int unsigned j = 0; j < NUM_LEVELS; j++) begin
            shadow_d.ss_cell[s][c].num_candidates[j] = merged[4*j+:4];
          end
        end
      end
    end

    for (int unsigned c = 0; c < NUM_SIZE_CLASSES; c++) begin
      if (write_i && class_cfg_sel[c]) begin
        merged                               = merge(class_cfg_word[c], wdata_i, byte_mask);
        shadow_d.size_class[c].payload_size  = merged[7:0];
        shadow_d.size_class[c].rnti_mask     = merged[15:8];
        shadow_d.size_class[c].wake_position = merged[23:16];
        shadow_d.size_class[c].dormancy_bits = merged[26:24];
      end
      for (int unsigned f = 0; f < NUM_FIELDS; f++) begin
        if (write_i && class_field_sel[c][f]) begin
          merged = merge(class_field_word[c][f], wdata_i, byte_mask);
          shadow_d.size_class[c].fields[f].offset = merged[7:0];
          shadow_d.size_class[c].fields[f].width = merged[13:8];
        end
      end
      if (write_i && class_cif_sel[c]) begin
        merged = merge(class_cif_word[c], wdata_i, byte_mask);
        shadow_d.size_class[c].cif_position = merged[7:0];
        shadow_d.size_class[c].cif_valid = merged[31];
      end
    end

    for (int unsigned r = 0; r < NUM_RNTIS; r++) begin
      if (write_i && rnti_sel[r]) begin
        merged                   = merge(rnti_word[r], wdata_i, byte_mask);
        shadow_d.rnti[r].value   = merged[15:0];
        shadow_d.rnti[r].enable  = merged[16];
        shadow_d.rnti[r].ps_rnti = merged[17];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else begin
      shadow_q <= shadow_d;
    end
  end

  assign shadow_o = shadow_q;

  // Assertions
  // verible-verilog-format: off
  plw_regs_shadow_one_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        global_sel,
        c_rnti_sel,
        wake_sel,
        cell_sel,
        coreset_cfg_sel,
        coreset_shift_sel,
        coreset_scrambling_sel,
        search_space_cfg_sel,
        search_space_counts_sel,
        search_space_classes_sel,
        ss_cell_cfg_sel,
        ss_cell_counts_sel,
        class_cfg_sel,
        class_field_sel,
        class_cif_sel,
        rnti_sel
      }
  ));

  // Check that a byte with its strobe low keeps its value, seen where the address stays
  for (genvar b = 0; b < WORD_BYTES; b++) begin : g_strobe_check
    plw_regs_shadow_byte_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_i && !strb_i[b] ##1 $stable(
        addr_i
    ) |-> $stable(
        rdata_o[8*b+:8]
    ));
  end

  plw_regs_shadow_cell_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(write_i && (|cell_sel)) |=> shadow_q.sched_cell == $past(
      shadow_q.sched_cell
  ));

  plw_regs_shadow_ss_cell_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(write_i && ((|ss_cell_cfg_sel) || (|ss_cell_counts_sel))) |=> shadow_q.ss_cell == $past(
      shadow_q.ss_cell
  ));

  plw_regs_shadow_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_i |=> shadow_q == $past(shadow_q));

  // verible-verilog-format: on

endmodule
