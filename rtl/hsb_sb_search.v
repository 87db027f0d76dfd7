`include "hsb_defs.vh"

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
    input wire [                    SB_ENTRIES-1:0] entry_search,
    input wire [SB_ENTRIES*`HSB_LINE_ADDR_BITS-1:0] entry_line,
    input wire [                 SB_ENTRIES*64-1:0] entry_mask,
    input wire [SB_ENTRIES*`HSB_LINE_DATA_BITS-1:0] entry_data,
    input wire [            $clog2(SB_ENTRIES)-1:0] tail,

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
  localparam LINE_BITS = `HSB_LINE_ADDR_BITS;
  localparam IDX_BITS = $clog2(SB_ENTRIES);
  localparam RANK_BITS = 15;

  `include "hsb_sb_youngest.vh"

  genvar port;
  genvar entry;
  genvar lane;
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
      hsb_sb_forward #(
          .SB_ENTRIES(SB_ENTRIES)
      ) u_forward (
          .clk         (clk),
          .rst         (rst),
          .load_valid  (fwd_sb_valid[port]),
          .load_addr   (fwd_sb_addr[48*port+:48]),
          .load_size   (fwd_sb_size[2*port+:2]),
          .forward_mask(sb_fwd_mask[8*port+:8]),
          .forward_data(sb_fwd_data[64*port+:64]),
          .entry_search(entry_search),
          .entry_line  (entry_line),
          .entry_mask  (entry_mask),
          .entry_data  (entry_data),
          .tail        (tail),
          .lane_store  (lane_store),
          .lane_line   (lane_line),
          .lane_dword  (lane_dword),
          .lane_bytes  (lane_bytes),
          .lane_data   (lane_data)
      );
    end
  endgenerate

endmodule
