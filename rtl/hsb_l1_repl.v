module hsb_l1_repl #(
    parameter L1_SETS  = 128,
    parameter L1_WAYS  = 8,
    parameter SET_BITS = $clog2(L1_SETS),
    parameter WAY_BITS = $clog2(L1_WAYS)
) (
    input wire clk,
    input wire rst,

    // victim choice for the set in m1
    input  wire [SET_BITS-1:0] set,
    input  wire [ L1_WAYS-1:0] candidate,
    input  wire [ L1_WAYS-1:0] invalid,
    output reg  [WAY_BITS-1:0] victim_way,
    output wire                victim_found,

    // access update in the same set
    input wire                touch_valid,
    input wire [WAY_BITS-1:0] touch_way
);

  localparam NODES = L1_WAYS - 1;

  reg     [L1_SETS*NODES-1:0] tree_reg;
  wire    [        NODES-1:0] tree = tree_reg[set*NODES+:NODES];
  reg     [        NODES-1:0] touched;

  // invalid candidates first
  wire    [      L1_WAYS-1:0] free = candidate & invalid;
  wire    [      L1_WAYS-1:0] pool = (|free) ? free : candidate;

  integer                     level;
  integer                     step;
  integer                     way;
  integer                     prefix;
  reg                         left_any;
  reg                         right_any;
  reg                         go_right;

  assign victim_found = |candidate;

  // tree walk that turns away from a subtree without a candidate
  always @* begin
    prefix    = 0;
    left_any  = 1'b0;
    right_any = 1'b0;
    go_right  = 1'b0;
    for (level = 0; level < WAY_BITS; level = level + 1) begin
      left_any  = 1'b0;
      right_any = 1'b0;
      for (way = 0; way < L1_WAYS; way = way + 1) begin
        if ((way >> (WAY_BITS - level)) == prefix) begin
          if (((way >> (WAY_BITS - 1 - level)) & 1) == 1) begin
            right_any = right_any | pool[way];
          end else begin
            left_any = left_any | pool[way];
          end
        end
      end
      go_right = tree[(1<<level)-1+prefix] ? (right_any | ~left_any) : (right_any & ~left_any);
      prefix   = 2 * prefix + {31'd0, go_right};
    end
    victim_way = prefix[WAY_BITS-1:0];
  end

  // point every node on the path away from the touched way
  always @* begin
    touched = tree;
    for (step = 0; step < WAY_BITS; step = step + 1) begin
      touched[(1<<step)-1+(touch_way>>(WAY_BITS-step))] = ~touch_way[WAY_BITS-1-step];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tree_reg <= {L1_SETS * NODES{1'b0}};
    end else if (touch_valid) begin
      tree_reg[set*NODES+:NODES] <= touched;
    end
  end

endmodule
