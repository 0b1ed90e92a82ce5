// Single-port RAM wrapper

module plw_ram_1p
  import plw_ram_pkg::*;
#(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                  clk_i,
  input  logic                  enable_i,
  input  logic                  write_enable_i,
  input  logic [ADDR_WIDTH-1:0] addr_i,
  input  logic [     WIDTH-1:0] write_data_i,
  output logic [     WIDTH-1:0] read_data_o
);

  if (!use_macro(DEPTH, WIDTH)) begin : gen_flops

    // One access per cycle, no write mask
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (enable_i) begin
        if (write_enable_i) begin
          mem[addr_i] <= write_data_i;
        end else begin
          read_data_o <= mem[addr_i];
        end
      end
    end

  end else begin : gen_macros

    localparam int unsigned SHAPE = ram_shape(DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = RAM_DEPTH[SHAPE];
    localparam int unsigned MACRO_WIDTH = RAM_WIDTH[SHAPE];
    localparam int unsigned ROW_WIDTH = $clog2(MACRO_DEPTH);
    localparam int unsigned BANKS = tiles(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLUMNS = tiles(WIDTH, MACRO_WIDTH);
    localparam int unsigned BANK_WIDTH = (BANKS > 1) ? ADDR_WIDTH - ROW_WIDTH : 1;
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [ROW_WIDTH-1:0] row;
    logic [BANK_WIDTH-1:0] bank_select;
    logic [BANK_WIDTH-1:0] read_bank_q;
    logic [PADDED_WIDTH-1:0] write_word;
    logic [PADDED_WIDTH-1:0] read_word[BANKS];

    // Split the address into bank and row
    if (BANKS > 1) begin : gen_banked
      assign row         = addr_i[ROW_WIDTH-1:0];
      assign bank_select = addr_i[ADDR_WIDTH-1:ROW_WIDTH];
    end else begin : gen_single
      assign row         = ROW_WIDTH'(addr_i);
      assign bank_select = '0;
    end

    assign write_word = PADDED_WIDTH'(write_data_i);

    // Tile the macros in depth and width
    for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        plw_ram_1p_macro #(
          .SHAPE(SHAPE)
        ) u_tile (
          .clk_i         (clk_i),
          .enable_i      (enable_i && bank_select == BANK_WIDTH'(bank)),
          .write_enable_i(write_enable_i),
          .addr_i        (row),
          .write_data_i  (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .read_data_o   (read_word[bank][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Select the bank that was read
    always_ff @(posedge clk_i) begin
      if (enable_i && !write_enable_i) begin
        read_bank_q <= bank_select;
      end
    end

    always_comb begin
      read_data_o = read_word[0][WIDTH-1:0];
      for (int bank = 1; bank < BANKS; bank++) begin
        if (read_bank_q == BANK_WIDTH'(bank)) begin
          read_data_o = read_word[bank][WIDTH-1:0];
        end
      end
    end

  end

endmodule
