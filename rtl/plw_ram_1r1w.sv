// Two-port RAM wrapper, one read and one write port

module plw_ram_1r1w
  import plw_ram_pkg::*;
#(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                  clk_i,
  input  logic                  write_enable_i,
  input  logic [ADDR_WIDTH-1:0] write_addr_i,
  input  logic [     WIDTH-1:0] write_data_i,
  input  logic                  read_enable_i,
  input  logic [ADDR_WIDTH-1:0] read_addr_i,
  output logic [     WIDTH-1:0] read_data_o
);

  if (!use_macro(DEPTH, WIDTH)) begin : gen_flops

    // Registered read, a read of the word written in the same cycle returns the old word
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (write_enable_i) begin
        mem[write_addr_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        read_data_o <= mem[read_addr_i];
      end
    end

  end else begin : gen_macros

    localparam int unsigned SHAPE = regfile_shape(DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = REGFILE_DEPTH[SHAPE];
    localparam int unsigned MACRO_WIDTH = REGFILE_WIDTH[SHAPE];
    localparam int unsigned ROW_WIDTH = $clog2(MACRO_DEPTH);
    localparam int unsigned BANKS = tiles(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLUMNS = tiles(WIDTH, MACRO_WIDTH);
    localparam int unsigned BANK_WIDTH = (BANKS > 1) ? ADDR_WIDTH - ROW_WIDTH : 1;
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [ROW_WIDTH-1:0] write_row;
    logic [ROW_WIDTH-1:0] read_row;
    logic [BANK_WIDTH-1:0] write_bank;
    logic [BANK_WIDTH-1:0] read_bank;
    logic [BANK_WIDTH-1:0] read_bank_q;
    logic [PADDED_WIDTH-1:0] write_word;
    logic [PADDED_WIDTH-1:0] read_word[BANKS];

    // Split the address into bank and row
    if (BANKS > 1) begin : gen_banked
      assign write_row  = write_addr_i[ROW_WIDTH-1:0];
      assign read_row   = read_addr_i[ROW_WIDTH-1:0];
      assign write_bank = write_addr_i[ADDR_WIDTH-1:ROW_WIDTH];
      assign read_bank  = read_addr_i[ADDR_WIDTH-1:ROW_WIDTH];
    end else begin : gen_single
      assign write_row  = ROW_WIDTH'(write_addr_i);
      assign read_row   = ROW_WIDTH'(read_addr_i);
      assign write_bank = '0;
      assign read_bank  = '0;
    end

    assign write_word = PADDED_WIDTH'(write_data_i);

    // Tile the macros in depth and width
    for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        plw_ram_1r1w_macro #(
          .SHAPE(SHAPE)
        ) u_tile (
          .clk_i         (clk_i),
          .write_enable_i(write_enable_i && write_bank == BANK_WIDTH'(bank)),
          .write_addr_i  (write_row),
          .write_data_i  (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .read_enable_i (read_enable_i && read_bank == BANK_WIDTH'(bank)),
          .read_addr_i   (read_row),
          .read_data_o   (read_word[bank][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Select the bank that was read
    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        read_bank_q <= read_bank;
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
