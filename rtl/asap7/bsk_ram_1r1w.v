// One-read one-write RAM, ASAP7 view

module bsk_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam MACRO_WIDTH = 64;
  localparam FLOP_BITS_MAX = 4096;
  localparam USE_SHALLOW = (DEPTH == 64);
  localparam USE_DEEP = (DEPTH >= 128) && (DEPTH % 128 == 0);
  localparam USE_MACROS = USE_SHALLOW || USE_DEEP;
  localparam USE_FLOPS = !USE_MACROS && (DEPTH * WIDTH <= FLOP_BITS_MAX);
  localparam MACRO_DEPTH = USE_SHALLOW ? 64 : 128;
  localparam MACRO_ADDR_WIDTH = USE_SHALLOW ? 6 : 7;
  localparam ROWS = DEPTH / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam TILED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;

  // Tiled fakeregfile macros
  // A depth of 64 uses fakeregfile_64x64, a multiple of 128 is tiled from
  // fakeregfile_128x64, and arrays of 4,096 bits or less with any other depth
  // are flops. The macros define no result for a read and a write of one row
  // in the same cycle. Old data is assumed there, as in the model.
  generate
    if (USE_MACROS) begin : g_macros
      wire [TILED_WIDTH-1:0] write_word;
      wire [ROWS*TILED_WIDTH-1:0] read_words;
      wire [ROW_BITS-1:0] read_row;
      wire [ROW_BITS-1:0] write_row;
      wire [TILED_WIDTH-1:0] selected_word;
      reg [ROW_BITS-1:0] read_row_reg;
      reg read_valid_reg;
      reg [WIDTH-1:0] hold_reg;

      // Pad write data to whole macros
      assign write_word[WIDTH-1:0] = wr_data;
      if (TILED_WIDTH > WIDTH) begin : g_pad
        assign write_word[TILED_WIDTH-1:WIDTH] = {(TILED_WIDTH - WIDTH) {1'b0}};
      end

      // Select the macro rows
      if (ROWS > 1) begin : g_rows
        assign read_row  = rd_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
        assign write_row = wr_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      end else begin : g_one_row
        assign read_row  = {ROW_BITS{1'b0}};
        assign write_row = {ROW_BITS{1'b0}};
      end

      genvar row_index;
      genvar column;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (USE_SHALLOW) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (rd_en && (read_row == row_index)),
                .raddr_in (rd_addr[MACRO_ADDR_WIDTH-1:0]),
                .rdata_out(read_words[(row_index*COLUMNS+column)*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (wr_en && (write_row == row_index)),
                .waddr_in (wr_addr[MACRO_ADDR_WIDTH-1:0]),
                .wdata_in (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (rd_en && (read_row == row_index)),
                .raddr_in (rd_addr[MACRO_ADDR_WIDTH-1:0]),
                .rdata_out(read_words[(row_index*COLUMNS+column)*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (wr_en && (write_row == row_index)),
                .waddr_in (wr_addr[MACRO_ADDR_WIDTH-1:0]),
                .wdata_in (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end

      // Track the last read
      // The macro output is not defined after an idle read port, so the last
      // read word is held in flops. These need no reset because the read data
      // is undefined before the first read in every view.
      always @(posedge clk) begin
        read_valid_reg <= rd_en;
        if (rd_en) begin
          read_row_reg <= read_row;
        end
        hold_reg <= rd_data;
      end

      assign selected_word = read_words[read_row_reg*TILED_WIDTH+:TILED_WIDTH];
      assign rd_data = read_valid_reg ? selected_word[WIDTH-1:0] : hold_reg;

    end else if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] memory_reg  [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          memory_reg[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= memory_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_no_macro
      // Stop elaboration on a shape with no macro
      bsk_ram_1r1w_error_no_asap7_macro_for_this_depth_and_width u_error ();
    end
  endgenerate

endmodule
