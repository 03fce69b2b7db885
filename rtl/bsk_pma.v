// Physical memory attributes

`include "bsk_defines.vh"

module bsk_pma (
    // Only the region bits and the alignment bits are decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BSK_PA_W-1:0] pa,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          3:0] len,
    input  wire                 atomic,
    output wire                 fault,
    output wire                 misaligned,
    output wire                 uncached
);

  // Decode the region
  // Region edges are 8-byte aligned and an access part never crosses an
  // 8-byte boundary, so the first byte decides for the whole part.
  wire region_io = pa[`BSK_PA_W-1:28] == 0;
  wire region_low = pa[`BSK_PA_W-1:31] == 0;
  wire region_mem = pa[`BSK_PA_W-1:39] == 0 && !region_low;
  wire region_none = !region_io && !region_mem;

  // Check alignment to the part length
  reg  aligned;
  always @(*) begin
    case (len)
      4'd1: aligned = 1'b1;
      4'd2: aligned = pa[0] == 1'b0;
      4'd4: aligned = pa[1:0] == 2'b00;
      4'd8: aligned = pa[2:0] == 3'b000;
      default: aligned = 1'b0;
    endcase
  end

  assign misaligned = region_io && !aligned;
  assign fault = region_none || (atomic && !region_mem) || misaligned;
  assign uncached = region_io;

endmodule
