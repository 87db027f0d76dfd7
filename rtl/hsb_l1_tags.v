`include "hsb_defs.vh"

module hsb_l1_tags #(
    parameter LOAD_PORTS = 2,
    parameter L1_SETS    = 128,
    parameter L1_WAYS    = 8,
    parameter LINE_BITS  = `HSB_LINE_ADDR_BITS,
    parameter SET_BITS   = $clog2(L1_SETS),
    parameter WAY_BITS   = $clog2(L1_WAYS),
    parameter ROW_BITS   = L1_WAYS * (LINE_BITS - SET_BITS)
) (
    input wire clk,
    input wire rst,

    // load lookups
    input  wire [          LOAD_PORTS-1:0] fwd_l1_tag_valid,
    input  wire [LINE_BITS*LOAD_PORTS-1:0] fwd_l1_tag_line,
    output wire [          LOAD_PORTS-1:0] l1_fwd_tag_grant,
    output reg  [          LOAD_PORTS-1:0] l1_fwd_hit,
    output reg  [ WAY_BITS*LOAD_PORTS-1:0] l1_fwd_way,
    input  wire [   2*L1_SETS*L1_WAYS-1:0] state_vec,

    // maintenance copy read in m0, row in m1
    input  wire                read_valid,
    input  wire [SET_BITS-1:0] read_set,
    output wire [ROW_BITS-1:0] read_row,

    // fill write into every copy
    input wire                write_valid,
    input wire [SET_BITS-1:0] write_set,
    input wire [ROW_BITS-1:0] write_row
);

  localparam TAG_BITS = LINE_BITS - SET_BITS;
  localparam SET_STATE_BITS = 2 * L1_WAYS;

  wire    [          LOAD_PORTS-1:0] lookup_read;
  wire    [ ROW_BITS*LOAD_PORTS-1:0] lookup_row;
  reg     [          LOAD_PORTS-1:0] lookup_valid_reg;
  reg     [LINE_BITS*LOAD_PORTS-1:0] lookup_line_reg;

  reg     [            SET_BITS-1:0] lookup_set;
  reg     [            TAG_BITS-1:0] lookup_tag;
  reg     [      SET_STATE_BITS-1:0] lookup_state;
  reg     [             L1_WAYS-1:0] lookup_match;
  integer                            port;
  integer                            way;

  // a copy being written cannot be read
  assign l1_fwd_tag_grant = {LOAD_PORTS{~rst & ~write_valid}};
  assign lookup_read      = fwd_l1_tag_valid & l1_fwd_tag_grant;

  genvar copy;
  generate
    for (copy = 0; copy < LOAD_PORTS; copy = copy + 1) begin : g_load_copy
      hsb_ram_sp #(
          .DEPTH(L1_SETS),
          .WIDTH(ROW_BITS)
      ) u_ram (
          .clk  (clk),
          .en   (lookup_read[copy] | write_valid),
          .we   (write_valid),
          .addr (write_valid ? write_set : fwd_l1_tag_line[copy*LINE_BITS+:SET_BITS]),
          .wdata(write_row),
          .rdata(lookup_row[copy*ROW_BITS+:ROW_BITS])
      );
    end
  endgenerate

  hsb_ram_sp #(
      .DEPTH(L1_SETS),
      .WIDTH(ROW_BITS)
  ) u_pipe_copy (
      .clk  (clk),
      .en   (read_valid | write_valid),
      .we   (write_valid),
      .addr (write_valid ? write_set : read_set),
      .wdata(write_row),
      .rdata(read_row)
  );

  // s1 compare against the state flops of this cycle
  always @(posedge clk) begin
    if (rst) begin
      lookup_valid_reg <= {LOAD_PORTS{1'b0}};
    end else begin
      lookup_valid_reg <= lookup_read;
    end
  end

  always @(posedge clk) begin
    lookup_line_reg <= fwd_l1_tag_line;
  end

  always @* begin
    l1_fwd_hit   = {LOAD_PORTS{1'b0}};
    l1_fwd_way   = {WAY_BITS * LOAD_PORTS{1'b0}};
    lookup_set   = {SET_BITS{1'b0}};
    lookup_tag   = {TAG_BITS{1'b0}};
    lookup_state = {SET_STATE_BITS{1'b0}};
    lookup_match = {L1_WAYS{1'b0}};
    for (port = 0; port < LOAD_PORTS; port = port + 1) begin
      lookup_set   = lookup_line_reg[port*LINE_BITS+:SET_BITS];
      lookup_tag   = lookup_line_reg[port*LINE_BITS+SET_BITS+:TAG_BITS];
      lookup_state = state_vec[lookup_set*SET_STATE_BITS+:SET_STATE_BITS];
      for (way = 0; way < L1_WAYS; way = way + 1) begin
        lookup_match[way] = (lookup_state[2*way+:2] != `HSB_ST_I) &&
            (lookup_row[port*ROW_BITS+way*TAG_BITS+:TAG_BITS] == lookup_tag);
        if (lookup_match[way]) begin
          l1_fwd_way[port*WAY_BITS+:WAY_BITS] = l1_fwd_way[port*WAY_BITS+:WAY_BITS] |
              way[WAY_BITS-1:0];
        end
      end
      l1_fwd_hit[port] = lookup_valid_reg[port] & (|lookup_match);
    end
  end

endmodule
