`include "hsb_defs.vh"

module hsb_sb_forward #(
    parameter SB_ENTRIES = 32
) (
    input wire clk,
    input wire rst,

    // load
    input  wire        load_valid,
    input  wire [47:0] load_addr,
    input  wire [ 1:0] load_size,
    output wire [ 7:0] forward_mask,
    output wire [63:0] forward_data,

    // entries
    input wire [                    SB_ENTRIES-1:0] entry_search,
    input wire [SB_ENTRIES*`HSB_LINE_ADDR_BITS-1:0] entry_line,
    input wire [                 SB_ENTRIES*64-1:0] entry_mask,
    input wire [SB_ENTRIES*`HSB_LINE_DATA_BITS-1:0] entry_data,
    input wire [            $clog2(SB_ENTRIES)-1:0] tail,

    // stores in the entry stage
    input wire [  1:0] lane_store,
    input wire [ 83:0] lane_line,
    input wire [  5:0] lane_dword,
    input wire [ 15:0] lane_bytes,
    input wire [127:0] lane_data
);

  localparam N = SB_ENTRIES;
  localparam LINE_BITS = `HSB_LINE_ADDR_BITS;
  localparam IDX_BITS = $clog2(SB_ENTRIES);

  `include "hsb_sb_youngest.vh"

  `include "hsb_byte_mask.vh"

  wire [LINE_BITS-1:0] line = load_addr[6+:LINE_BITS];
  wire [2:0] dword = load_addr[3+:3];
  wire [7:0] load_bytes = byte_mask(load_size, load_addr[2:0]);

  // byte-major cover so that each byte's youngest pick reads one slice
  wire [8*N-1:0] byte_cover;
  wire [64*N-1:0] word;
  wire [1:0] lane_hit;
  wire [7:0] found;
  wire [63:0] value;

  genvar entry;
  genvar lane;
  genvar byte_index;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      wire hit = entry_search[entry] && entry_line[entry*LINE_BITS+:LINE_BITS] == line;
      wire [7:0] entry_bits = entry_mask[entry*64+dword*8+:8];
      assign word[entry*64+:64] = entry_data[entry*`HSB_LINE_DATA_BITS+dword*64+:64];
      for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_cover
        assign byte_cover[byte_index*N+entry] = hit && entry_bits[byte_index];
      end
    end

    // stores still in the entry stage are younger than every entry
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      assign lane_hit[lane] = lane_store[lane] && lane_line[lane*LINE_BITS+:LINE_BITS] == line &&
          lane_dword[lane*3+:3] == dword;
    end

    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_byte
      wire [N-1:0] covered = byte_cover[byte_index*N+:N];
      wire [N-1:0] pick = youngest(covered, tail);
      reg byte_found;
      reg [7:0] byte_value;
      integer source;

      always @* begin
        byte_value = 8'd0;
        for (source = 0; source < N; source = source + 1)
        byte_value = byte_value | ({8{pick[source]}} & word[source*64+8*byte_index+:8]);
        byte_found = |covered;

        if (lane_hit[0] && lane_bytes[byte_index]) begin
          byte_found = 1'b1;
          byte_value = lane_data[8*byte_index+:8];
        end
        if (lane_hit[1] && lane_bytes[8+byte_index]) begin
          byte_found = 1'b1;
          byte_value = lane_data[64+8*byte_index+:8];
        end
        if (!(byte_found && load_bytes[byte_index] && load_valid)) begin
          byte_found = 1'b0;
          byte_value = 8'd0;
        end
      end

      assign found[byte_index] = byte_found;
      assign value[8*byte_index+:8] = byte_value;
    end
  endgenerate

  reg [ 7:0] mask_reg;
  reg [63:0] data_reg;

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= 8'd0;
    end else begin
      mask_reg <= found;
    end
    data_reg <= value;
  end

  assign forward_mask = mask_reg;
  assign forward_data = data_reg;

endmodule
