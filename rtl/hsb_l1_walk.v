`include "hsb_defs.vh"

module hsb_l1_walk #(
    parameter L1_SETS     = 128,
    parameter L1_WAYS     = 8,
    parameter WB_BUFFERS  = 8,
    parameter SET_BITS    = $clog2(L1_SETS),
    parameter WAY_BITS    = $clog2(L1_WAYS),
    parameter WB_IDX_BITS = $clog2(WB_BUFFERS)
) (
    input  wire                clk,
    input  wire                rst,
    input  wire [ L1_WAYS-1:0] cfg_way_enable,
    input  wire                cfg_walk_valid,
    input  wire [WAY_BITS-1:0] cfg_walk_way,
    output wire                l1_walk_done,

    input wire [2*L1_SETS*L1_WAYS-1:0] state_vec,

    // buffer reservation
    output wire                   l1_mshr_walk_claim,
    input  wire                   mshr_l1_walk_spare_valid,
    input  wire [WB_IDX_BITS-1:0] mshr_l1_walk_spare_index,
    output wire                   l1_mshr_walk_take,
    output wire                   release_valid,
    output wire [WB_IDX_BITS-1:0] release_index,

    // steps into the maintenance pipeline
    output wire                   step_valid,
    output wire [   SET_BITS-1:0] step_set,
    output wire                   step_buffer,
    output wire [WB_IDX_BITS-1:0] step_wb_index,
    input  wire                   step_take,
    input  wire                   step_in_flight
);

  reg                   active_reg;
  reg                   settled_reg;
  reg                   finished_reg;
  reg [    L1_SETS-1:0] pending_reg;
  reg                   hold_valid_reg;
  reg [WB_IDX_BITS-1:0] hold_index_reg;

  // The walked way is selected by a registered one-hot copy, because the encoded way fans
  // out to every set and its decode would sit in front of the set search.
  reg [    L1_WAYS-1:0] way_select_reg;

  always @(posedge clk) begin
    if (rst) begin
      way_select_reg <= {L1_WAYS{1'b0}};
    end else begin
      way_select_reg <= {{(L1_WAYS - 1) {1'b0}}, 1'b1} << cfg_walk_way;
    end
  end

  // walked way of every set
  reg     [  L1_SETS-1:0] way_valid;
  reg     [  L1_SETS-1:0] way_dirty;
  reg     [2*L1_WAYS-1:0] set_state;
  integer                 set;
  integer                 way;

  always @* begin
    for (set = 0; set < L1_SETS; set = set + 1) begin
      set_state      = state_vec[set*2*L1_WAYS+:2*L1_WAYS];
      way_valid[set] = 1'b0;
      way_dirty[set] = 1'b0;
      for (way = 0; way < L1_WAYS; way = way + 1) begin
        way_valid[set] = way_valid[set]
            | (way_select_reg[way] & (set_state[2*way+:2] != `HSB_ST_I));
        way_dirty[set] = way_dirty[set]
            | (way_select_reg[way] & (set_state[2*way+:2] == `HSB_ST_M));
      end
    end
  end

  // Invalid sets are dropped only while the way is out of the enable mask, because a fill
  // that chose the way under the old mask shows its state from the next cycle on.
  wire               skip_ok = active_reg & settled_reg & ~cfg_way_enable[cfg_walk_way];
  wire [L1_SETS-1:0] live = pending_reg & way_valid;
  wire [L1_SETS-1:0] dirty_left = pending_reg & way_dirty;
  wire [L1_SETS-1:0] ready_sets = live & (hold_valid_reg ? {L1_SETS{1'b1}} : ~way_dirty);

  // first ready set, as a tree over the sets
  genvar level;
  genvar node;
  generate
    for (level = 0; level <= SET_BITS; level = level + 1) begin : g_level
      localparam NODES = L1_SETS >> level;
      wire [         NODES-1:0] found;
      wire [         NODES-1:0] dirty;
      wire [NODES*SET_BITS-1:0] index;
      if (level == 0) begin : g_leaf
        assign found = ready_sets;
        assign dirty = way_dirty;
        for (node = 0; node < NODES; node = node + 1) begin : g_set
          assign index[node*SET_BITS+:SET_BITS] = node;
        end
      end else begin : g_pair
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          wire low = g_level[level-1].found[2*node];
          assign found[node] = low | g_level[level-1].found[2*node+1];
          assign dirty[node] = low ? g_level[level-1].dirty[2*node] :
              g_level[level-1].dirty[2*node+1];
          assign index[node*SET_BITS+:SET_BITS] = low ?
              g_level[level-1].index[(2*node)*SET_BITS+:SET_BITS] :
              g_level[level-1].index[(2*node+1)*SET_BITS+:SET_BITS];
        end
      end
    end
  endgenerate

  wire ready_found = g_level[SET_BITS].found[0];
  wire step_dirty = g_level[SET_BITS].dirty[0];
  assign step_set = g_level[SET_BITS].index[SET_BITS-1:0];

  assign step_valid = skip_ok & ready_found;
  assign step_buffer = hold_valid_reg & step_dirty;
  assign step_wb_index = hold_index_reg;

  // buffer hold
  wire consume = step_take & step_buffer;
  wire any_dirty = dirty_left != {L1_SETS{1'b0}};
  assign l1_mshr_walk_claim = active_reg;
  assign l1_mshr_walk_take = active_reg & ~hold_valid_reg & any_dirty & mshr_l1_walk_spare_valid;
  assign release_valid = active_reg & hold_valid_reg & ~any_dirty & ~step_in_flight;
  assign release_index = hold_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
      hold_index_reg <= {WB_IDX_BITS{1'b0}};
    end else if (l1_mshr_walk_take) begin
      hold_valid_reg <= 1'b1;
      hold_index_reg <= mshr_l1_walk_spare_index;
    end else if (consume || release_valid) begin
      hold_valid_reg <= 1'b0;
    end
  end

  // walk progress
  wire start = cfg_walk_valid & ~active_reg & ~finished_reg;
  wire done = active_reg & settled_reg & (pending_reg == {L1_SETS{1'b0}}) & ~hold_valid_reg
      & ~step_in_flight;
  reg [L1_SETS-1:0] step_mask;

  always @* begin
    step_mask = {L1_SETS{1'b0}};
    step_mask[step_set] = step_take;
  end

  always @(posedge clk) begin
    if (rst || !cfg_walk_valid) begin
      active_reg   <= 1'b0;
      settled_reg  <= 1'b0;
      finished_reg <= 1'b0;
      pending_reg  <= {L1_SETS{1'b0}};
    end else if (start) begin
      active_reg  <= 1'b1;
      pending_reg <= {L1_SETS{1'b1}};
    end else if (active_reg) begin
      settled_reg <= 1'b1;
      pending_reg <= pending_reg & ~step_mask & ~(skip_ok ? ~way_valid : {L1_SETS{1'b0}});
      if (done) begin
        active_reg   <= 1'b0;
        finished_reg <= 1'b1;
      end
    end
  end

  assign l1_walk_done = ~rst & done;

endmodule
