`include "hsb_defs.vh"

module hsb_l1_guard #(
    parameter L1_SETS     = 128,
    parameter L1_WAYS     = 8,
    parameter GROUP_LINES = 16,
    parameter LINE_BITS   = `HSB_LINE_ADDR_BITS,
    parameter SET_BITS    = $clog2(L1_SETS),
    parameter TAG_BITS    = LINE_BITS - SET_BITS,
    parameter ROW_BITS    = L1_WAYS * TAG_BITS
) (
    input wire [             SET_BITS-1:0] set,
    input wire [             ROW_BITS-1:0] tag_row,
    input wire [          GROUP_LINES-1:0] head_valid,
    input wire [GROUP_LINES*LINE_BITS-1:0] head_line,

    output reg [L1_WAYS-1:0] guard
);

  // Only the low tag bits are compared, to keep the check beside the tag match. A false
  // match costs a prefetch its allocation and nothing else.
  localparam KEY_BITS = TAG_BITS < 8 ? TAG_BITS : 8;

  reg     [GROUP_LINES-1:0] in_set;
  integer                   slot;
  integer                   way;

  always @* begin
    guard = {L1_WAYS{1'b0}};
    for (slot = 0; slot < GROUP_LINES; slot = slot + 1) begin
      in_set[slot] = head_valid[slot] && head_line[slot*LINE_BITS+:SET_BITS] == set;
      for (way = 0; way < L1_WAYS; way = way + 1) begin
        if (in_set[slot] &&
            tag_row[way*TAG_BITS+:KEY_BITS] == head_line[slot*LINE_BITS+SET_BITS+:KEY_BITS]) begin
          guard[way] = 1'b1;
        end
      end
    end
  end

endmodule
