// fakeram_256x64 testbench model
// The platform Verilog of this macro does not match its LEF pins. This model
// follows the LEF and Liberty pin list and drives random data whenever the
// output is not defined, so a wrapper that relies on it fails.

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] memory[256];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= {$urandom, $urandom};
    end
  end
endmodule
