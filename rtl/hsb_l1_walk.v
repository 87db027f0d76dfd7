`include "hsb_defs.vh"

module hsb_l1_walk #(
    parameter L1_SETS     = 128,
    parameter L1_WAYS     = 8,
    parameter WB_BUFFERS  = 8,
    parameter GROUP_LINES = 16,
    parameter LINE_BITS   = `HSB_LINE_ADDR_BITS,
    parameter SET_BITS    = $clog2(L1_SETS),
    parameter WAY_BITS    = $clog2(L1_WAYS),
    parameter WB_IDX_BITS = $clog2(WB_BUFFERS)
) (
    input  wire                clk,
    input  wire                rst,
    input  wire [ L1_WAYS-1:0] cfg_fill_enable,
    input  wire                cfg_walk_valid,
    input  wire [WAY_BITS-1:0] cfg_walk_way,
    input  wire                cfg_old_epoch,
    output wire                l1_walk_walked,
    output wire                l1_walk_done,

    input wire [2*L1_SETS*L1_WAYS-1:0] state_vec,
    input wire [  L1_SETS*L1_WAYS-1:0] lock_vec,
    input wire [  L1_SETS*L1_WAYS-1:0] pin_vec,

    // head and next group lines of the sequencer
    input wire [          GROUP_LINES-1:0] grp_l1_head_valid,
    input wire [GROUP_LINES*LINE_BITS-1:0] grp_l1_head_line,
    input wire [          GROUP_LINES-1:0] grp_l1_next_valid,
    input wire [GROUP_LINES*LINE_BITS-1:0] grp_l1_next_line,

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
    input  wire                   step_in_flight,

    // sets to visit again once the old epoch has drained
    input wire                revisit_valid,
    input wire [SET_BITS-1:0] revisit_set
);

  reg                   active_reg;
  reg                   settled_reg;
  reg                   finished_reg;
  reg [    L1_SETS-1:0] pending_reg;
  reg [    L1_SETS-1:0] revisit_reg;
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

  // Sets of the head and next group, registered, so a line that joins a group this cycle
  // can still be walked. That costs only a later fetch of the line.
  reg     [L1_SETS-1:0] group_sets_reg;
  reg     [L1_SETS-1:0] group_sets;
  integer               slot;

  always @* begin
    group_sets = {L1_SETS{1'b0}};
    for (slot = 0; slot < GROUP_LINES; slot = slot + 1) begin
      if (grp_l1_head_valid[slot]) begin
        group_sets[grp_l1_head_line[slot*LINE_BITS+:SET_BITS]] = 1'b1;
      end
      if (grp_l1_next_valid[slot]) begin
        group_sets[grp_l1_next_line[slot*LINE_BITS+:SET_BITS]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      group_sets_reg <= {L1_SETS{1'b0}};
    end else begin
      group_sets_reg <= group_sets;
    end
  end

  // walked way of every set
  reg     [  L1_SETS-1:0] way_valid;
  reg     [  L1_SETS-1:0] way_dirty;
  reg     [  L1_SETS-1:0] way_held;
  reg     [2*L1_WAYS-1:0] set_state;
  integer                 set;
  integer                 way;

  always @* begin
    for (set = 0; set < L1_SETS; set = set + 1) begin
      set_state      = state_vec[set*2*L1_WAYS+:2*L1_WAYS];
      way_valid[set] = 1'b0;
      way_dirty[set] = 1'b0;
      way_held[set]  = 1'b0;
      for (way = 0; way < L1_WAYS; way = way + 1) begin
        way_valid[set] = way_valid[set]
            | (way_select_reg[way] & (set_state[2*way+:2] != `HSB_ST_I));
        way_dirty[set] = way_dirty[set]
            | (way_select_reg[way] & (set_state[2*way+:2] == `HSB_ST_M));
        way_held[set] = way_held[set]
            | (way_select_reg[way] & (lock_vec[set*L1_WAYS+way] | pin_vec[set*L1_WAYS+way]));
      end
    end
  end

  // Invalid sets are dropped only once fills have stopped choosing the way, because a fill
  // that chose it under the old mask shows its state from the next cycle on.
  wire skip_ok = active_reg & settled_reg & ~cfg_fill_enable[cfg_walk_way];

  // first pass, then the revisits once the old epoch has drained
  wire [L1_SETS-1:0] pass_over = way_held | (cfg_old_epoch ? group_sets_reg : {L1_SETS{1'b0}});
  wire [L1_SETS-1:0] revisit_open = cfg_old_epoch ? {L1_SETS{1'b0}} : revisit_reg;
  wire [L1_SETS-1:0] work = pending_reg | revisit_open;
  wire [L1_SETS-1:0] live = work & way_valid & ~pass_over;
  wire [L1_SETS-1:0] passed = skip_ok ? pending_reg & way_valid & pass_over : {L1_SETS{1'b0}};
  wire [L1_SETS-1:0] dropped = skip_ok ? ~way_valid : {L1_SETS{1'b0}};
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

  // The walk asks for a write-back buffer only while it can still step on a dirty line.
  // Dirty lines it passed over wait for the drain, and the fills of the draining groups need
  // every buffer meanwhile. The claim is made of registers, and a take waits for it, so a
  // fill never picks the walk's buffer in the cycle that the walk takes it.
  wire consume = step_take & step_buffer;
  wire any_dirty = active_reg & ((live & way_dirty) != {L1_SETS{1'b0}});
  reg  claim_reg;
  assign l1_mshr_walk_claim = claim_reg & ~hold_valid_reg;
  assign l1_mshr_walk_take = l1_mshr_walk_claim & any_dirty & mshr_l1_walk_spare_valid;
  assign release_valid = active_reg & hold_valid_reg & ~any_dirty & ~step_in_flight;
  assign release_index = hold_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      claim_reg <= 1'b0;
    end else begin
      claim_reg <= any_dirty;
    end
  end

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
  wire first_pass_over = active_reg & settled_reg & (pending_reg == {L1_SETS{1'b0}});
  wire done = first_pass_over & ~cfg_old_epoch & (revisit_reg == {L1_SETS{1'b0}})
      & ~hold_valid_reg & ~step_in_flight;
  reg [L1_SETS-1:0] step_mask;
  reg [L1_SETS-1:0] revisit_mask;

  always @* begin
    step_mask = {L1_SETS{1'b0}};
    step_mask[step_set] = step_take;
    revisit_mask = {L1_SETS{1'b0}};
    revisit_mask[revisit_set] = revisit_valid;
  end

  always @(posedge clk) begin
    if (rst || !cfg_walk_valid) begin
      active_reg   <= 1'b0;
      settled_reg  <= 1'b0;
      finished_reg <= 1'b0;
      pending_reg  <= {L1_SETS{1'b0}};
      revisit_reg  <= {L1_SETS{1'b0}};
    end else begin
      if (start) begin
        active_reg  <= 1'b1;
        pending_reg <= {L1_SETS{1'b1}};
      end else if (active_reg) begin
        settled_reg <= 1'b1;
        pending_reg <= pending_reg & ~step_mask & ~dropped & ~passed;
        if (done) begin
          active_reg   <= 1'b0;
          finished_reg <= 1'b1;
        end
      end

      // a revisit reported by the pipeline wins over the step that cleared the set
      revisit_reg <= (revisit_reg & ~(revisit_open & (step_mask | dropped))) | passed
          | revisit_mask;
    end
  end

  assign l1_walk_walked = ~rst & cfg_walk_valid & (first_pass_over | finished_reg);
  assign l1_walk_done   = ~rst & cfg_walk_valid & (done | finished_reg);

endmodule
