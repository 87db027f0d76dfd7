`include "hsb_defs.vh"

module hsb_sb_line (
    input wire clk,

    // writes
    input wire                           write0,
    input wire                           write1,
    input wire                           fill,
    input wire [                   63:0] lane_bytes0,
    input wire [                   63:0] lane_bytes1,
    input wire [                  127:0] lane_data,
    input wire [                   63:0] stored_mask,
    input wire [`HSB_LINE_DATA_BITS-1:0] fill_data,

    output wire [`HSB_LINE_DATA_BITS-1:0] line_data
);

  reg [`HSB_LINE_DATA_BITS-1:0] data_reg;
  integer byte_index;

  // lane 1 is the younger store, and a fill keeps every byte already stored
  always @(posedge clk) begin
    for (byte_index = 0; byte_index < 64; byte_index = byte_index + 1) begin
      if (write1 && lane_bytes1[byte_index])
        data_reg[8*byte_index+:8] <= lane_data[64+8*(byte_index%8)+:8];
      else if (write0 && lane_bytes0[byte_index])
        data_reg[8*byte_index+:8] <= lane_data[8*(byte_index%8)+:8];
      else if (fill && !stored_mask[byte_index])
        data_reg[8*byte_index+:8] <= fill_data[8*byte_index+:8];
    end
  end

  assign line_data = data_reg;

endmodule
