// Single-port RAM, ASAP7 view

module bsk_ram_1p #(
    parameter DEPTH = 256,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam MACRO_DEPTH = 256;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_WIDTH = 8;
  localparam FLOP_BITS_MAX = 4096;
  localparam ROWS = DEPTH / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam TILED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam USE_MACROS = (DEPTH >= MACRO_DEPTH) && (DEPTH % MACRO_DEPTH == 0);
  localparam USE_FLOPS = !USE_MACROS && (DEPTH * WIDTH <= FLOP_BITS_MAX);

  // Tiled fakeram_256x64 macros
  // Shapes are tiled from fakeram_256x64 when the depth is a multiple of 256,
  // and arrays of 4,096 bits or less with any other depth are flops.
  generate
    if (USE_MACROS) begin : g_macros
      wire [TILED_WIDTH-1:0] write_word;
      wire [ROWS*TILED_WIDTH-1:0] read_words;
      wire [ROW_BITS-1:0] row;
      wire [TILED_WIDTH-1:0] selected_word;
      reg [ROW_BITS-1:0] read_row_reg;
      reg read_valid_reg;
      reg [WIDTH-1:0] hold_reg;

      // Pad write data to whole macros
      assign write_word[WIDTH-1:0] = wdata;
      if (TILED_WIDTH > WIDTH) begin : g_pad
        assign write_word[TILED_WIDTH-1:WIDTH] = {(TILED_WIDTH - WIDTH) {1'b0}};
      end

      // Select the macro row
      if (ROWS > 1) begin : g_rows
        assign row = addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      end else begin : g_one_row
        assign row = {ROW_BITS{1'b0}};
      end

      genvar row_index;
      genvar column;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (en && (row == row_index)),
              .we_in  (we),
              .addr_in(addr[MACRO_ADDR_WIDTH-1:0]),
              .wd_in  (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (read_words[(row_index*COLUMNS+column)*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // Track the last read
      // The macro output is not defined after a write or an idle cycle, so the
      // last read word is held in flops. These need no reset because the read
      // data is undefined before the first read in every view.
      always @(posedge clk) begin
        read_valid_reg <= en && !we;
        if (en && !we) begin
          read_row_reg <= row;
        end
        hold_reg <= rdata;
      end

      assign selected_word = read_words[read_row_reg*TILED_WIDTH+:TILED_WIDTH];
      assign rdata = read_valid_reg ? selected_word[WIDTH-1:0] : hold_reg;

    end else if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] memory_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          memory_reg[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (en && !we) begin
          rdata_reg <= memory_reg[addr];
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_no_macro
      // Stop elaboration on a shape with no macro
      bsk_ram_1p_error_no_asap7_macro_for_this_depth_and_width u_error ();
    end
  endgenerate

endmodule
