// Single-port RAM model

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

  reg [WIDTH-1:0] memory_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // Write
  always @(posedge clk) begin
    if (en && we) begin
      memory_reg[addr] <= wdata;
    end
  end

  // Read and hold until the next read
  always @(posedge clk) begin
    if (en && !we) begin
      rdata_reg <= memory_reg[addr];
    end
  end

  assign rdata = rdata_reg;

endmodule
