// One-read one-write RAM model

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

  reg [WIDTH-1:0] memory_reg  [0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  // Write
  always @(posedge clk) begin
    if (wr_en) begin
      memory_reg[wr_addr] <= wr_data;
    end
  end

  // Read and hold until the next read
  // A read and a write of the same address in one cycle return the old data.
  // A user that needs the new value must bypass it around the RAM.
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= memory_reg[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;

endmodule
