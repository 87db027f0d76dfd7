`include "hsb_defs.vh"

module hsb_grp_amo (
    input  wire [ 3:0] op,
    input  wire        word,
    input  wire        high_word,
    input  wire [63:0] old_dword,
    input  wire [63:0] operand,
    output reg  [63:0] new_dword,
    output wire [63:0] old_value
);

  wire [31:0] old_word = high_word ? old_dword[63:32] : old_dword[31:0];

  // operands widened to 64 bits
  wire [63:0] a = word ? {32'd0, old_word} : old_dword;
  wire [63:0] b = word ? {32'd0, operand[31:0]} : operand;
  wire [64:0] a_signed = word ? {{33{old_word[31]}}, old_word} : {old_dword[63], old_dword};
  wire [64:0] b_signed = word ? {{33{operand[31]}}, operand[31:0]} : {operand[63], operand};

  wire [63:0] sum = a + b;
  wire less_signed = $signed(a_signed) < $signed(b_signed);
  wire less_unsigned = a < b;

  reg [63:0] result;

  always @* begin
    case (op)
      `HSB_AMO_SWAP: result = b;
      `HSB_AMO_ADD:  result = sum;
      `HSB_AMO_AND:  result = a & b;
      `HSB_AMO_OR:   result = a | b;
      `HSB_AMO_XOR:  result = a ^ b;
      `HSB_AMO_MIN:  result = less_signed ? a : b;
      `HSB_AMO_MAX:  result = less_signed ? b : a;
      `HSB_AMO_MINU: result = less_unsigned ? a : b;
      `HSB_AMO_MAXU: result = less_unsigned ? b : a;
      default:       result = a;
    endcase
  end

  // new value back into its doubleword
  always @* begin
    if (!word) new_dword = result;
    else if (high_word) new_dword = {result[31:0], old_dword[31:0]};
    else new_dword = {old_dword[63:32], result[31:0]};
  end

  assign old_value = a;

endmodule
