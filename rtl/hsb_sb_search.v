module hsb_sb_search #(
    parameter SB_ENTRIES = 32,
    parameter LOAD_PORTS = 2
) (
    input wire clk,
    input wire rst,

    // loads
    input  wire [   LOAD_PORTS-1:0] fwd_sb_valid,
    input  wire [48*LOAD_PORTS-1:0] fwd_sb_addr,
    input  wire [ 2*LOAD_PORTS-1:0] fwd_sb_size,
    output wire [ 8*LOAD_PORTS-1:0] sb_fwd_mask,
    output wire [64*LOAD_PORTS-1:0] sb_fwd_data,

    // entries
    input wire [        SB_ENTRIES-1:0] entry_search,
    input wire [     SB_ENTRIES*42-1:0] entry_line,
    input wire [     SB_ENTRIES*64-1:0] entry_mask,
    input wire [    SB_ENTRIES*512-1:0] entry_data,
    input wire [$clog2(SB_ENTRIES)-1:0] tail,

    // youngest entry of each offered store's line and rank
    input  wire [            83:0] store_line,
    input  wire [            14:0] rank_mask,
    output wire [2*SB_ENTRIES-1:0] store_hit,
    output wire [2*SB_ENTRIES-1:0] rank_hit,

    // stores in the entry stage
    input wire [  1:0] lane_store,
    input wire [ 83:0] lane_line,
    input wire [  5:0] lane_dword,
    input wire [ 15:0] lane_bytes,
    input wire [127:0] lane_data
);

  localparam N = SB_ENTRIES;
  localparam P = LOAD_PORTS;
  localparam LINE_BITS = 42;
  localparam IDX_BITS = $clog2(SB_ENTRIES);
  localparam DWORDS = 8;
  localparam RANK_BITS = 15;

  // youngest set bit, where the entries below the tail are the younger segment
  function automatic [N-1:0] youngest;
    input [N-1:0] candidates;
    input [IDX_BITS-1:0] tail_index;
    reg [N-1:0] below;
    reg [N-1:0] part;
    reg [N-1:0] higher;
    integer step;
    begin
      below  = ~({N{1'b1}} << tail_index);
      part   = ((candidates & below) != {N{1'b0}}) ? (candidates & below) : (candidates & ~below);
      higher = part >> 1;
      for (step = 1; step < N; step = step * 2) higher = higher | (higher >> step);
      youngest = part & ~higher;
    end
  endfunction

  `include "hsb_byte_mask.vh"

  reg [ 8*P-1:0] mask_reg;
  reg [64*P-1:0] data_reg;

  genvar port;
  genvar entry;
  genvar lane;
  genvar byte_index;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_store
      wire [LINE_BITS-1:0] line = store_line[lane*LINE_BITS+:LINE_BITS];
      wire [N-1:0] line_match;
      wire [N-1:0] rank_match;
      for (entry = 0; entry < N; entry = entry + 1) begin : g_match
        wire [LINE_BITS-1:0] this_line = entry_line[entry*LINE_BITS+:LINE_BITS];
        assign line_match[entry] = entry_search[entry] && this_line == line;
        assign rank_match[entry] = entry_search[entry] &&
            ((this_line[RANK_BITS-1:0] ^ line[RANK_BITS-1:0]) & rank_mask) == {RANK_BITS{1'b0}};
      end
      assign store_hit[lane*N+:N] = youngest(line_match, tail);
      assign rank_hit[lane*N+:N]  = youngest(rank_match, tail);
    end

    for (port = 0; port < P; port = port + 1) begin : g_port
      wire [LINE_BITS-1:0] line = fwd_sb_addr[48*port+6+:LINE_BITS];
      wire [2:0] dword = fwd_sb_addr[48*port+3+:3];
      wire [DWORDS-1:0] dword_select = {{(DWORDS - 1) {1'b0}}, 1'b1} << dword;
      wire [7:0] load_bytes = byte_mask(fwd_sb_size[2*port+:2], fwd_sb_addr[48*port+:3]);

      // byte-major byte_cover so that each byte's youngest pick reads one slice
      wire [8*N-1:0] byte_cover;
      wire [64*N-1:0] word;

      for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
        wire hit = entry_search[entry] && entry_line[entry*LINE_BITS+:LINE_BITS] == line;
        wire [DWORDS*8-1:0] bits_all = entry_mask[entry*64+:64];
        wire [DWORDS*64-1:0] data_all = entry_data[entry*512+:512];
        reg [7:0] entry_bits;
        reg [63:0] entry_word;
        integer position;

        always @* begin
          entry_bits = 8'd0;
          entry_word = 64'd0;
          for (position = 0; position < DWORDS; position = position + 1) begin
            entry_bits = entry_bits | ({8{dword_select[position]}} & bits_all[8*position+:8]);
            entry_word = entry_word | ({64{dword_select[position]}} & data_all[64*position+:64]);
          end
        end

        for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_cover
          assign byte_cover[byte_index*N+entry] = hit && entry_bits[byte_index];
        end
        assign word[entry*64+:64] = entry_word;
      end

      // stores still in the entry stage are younger than every entry
      wire [1:0] lane_hit;
      for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
        assign lane_hit[lane] = lane_store[lane] && lane_line[lane*LINE_BITS+:LINE_BITS] == line &&
            lane_dword[lane*3+:3] == dword;
      end

      wire [ 7:0] found;
      wire [63:0] value;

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
          if (!(byte_found && load_bytes[byte_index] && fwd_sb_valid[port])) begin
            byte_found = 1'b0;
            byte_value = 8'd0;
          end
        end

        assign found[byte_index] = byte_found;
        assign value[8*byte_index+:8] = byte_value;
      end

      always @(posedge clk) begin
        if (rst) begin
          mask_reg[8*port+:8] <= 8'd0;
        end else begin
          mask_reg[8*port+:8] <= found;
        end
        data_reg[64*port+:64] <= value;
      end
    end
  endgenerate

  assign sb_fwd_mask = mask_reg;
  assign sb_fwd_data = data_reg;

endmodule
