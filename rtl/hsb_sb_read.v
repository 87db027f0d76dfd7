`include "hsb_defs.vh"

module hsb_sb_read #(
    parameter SB_ENTRIES = 32
) (
    input  wire [            $clog2(SB_ENTRIES)-1:0] read_index,
    input  wire [SB_ENTRIES*`HSB_LINE_DATA_BITS-1:0] entry_data,
    output wire [           `HSB_LINE_DATA_BITS-1:0] read_data
);

  localparam N = SB_ENTRIES;
  localparam IDX_BITS = $clog2(SB_ENTRIES);
  localparam LINE_DATA_BITS = `HSB_LINE_DATA_BITS;

  reg [N*LINE_DATA_BITS-1:0] tree;
  integer level;
  integer node;

  // one index bit a level, so that every select is a constant slice
  always @* begin
    tree = entry_data;
    for (level = 0; level < IDX_BITS; level = level + 1)
    for (node = 0; node < (N >> (level + 1)); node = node + 1)
    tree[node*LINE_DATA_BITS+:LINE_DATA_BITS] = read_index[level] ?
        tree[(2*node+1)*LINE_DATA_BITS+:LINE_DATA_BITS] : tree[2*node*LINE_DATA_BITS+:LINE_DATA_BITS];
  end

  assign read_data = tree[0+:LINE_DATA_BITS];

endmodule
