// L1 AMO ALU

`include "bsk_defines.vh"

module bsk_l1_atomic_alu (
    input  wire [`BSK_AMO_FUNC_W-1:0] func,
    input  wire                       word,
    input  wire [      `BSK_XLEN-1:0] old_value,
    input  wire [      `BSK_XLEN-1:0] operand,
    output reg  [      `BSK_XLEN-1:0] result
);

  localparam XW = `BSK_XLEN;
  localparam BITS_W4 = `BSK_BITS_W4;

  // Extend word operands for the compare
  wire is_unsigned = (func == `BSK_AMO_MINU) || (func == `BSK_AMO_MAXU);
  wire old_fill = word ? (!is_unsigned && old_value[BITS_W4-1]) : 1'b0;
  wire operand_fill = word ? (!is_unsigned && operand[BITS_W4-1]) : 1'b0;
  wire [XW-1:0] old_ext = word ? {{(XW - BITS_W4) {old_fill}}, old_value[BITS_W4-1:0]} : old_value;
  wire [XW-1:0] operand_ext = word ?
      {{(XW - BITS_W4) {operand_fill}}, operand[BITS_W4-1:0]} : operand;

  // Compare as signed through the top bit
  wire signed_mode = !is_unsigned;
  wire [XW:0] old_cmp = {signed_mode ? old_ext[XW-1] : 1'b0, old_ext};
  wire [XW:0] operand_cmp = {signed_mode ? operand_ext[XW-1] : 1'b0, operand_ext};
  wire operand_less = $signed(operand_cmp) < $signed(old_cmp);

  always @* begin
    case (func)
      `BSK_AMO_SWAP: result = operand;
      `BSK_AMO_ADD: result = old_value + operand;
      `BSK_AMO_XOR: result = old_value ^ operand;
      `BSK_AMO_AND: result = old_value & operand;
      `BSK_AMO_OR: result = old_value | operand;
      `BSK_AMO_MIN, `BSK_AMO_MINU: result = operand_less ? operand : old_value;
      `BSK_AMO_MAX, `BSK_AMO_MAXU: result = operand_less ? old_value : operand;
      default: result = operand;
    endcase
  end

endmodule
