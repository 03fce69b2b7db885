// Physical memory attributes

`include "bsk_defines.vh"

module bsk_pma (
    // Only the region bits and the alignment bits are decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        `BSK_PA_W-1:0] pa,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`BSK_ACCESS_LEN_W-1:0] len,
    input  wire                         atomic,
    output wire                         fault,
    output wire                         misaligned,
    output wire                         uncached
);

  localparam integer BYTE = `BSK_ADDR_WORD_LSB;

  // Decode the region
  // Region edges are 8-byte aligned and an access part never crosses an
  // 8-byte boundary, so the first byte decides for the whole part.
  wire region_io = pa[`BSK_PA_W-1:`BSK_PMA_IO_TOP] == 0;
  wire region_low = pa[`BSK_PA_W-1:`BSK_PMA_MEM_BASE] == 0;
  wire region_mem = pa[`BSK_PA_W-1:`BSK_PMA_MEM_TOP] == 0 && !region_low;
  wire region_none = !region_io && !region_mem;

  // Check alignment to the part length
  wire [BYTE-1:0] offset = pa[`BSK_ADDR_BYTE];
  wire [BYTE-1:0] offset_mask = len[BYTE-1:0] - 1'b1;
  reg aligned;
  always @(*) begin
    case (len)
      4'd1, 4'd2, 4'd4, 4'd8: aligned = (offset & offset_mask) == {BYTE{1'b0}};
      default: aligned = 1'b0;
    endcase
  end

  assign misaligned = region_io && !aligned;
  assign fault = region_none || (atomic && !region_mem) || misaligned;
  assign uncached = region_io;

endmodule
