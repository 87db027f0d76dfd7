`include "hsb_defs.vh"

module hsb_sb #(
    parameter SB_ENTRIES   = 32,
    parameter COMMIT_WIDTH = 2,
    parameter LOAD_PORTS   = 2,
    parameter GROUP_LINES  = 16,
    parameter EPOCH_BITS   = 2,
    parameter BULK_PORTS   = 4
) (
    input wire clk,
    input wire rst,

    // configuration
    input wire [                 1:0] cfg_mode,
    input wire                        cfg_narrow,
    input wire [                15:0] cfg_drain_timer,
    input wire [$clog2(SB_ENTRIES):0] cfg_watermark,
    input wire [                 3:0] cfg_rank_bits,
    input wire [      EPOCH_BITS-1:0] cfg_epoch,
    input wire                        cfg_seal_req,

    // transfer from the store queue
    input wire [COMMIT_WIDTH-1:0] sq_sb_valid,
    input wire [2*COMMIT_WIDTH-1:0] sq_sb_kind,
    input wire [4*COMMIT_WIDTH-1:0] sq_sb_amo_op,
    input wire [48*COMMIT_WIDTH-1:0] sq_sb_addr,
    input wire [2*COMMIT_WIDTH-1:0] sq_sb_size,
    input wire [64*COMMIT_WIDTH-1:0] sq_sb_data,
    output wire [COMMIT_WIDTH-1:0] sb_sq_ready,

    // forwarding search
    input  wire [   LOAD_PORTS-1:0] fwd_sb_valid,
    input  wire [48*LOAD_PORTS-1:0] fwd_sb_addr,
    input  wire [ 2*LOAD_PORTS-1:0] fwd_sb_size,
    output wire [ 8*LOAD_PORTS-1:0] sb_fwd_mask,
    output wire [64*LOAD_PORTS-1:0] sb_fwd_data,
    output wire                     sb_fwd_amo_pending,
    input  wire                     fwd_sb_seal,

    // head item for the group sequencer
    output wire                                      sb_grp_valid,
    output wire [                               1:0] sb_grp_kind,
    output wire [            $clog2(SB_ENTRIES)-1:0] sb_grp_head,
    output wire [         $clog2(GROUP_LINES+1)-1:0] sb_grp_count,
    output wire [                    EPOCH_BITS-1:0] sb_grp_epoch,
    output wire                                      sb_grp_next_valid,
    output wire [            $clog2(SB_ENTRIES)-1:0] sb_grp_next_head,
    output wire [         $clog2(GROUP_LINES+1)-1:0] sb_grp_next_count,
    output wire [                               3:0] sb_grp_amo_op,
    output wire [                               5:0] sb_grp_amo_offset,
    output wire [                               1:0] sb_grp_amo_size,
    output wire [                              63:0] sb_grp_amo_operand,
    output wire [SB_ENTRIES*`HSB_LINE_ADDR_BITS-1:0] sb_entry_line,
    output wire [                    SB_ENTRIES-1:0] sb_entry_full,
    input  wire                                      grp_sb_merge_valid,
    input  wire [            $clog2(SB_ENTRIES)-1:0] grp_sb_merge_index,
    input  wire [           `HSB_LINE_DATA_BITS-1:0] grp_sb_merge_data,
    input  wire [ BULK_PORTS*$clog2(SB_ENTRIES)-1:0] grp_sb_read_index,
    output wire [BULK_PORTS*`HSB_LINE_DATA_BITS-1:0] sb_grp_read_data,
    input  wire                                      grp_sb_done,
    output wire                                      sb_old_epoch,

    // events
    output wire [COMMIT_WIDTH-1:0] sb_ev_merge
);

  localparam N = SB_ENTRIES;
  localparam W = COMMIT_WIDTH;
  localparam LANES = 2;
  localparam LINE_BITS = `HSB_LINE_ADDR_BITS;
  localparam IDX_BITS = $clog2(SB_ENTRIES);
  localparam COUNT_BITS = $clog2(GROUP_LINES + 1);
  localparam RANK_BITS = 15;
  localparam LINE_DATA_BITS = `HSB_LINE_DATA_BITS;
  localparam integer ENTRY_TOTAL_WIDE = SB_ENTRIES;
  localparam integer GROUP_LIMIT_WIDE = GROUP_LINES;
  localparam [IDX_BITS:0] ENTRY_TOTAL = ENTRY_TOTAL_WIDE[IDX_BITS:0];
  localparam [COUNT_BITS-1:0] GROUP_LIMIT = GROUP_LIMIT_WIDE[COUNT_BITS-1:0];

  function automatic [IDX_BITS-1:0] encode;
    input [N-1:0] onehot;
    integer i;
    begin
      encode = {IDX_BITS{1'b0}};
      for (i = 0; i < N; i = i + 1) if (onehot[i]) encode = encode | i[IDX_BITS-1:0];
    end
  endfunction

  function automatic [IDX_BITS-1:0] select_index;
    input [N-1:0] onehot;
    input [N*IDX_BITS-1:0] values;
    integer i;
    begin
      select_index = {IDX_BITS{1'b0}};
      for (i = 0; i < N; i = i + 1)
      if (onehot[i]) select_index = select_index | values[i*IDX_BITS+:IDX_BITS];
    end
  endfunction

  `include "hsb_byte_mask.vh"

  // entry state
  reg  [               N-1:0] valid_reg;
  reg  [               N-1:0] sealed_reg;
  reg  [               N-1:0] bstart_reg;
  reg  [      N*IDX_BITS-1:0] first_reg;
  reg  [     N*LINE_BITS-1:0] line_reg;
  wire [N*LINE_DATA_BITS-1:0] entry_data;
  reg  [            N*64-1:0] mask_reg;
  reg  [             N*2-1:0] kind_reg;
  reg  [    N*EPOCH_BITS-1:0] epoch_reg;

  // the one amo that the sb can hold
  reg  [                 3:0] amo_op_reg;
  reg  [                 5:0] amo_offset_reg;
  reg  [                 1:0] amo_size_reg;
  reg  [                63:0] amo_operand_reg;

  // queue and region state
  reg  [        IDX_BITS-1:0] head_reg;
  reg  [        IDX_BITS-1:0] tail_reg;
  reg  [          IDX_BITS:0] count_reg;
  reg  [      COUNT_BITS-1:0] open_count_reg;
  reg  [        IDX_BITS-1:0] batch_start_reg;
  reg  [      COUNT_BITS-1:0] batch_count_reg;
  reg                         barrier_valid_reg;
  reg  [        IDX_BITS-1:0] barrier_reg;
  reg  [                15:0] timer_reg;
  reg                         above_reg;
  reg  [    8+EPOCH_BITS-1:0] config_reg;
  reg                         seal_request_reg;

  // accepted transfers waiting for the entry update
  reg  [           LANES-1:0] in_valid_reg;
  reg  [         2*LANES-1:0] in_kind_reg;
  reg  [         4*LANES-1:0] in_amo_op_reg;
  reg  [ LANES*LINE_BITS-1:0] in_line_reg;
  reg  [         6*LANES-1:0] in_offset_reg;
  reg  [         2*LANES-1:0] in_size_reg;
  reg  [         3*LANES-1:0] in_dword_reg;
  reg  [         8*LANES-1:0] in_bytes_reg;
  reg  [        64*LANES-1:0] in_data_reg;
  reg  [         N*LANES-1:0] in_line_hit_reg;
  reg  [         N*LANES-1:0] in_rank_hit_reg;
  reg  [  IDX_BITS*LANES-1:0] in_rank_index_reg;
  reg  [     LANES*LANES-1:0] in_fresh_line_reg;
  reg  [     LANES*LANES-1:0] in_fresh_rank_reg;
  reg                         in_pair_line_reg;
  reg                         in_pair_rank_reg;

  // entries created in the previous cycle
  reg  [           LANES-1:0] fresh_valid_reg;
  reg  [  IDX_BITS*LANES-1:0] fresh_index_reg;

  // lanes padded to two
  wire [           LANES-1:0] xfer_valid;
  wire [         2*LANES-1:0] xfer_kind;
  wire [         4*LANES-1:0] xfer_amo_op;
  wire [        48*LANES-1:0] xfer_addr;
  wire [         2*LANES-1:0] xfer_size;
  wire [        64*LANES-1:0] xfer_data;
  wire [           LANES-1:0] ready;
  wire [           LANES-1:0] merge;

  generate
    if (W == 1) begin : g_one_lane
      assign xfer_valid  = {1'b0, sq_sb_valid};
      assign xfer_kind   = {2'd0, sq_sb_kind};
      assign xfer_amo_op = {4'd0, sq_sb_amo_op};
      assign xfer_addr   = {48'd0, sq_sb_addr};
      assign xfer_size   = {2'd0, sq_sb_size};
      assign xfer_data   = {64'd0, sq_sb_data};
      assign sb_sq_ready = ready[0];
      assign sb_ev_merge = merge[0];
      // lane 1 is tied off in this build, so its merge flag is constant
      // verilator lint_off UNUSEDSIGNAL
      wire unused_merge = merge[1];
      // verilator lint_on UNUSEDSIGNAL
    end else begin : g_two_lanes
      assign xfer_valid  = sq_sb_valid;
      assign xfer_kind   = sq_sb_kind;
      assign xfer_amo_op = sq_sb_amo_op;
      assign xfer_addr   = sq_sb_addr;
      assign xfer_size   = sq_sb_size;
      assign xfer_data   = sq_sb_data;
      assign sb_sq_ready = ready;
      assign sb_ev_merge = merge;
    end
  endgenerate

  // mode decode
  wire mode_merge = cfg_mode == `HSB_MODE_GROUPS || cfg_mode == `HSB_MODE_YOUNGEST;
  wire mode_groups = cfg_mode == `HSB_MODE_GROUPS && !cfg_narrow;
  wire mode_youngest = mode_merge && !mode_groups;
  wire [RANK_BITS-1:0] rank_mask = ~({RANK_BITS{1'b1}} << cfg_rank_bits);
  wire [8+EPOCH_BITS-1:0] config_now = {cfg_mode, cfg_narrow, 1'b0, cfg_rank_bits, cfg_epoch};

  // per-entry views
  wire [N-1:0] line_entry;
  wire [N-1:0] open_entry;
  wire [N-1:0] mergeable;
  wire [N-1:0] amo_entry;
  wire [IDX_BITS-1:0] entry_age[0:N-1];
  wire [IDX_BITS-1:0] barrier_age = barrier_reg - head_reg;
  wire [N-1:0] youngest_entry = valid_reg & ({{(N - 1) {1'b0}}, 1'b1} << (tail_reg - 1'b1));

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_view
      wire [IDX_BITS-1:0] first_age = first_reg[entry*IDX_BITS+:IDX_BITS] - head_reg;
      assign entry_age[entry] = entry[IDX_BITS-1:0] - head_reg;
      assign line_entry[entry] = valid_reg[entry] && kind_reg[entry*2+:2] == `HSB_ITEM_GROUP;
      assign amo_entry[entry] = valid_reg[entry] && kind_reg[entry*2+:2] == `HSB_ITEM_AMO;
      assign open_entry[entry] = line_entry[entry] && !sealed_reg[entry];
      assign mergeable[entry] = open_entry[entry] && (!barrier_valid_reg || first_age > barrier_age);
    end
  endgenerate

  // transfer acceptance
  wire [IDX_BITS:0] in_flight = {{IDX_BITS{1'b0}}, in_valid_reg[0]} + {{IDX_BITS{1'b0}}, in_valid_reg[1]};
  wire [IDX_BITS:0] free_entries = ENTRY_TOTAL - count_reg - in_flight;
  assign ready[0] = !rst && free_entries != {(IDX_BITS + 1) {1'b0}};
  assign ready[1] = !rst && W > 1 && free_entries > {{IDX_BITS{1'b0}}, 1'b1};
  wire [LANES-1:0] accept = xfer_valid & ready;

  // stage-0 line and rank search of incoming stores, in hsb_sb_search
  wire [LANES*LINE_BITS-1:0] xfer_line;
  wire [N*LANES-1:0] xfer_line_hit;
  wire [N*LANES-1:0] xfer_rank_hit;
  wire [LANES*LANES-1:0] xfer_fresh_line;
  wire [LANES*LANES-1:0] xfer_fresh_rank;

  genvar lane;
  genvar other;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_xfer
      wire [LINE_BITS-1:0] line = xfer_addr[48*lane+6+:LINE_BITS];
      assign xfer_line[lane*LINE_BITS+:LINE_BITS] = line;
      for (other = 0; other < LANES; other = other + 1) begin : g_fresh
        wire [LINE_BITS-1:0] other_line = in_line_reg[other*LINE_BITS+:LINE_BITS];
        assign xfer_fresh_line[lane*LANES+other] = other_line == line;
        assign xfer_fresh_rank[lane*LANES+other] =
            ((other_line[RANK_BITS-1:0] ^ line[RANK_BITS-1:0]) & rank_mask) == {RANK_BITS{1'b0}};
      end
    end
  endgenerate

  integer lane_index;
  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= {LANES{1'b0}};
    end else begin
      in_valid_reg <= accept;
    end
    in_kind_reg <= xfer_kind;
    in_amo_op_reg <= xfer_amo_op;
    in_line_reg <= xfer_line;
    in_size_reg <= xfer_size;
    in_line_hit_reg <= xfer_line_hit;
    in_rank_hit_reg <= xfer_rank_hit;
    in_fresh_line_reg <= xfer_fresh_line;
    in_fresh_rank_reg <= xfer_fresh_rank;
    in_pair_line_reg <= xfer_line[LINE_BITS+:LINE_BITS] == xfer_line[0+:LINE_BITS];
    in_pair_rank_reg <= ((xfer_line[LINE_BITS+:RANK_BITS] ^ xfer_line[0+:RANK_BITS]) & rank_mask)
        == {RANK_BITS{1'b0}};
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      in_offset_reg[lane_index*6+:6] <= xfer_addr[48*lane_index+:6];
      in_rank_index_reg[lane_index*IDX_BITS+:IDX_BITS] <= encode(xfer_rank_hit[lane_index*N+:N]);
      // an amo or fence entry holds no store bytes, the amo operand stays unshifted
      if (xfer_kind[2*lane_index+:2] == `HSB_KIND_STORE) begin
        in_dword_reg[lane_index*3+:3] <= xfer_addr[48*lane_index+3+:3];
        in_bytes_reg[lane_index*8+:8] <= byte_mask(
            xfer_size[2*lane_index+:2], xfer_addr[48*lane_index+:3]
        );
        in_data_reg[lane_index*64+:64] <= xfer_data[64*lane_index+:64] <<
            {xfer_addr[48*lane_index+:3], 3'b000};
      end else begin
        in_dword_reg[lane_index*3+:3]  <= 3'd0;
        in_bytes_reg[lane_index*8+:8]  <= 8'h00;
        in_data_reg[lane_index*64+:64] <= xfer_data[64*lane_index+:64];
      end
    end
  end

  // stage-1 targets, corrected for the entries created in the previous cycle
  wire [N-1:0] line_target[0:LANES-1];
  wire [N-1:0] rank_target[0:LANES-1];
  wire [IDX_BITS-1:0] rank_index[0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_target
      wire [IDX_BITS-1:0] fresh0 = fresh_index_reg[0+:IDX_BITS];
      wire [IDX_BITS-1:0] fresh1 = fresh_index_reg[IDX_BITS+:IDX_BITS];
      wire line1 = fresh_valid_reg[1] && in_fresh_line_reg[lane*LANES+1];
      wire line0 = fresh_valid_reg[0] && in_fresh_line_reg[lane*LANES+0];
      wire rank1 = fresh_valid_reg[1] && in_fresh_rank_reg[lane*LANES+1];
      wire rank0 = fresh_valid_reg[0] && in_fresh_rank_reg[lane*LANES+0];
      assign line_target[lane] = line1 ? ({{(N - 1) {1'b0}}, 1'b1} << fresh1) :
          line0 ? ({{(N - 1) {1'b0}}, 1'b1} << fresh0) : (in_line_hit_reg[lane*N+:N] & valid_reg);
      assign rank_target[lane] = rank1 ? ({{(N - 1) {1'b0}}, 1'b1} << fresh1) :
          rank0 ? ({{(N - 1) {1'b0}}, 1'b1} << fresh0) : (in_rank_hit_reg[lane*N+:N] & valid_reg);
      assign rank_index[lane] = rank1 ? fresh1 : rank0 ? fresh0 :
          in_rank_index_reg[lane*IDX_BITS+:IDX_BITS];
    end
  endgenerate

  // seal requests that apply ahead of lane 0
  wire config_change = config_now != config_reg;
  wire timer_expired = open_count_reg != {COUNT_BITS{1'b0}} && timer_reg >= cfg_drain_timer;
  // occupancy seals once as it reaches the watermark, because a level trigger would
  // seal every store into its own group while the sb stays above it
  wire above_watermark = count_reg >= cfg_watermark;
  wire watermark_hit = above_watermark && !above_reg;
  wire region_full = open_count_reg >= GROUP_LIMIT;
  wire store0 = in_valid_reg[0] && in_kind_reg[1:0] == `HSB_KIND_STORE;
  wire item0 = in_valid_reg[0] && in_kind_reg[1:0] != `HSB_KIND_STORE;
  wire seal_early = cfg_seal_req || seal_request_reg || config_change || timer_expired ||
      watermark_hit || item0;

  // lane 0
  wire merge_ok0 = mode_groups ? |(line_target[0] & mergeable) :
      mode_youngest && |(line_target[0] & youngest_entry & open_entry);
  wire merge0 = store0 && !seal_early && merge_ok0;
  wire refuse0 = store0 && !seal_early && mode_merge && |(line_target[0] & open_entry) && !merge_ok0;
  // a full region is sealed only by a store that needs a new entry
  wire limit0 = store0 && !seal_early && !merge_ok0 && region_full;
  wire create0 = in_valid_reg[0] && !merge0;
  wire seal_a = seal_early || refuse0 || limit0;
  wire conflict0 = store0 && create0 && !seal_a && |(rank_target[0] & open_entry);
  wire [IDX_BITS-1:0] slot0 = tail_reg;
  wire [IDX_BITS-1:0] join0 = select_index(line_target[0], first_reg);
  wire [IDX_BITS-1:0] join0_age = join0 - head_reg;
  wire [IDX_BITS-1:0] rank0_age = rank_index[0] - head_reg;
  wire [COUNT_BITS-1:0] open_after0 = (seal_a ? {COUNT_BITS{1'b0}} : open_count_reg) +
      {{(COUNT_BITS - 1) {1'b0}}, store0 && create0};

  // lane 1, which may use the entry that lane 0 created or merged into
  wire store1 = in_valid_reg[1] && in_kind_reg[3:2] == `HSB_KIND_STORE;
  wire item1 = in_valid_reg[1] && in_kind_reg[3:2] != `HSB_KIND_STORE;
  wire pair1 = store0 && store1 && in_pair_line_reg;
  // after a lane 0 merge, lane 1's target may already sit in the group joined from join0
  wire [IDX_BITS-1:0] target1_first = select_index(line_target[1], first_reg);
  wire [IDX_BITS-1:0] target1_first_age = target1_first - head_reg;
  wire lane0_joined = merge0 && mode_groups && target1_first_age > join0_age;
  wire [IDX_BITS-1:0] join1 = lane0_joined ? join0 : target1_first;
  wire [IDX_BITS-1:0] join1_age = lane0_joined ? join0_age : target1_first_age;
  wire [IDX_BITS-1:0] rank1_age = rank_index[1] - head_reg;
  wire merge_ok1 = mode_groups && |(line_target[1] & mergeable) &&
      !(conflict0 && join1_age <= rank0_age);
  wire merge_pair1 = pair1 && mode_merge;
  wire merge_old1 = store1 && !pair1 && !seal_a && merge_ok1;
  wire merge1 = merge_pair1 || merge_old1;
  wire refuse1 = store1 && !pair1 && !seal_a && mode_merge && |(line_target[1] & open_entry) &&
      !merge_ok1;
  wire create1 = in_valid_reg[1] && !merge1;
  wire limit1 = store1 && create1 && open_after0 >= GROUP_LIMIT;
  // a configuration change also isolates lane 1, whose rank compare with lane 0 used the old modulus
  wire seal_b = create1 && (item1 || refuse1 || limit1 || config_change);
  wire [IDX_BITS-1:0] slot1 = tail_reg + {{(IDX_BITS - 1) {1'b0}}, create0};
  wire pair_conflict1 = store0 && create0 && store1 && create1 && in_pair_rank_reg && !seal_b;
  wire old_conflict1 = store1 && create1 && !seal_a && !seal_b && |(rank_target[1] & open_entry);
  wire conflict1 = pair_conflict1 || old_conflict1;
  wire [IDX_BITS-1:0] conflict1_index = pair_conflict1 ? slot0 : rank_index[1];
  wire [IDX_BITS-1:0] conflict1_age = pair_conflict1 ? (slot0 - head_reg) : rank1_age;
  wire [COUNT_BITS-1:0] open_after1 = (seal_b ? {COUNT_BITS{1'b0}} : open_after0) +
      {{(COUNT_BITS - 1) {1'b0}}, store1 && create1};
  assign merge = {merge1, merge0};

  // head item
  wire [N-1:0] boundary = ~valid_reg | ~sealed_reg | ~line_entry | bstart_reg;
  wire [  N:0] boundary_ring;
  generate
    for (entry = 0; entry <= N; entry = entry + 1) begin : g_ring
      wire [IDX_BITS-1:0] ring_index = head_reg + entry[IDX_BITS-1:0];
      assign boundary_ring[entry] = boundary[ring_index];
    end
  endgenerate
  reg [COUNT_BITS-1:0] group_length;
  reg [COUNT_BITS-1:0] next_length;
  wire head_valid = valid_reg[head_reg];
  wire head_sealed = sealed_reg[head_reg];
  wire [1:0] head_kind = kind_reg[head_reg*2+:2];
  wire head_line = head_kind == `HSB_ITEM_GROUP;
  wire [COUNT_BITS-1:0] item_length = head_line ? group_length : {{(COUNT_BITS - 1) {1'b0}}, 1'b1};
  wire [IDX_BITS:0] item_span = {{(IDX_BITS + 1 - COUNT_BITS) {1'b0}}, item_length};
  wire [IDX_BITS-1:0] next_head = head_reg + item_span[IDX_BITS-1:0];
  wire [N:0] next_ring = boundary_ring >> item_length;
  integer position;

  always @* begin
    group_length = GROUP_LIMIT;
    for (position = GROUP_LINES; position >= 1; position = position - 1)
    if (boundary_ring[position]) group_length = position[COUNT_BITS-1:0];
    next_length = GROUP_LIMIT;
    for (position = GROUP_LINES; position >= 1; position = position - 1)
    if (next_ring[position]) next_length = position[COUNT_BITS-1:0];
  end

  assign sb_grp_valid = head_valid && head_sealed;
  assign sb_grp_kind = head_kind;
  assign sb_grp_head = head_reg;
  assign sb_grp_count = head_line ? group_length :
      head_kind == `HSB_ITEM_AMO ? {{(COUNT_BITS - 1) {1'b0}}, 1'b1} : {COUNT_BITS{1'b0}};
  assign sb_grp_epoch = epoch_reg[head_reg*EPOCH_BITS+:EPOCH_BITS];
  // old-epoch entries
  wire [N-1:0] entry_old_epoch;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_old_epoch
      assign entry_old_epoch[entry] = valid_reg[entry] &&
          epoch_reg[entry*EPOCH_BITS+:EPOCH_BITS] != cfg_epoch;
    end
  endgenerate

  assign sb_old_epoch = |entry_old_epoch;
  assign sb_grp_next_valid = sb_grp_valid && line_entry[next_head] && sealed_reg[next_head];
  assign sb_grp_next_head = next_head;
  assign sb_grp_next_count = next_length;
  assign sb_grp_amo_op = amo_op_reg;
  assign sb_grp_amo_offset = amo_offset_reg;
  assign sb_grp_amo_size = amo_size_reg;
  assign sb_grp_amo_operand = amo_operand_reg;
  assign sb_entry_line = line_reg;

  wire [N-1:0] head_item;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_item
      assign head_item[entry] = grp_sb_done && {1'b0, entry_age[entry]} < item_span;
      assign sb_entry_full[entry] = &mask_reg[entry*64+:64];
    end
  endgenerate

  genvar port;
  generate
    for (port = 0; port < BULK_PORTS; port = port + 1) begin : g_read
      hsb_sb_read #(
          .SB_ENTRIES(SB_ENTRIES)
      ) u_read (
          .read_index(grp_sb_read_index[port*IDX_BITS+:IDX_BITS]),
          .entry_data(entry_data),
          .read_data (sb_grp_read_data[port*LINE_DATA_BITS+:LINE_DATA_BITS])
      );
    end
  endgenerate

  // control next state, lane 0 then lane 1
  reg [N-1:0] valid_next;
  reg [N-1:0] sealed_next;
  reg [N-1:0] bstart_next;
  reg [N*IDX_BITS-1:0] first_next;
  reg [IDX_BITS-1:0] batch_start_next;
  reg [COUNT_BITS-1:0] batch_count_next;
  reg barrier_valid_next;
  reg [IDX_BITS-1:0] barrier_next;
  reg [IDX_BITS-1:0] batch_age;
  reg join_batch;
  reg [N-1:0] created0;
  integer i;

  always @* begin
    valid_next = valid_reg & ~head_item;
    sealed_next = sealed_reg;
    bstart_next = bstart_reg;
    first_next = first_reg;
    batch_start_next = batch_start_reg;
    batch_count_next = batch_count_reg;
    barrier_valid_next = barrier_valid_reg;
    barrier_next = barrier_reg;
    created0 = {N{1'b0}};
    created0[slot0] = create0;
    join_batch = 1'b0;

    // seal ahead of lane 0
    if (seal_a) begin
      sealed_next = sealed_next | valid_reg;
      barrier_valid_next = 1'b0;
      batch_count_next = {COUNT_BITS{1'b0}};
    end

    // lane 0 merge joins the tentative groups from the target's first entry
    batch_age = batch_start_next - head_reg;
    if (merge0 && mode_groups) begin
      for (i = 0; i < N; i = i + 1)
      if (valid_reg[i] && entry_age[i] > join0_age) begin
        first_next[i*IDX_BITS+:IDX_BITS] = join0;
      end
      if (batch_age > join0_age) begin
        for (i = 0; i < N; i = i + 1)
        if (valid_reg[i] && entry_age[i] > join0_age) bstart_next[i] = 1'b0;
        bstart_next[join0] = 1'b1;
        batch_start_next   = join0;
        batch_count_next   = count_reg[COUNT_BITS-1:0] - join0_age[COUNT_BITS-1:0];
      end
    end

    // lane 0 creates an entry
    batch_age = batch_start_next - head_reg;
    if (create0) begin
      valid_next[slot0] = 1'b1;
      sealed_next[slot0] = item0;
      first_next[slot0*IDX_BITS+:IDX_BITS] = slot0;
      join_batch = store0 && mode_groups && batch_count_next != {COUNT_BITS{1'b0}} &&
          batch_count_next < GROUP_LIMIT && !(conflict0 && rank0_age >= batch_age);
      bstart_next[slot0] = !join_batch;
      if (join_batch) begin
        batch_count_next = batch_count_next + 1'b1;
      end else if (store0) begin
        batch_start_next = slot0;
        batch_count_next = {{(COUNT_BITS - 1) {1'b0}}, 1'b1};
      end
      if (conflict0 && (!barrier_valid_next || rank0_age > barrier_next - head_reg)) begin
        barrier_valid_next = 1'b1;
        barrier_next = rank_index[0];
      end
    end

    // seal ahead of lane 1
    if (seal_b) begin
      sealed_next = sealed_next | valid_reg | created0;
      barrier_valid_next = 1'b0;
      batch_count_next = {COUNT_BITS{1'b0}};
    end

    // lane 1 merge into an older entry joins lane 0's new entry too
    batch_age = batch_start_next - head_reg;
    if (merge_old1 && mode_groups) begin
      for (i = 0; i < N; i = i + 1)
      if ((valid_reg[i] || created0[i]) && entry_age[i] > join1_age) begin
        first_next[i*IDX_BITS+:IDX_BITS] = join1;
      end
      if (batch_age > join1_age) begin
        for (i = 0; i < N; i = i + 1)
        if ((valid_reg[i] || created0[i]) && entry_age[i] > join1_age) bstart_next[i] = 1'b0;
        bstart_next[join1] = 1'b1;
        batch_start_next = join1;
        batch_count_next = count_reg[COUNT_BITS-1:0] + {{(COUNT_BITS - 1) {1'b0}}, create0} -
            join1_age[COUNT_BITS-1:0];
      end
    end

    // lane 1 creates an entry
    batch_age = batch_start_next - head_reg;
    if (create1) begin
      valid_next[slot1] = 1'b1;
      sealed_next[slot1] = item1;
      first_next[slot1*IDX_BITS+:IDX_BITS] = slot1;
      join_batch = store1 && mode_groups && batch_count_next != {COUNT_BITS{1'b0}} &&
          batch_count_next < GROUP_LIMIT && !(conflict1 && conflict1_age >= batch_age);
      bstart_next[slot1] = !join_batch;
      if (join_batch) begin
        batch_count_next = batch_count_next + 1'b1;
      end else if (store1) begin
        batch_start_next = slot1;
        batch_count_next = {{(COUNT_BITS - 1) {1'b0}}, 1'b1};
      end
      if (conflict1 && (!barrier_valid_next || conflict1_age > barrier_next - head_reg)) begin
        barrier_valid_next = 1'b1;
        barrier_next = conflict1_index;
      end
    end
  end

  // queue pointers and sealing policy
  wire [IDX_BITS:0] created = {{IDX_BITS{1'b0}}, create0} + {{IDX_BITS{1'b0}}, create1};
  wire [IDX_BITS:0] freed = grp_sb_done ? item_span : {(IDX_BITS + 1) {1'b0}};
  wire region_restart = seal_a || seal_b || open_count_reg == {COUNT_BITS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {N{1'b0}};
      sealed_reg <= {N{1'b0}};
      bstart_reg <= {N{1'b0}};
      first_reg <= {(N * IDX_BITS) {1'b0}};
      head_reg <= {IDX_BITS{1'b0}};
      tail_reg <= {IDX_BITS{1'b0}};
      count_reg <= {(IDX_BITS + 1) {1'b0}};
      open_count_reg <= {COUNT_BITS{1'b0}};
      batch_start_reg <= {IDX_BITS{1'b0}};
      batch_count_reg <= {COUNT_BITS{1'b0}};
      barrier_valid_reg <= 1'b0;
      barrier_reg <= {IDX_BITS{1'b0}};
      timer_reg <= 16'd0;
      above_reg <= 1'b0;
      config_reg <= {(8 + EPOCH_BITS) {1'b0}};
      seal_request_reg <= 1'b0;
      fresh_valid_reg <= {LANES{1'b0}};
      fresh_index_reg <= {(IDX_BITS * LANES) {1'b0}};
    end else begin
      valid_reg <= valid_next;
      sealed_reg <= sealed_next;
      bstart_reg <= bstart_next;
      first_reg <= first_next;
      head_reg <= head_reg + freed[IDX_BITS-1:0];
      tail_reg <= tail_reg + created[IDX_BITS-1:0];
      count_reg <= count_reg + created - freed;
      open_count_reg <= open_after1;
      batch_start_reg <= batch_start_next;
      batch_count_reg <= batch_count_next;
      barrier_valid_reg <= barrier_valid_next;
      barrier_reg <= barrier_next;
      if (open_after1 == {COUNT_BITS{1'b0}}) timer_reg <= 16'd0;
      else if (region_restart) timer_reg <= 16'd1;
      else if (timer_reg != 16'hffff) timer_reg <= timer_reg + 16'd1;
      above_reg <= above_watermark;
      config_reg <= config_now;
      seal_request_reg <= fwd_sb_seal;
      fresh_valid_reg <= {store1 && create1, store0 && create0};
      fresh_index_reg <= {slot1, slot0};
    end
  end

  // entry data, written by the two lanes and the lock-time merge
  wire [ 63:0] lane_bytes0 = {56'd0, in_bytes_reg[7:0]} << {in_dword_reg[2:0], 3'b000};
  wire [ 63:0] lane_bytes1 = {56'd0, in_bytes_reg[15:8]} << {in_dword_reg[5:3], 3'b000};
  wire [N-1:0] lane1_target = merge_pair1 ? (merge0 ? line_target[0] : created0) : line_target[1];

  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      wire new0 = create0 && slot0 == entry;
      wire new1 = create1 && slot1 == entry;
      wire write0 = new0 || (merge0 && line_target[0][entry]);
      wire write1 = new1 || (merge1 && lane1_target[entry]);
      wire fill = grp_sb_merge_valid && grp_sb_merge_index == entry;
      wire [63:0] old_mask = mask_reg[entry*64+:64];

      hsb_sb_line u_line (
          .clk        (clk),
          .write0     (write0),
          .write1     (write1),
          .fill       (fill),
          .lane_bytes0(lane_bytes0),
          .lane_bytes1(lane_bytes1),
          .lane_data  (in_data_reg),
          .stored_mask(old_mask),
          .fill_data  (grp_sb_merge_data),
          .line_data  (entry_data[entry*LINE_DATA_BITS+:LINE_DATA_BITS])
      );

      always @(posedge clk) begin
        if (new0) begin
          line_reg[entry*LINE_BITS+:LINE_BITS] <= in_line_reg[0+:LINE_BITS];
          kind_reg[entry*2+:2] <= in_kind_reg[1:0] == `HSB_KIND_STORE ? `HSB_ITEM_GROUP :
              in_kind_reg[1:0] == `HSB_KIND_AMO ? `HSB_ITEM_AMO : `HSB_ITEM_FENCE;
          epoch_reg[entry*EPOCH_BITS+:EPOCH_BITS] <= cfg_epoch;
        end
        if (new1) begin
          line_reg[entry*LINE_BITS+:LINE_BITS] <= in_line_reg[LINE_BITS+:LINE_BITS];
          kind_reg[entry*2+:2] <= in_kind_reg[3:2] == `HSB_KIND_STORE ? `HSB_ITEM_GROUP :
              in_kind_reg[3:2] == `HSB_KIND_AMO ? `HSB_ITEM_AMO : `HSB_ITEM_FENCE;
          epoch_reg[entry*EPOCH_BITS+:EPOCH_BITS] <= cfg_epoch;
        end
        if (fill && line_entry[entry]) mask_reg[entry*64+:64] <= {64{1'b1}};
        else if (new0 || new1)
          mask_reg[entry*64+:64] <= (write0 ? lane_bytes0 : 64'd0) | (write1 ? lane_bytes1 : 64'd0);
        else if (write0 || write1)
          mask_reg[entry*64+:64] <= old_mask | (write0 ? lane_bytes0 : 64'd0) |
              (write1 ? lane_bytes1 : 64'd0);
      end
    end
  endgenerate

  // amo operation, at most one committed amo waits for its response
  wire amo0 = in_valid_reg[0] && in_kind_reg[1:0] == `HSB_KIND_AMO;
  wire amo1 = in_valid_reg[1] && in_kind_reg[3:2] == `HSB_KIND_AMO;

  always @(posedge clk) begin
    if (amo1) begin
      amo_op_reg      <= in_amo_op_reg[7:4];
      amo_offset_reg  <= in_offset_reg[11:6];
      amo_size_reg    <= in_size_reg[3:2];
      amo_operand_reg <= in_data_reg[127:64];
    end else if (amo0) begin
      amo_op_reg      <= in_amo_op_reg[3:0];
      amo_offset_reg  <= in_offset_reg[5:0];
      amo_size_reg    <= in_size_reg[1:0];
      amo_operand_reg <= in_data_reg[63:0];
    end
  end

  // entry searches, forwarding results one cycle later
  reg amo_pending_reg;

  hsb_sb_search #(
      .SB_ENTRIES(SB_ENTRIES),
      .LOAD_PORTS(LOAD_PORTS)
  ) u_search (
      .clk         (clk),
      .rst         (rst),
      .fwd_sb_valid(fwd_sb_valid),
      .fwd_sb_addr (fwd_sb_addr),
      .fwd_sb_size (fwd_sb_size),
      .sb_fwd_mask (sb_fwd_mask),
      .sb_fwd_data (sb_fwd_data),
      .entry_search(line_entry),
      .entry_line  (line_reg),
      .entry_mask  (mask_reg),
      .entry_data  (entry_data),
      .tail        (tail_reg),
      .store_line  (xfer_line),
      .rank_mask   (rank_mask),
      .store_hit   (xfer_line_hit),
      .rank_hit    (xfer_rank_hit),
      .lane_store  ({store1, store0}),
      .lane_line   (in_line_reg),
      .lane_dword  (in_dword_reg),
      .lane_bytes  (in_bytes_reg),
      .lane_data   (in_data_reg)
  );

  always @(posedge clk) begin
    if (rst) begin
      amo_pending_reg <= 1'b0;
    end else begin
      amo_pending_reg <= |amo_entry || amo0 || amo1;
    end
  end

  assign sb_fwd_amo_pending = amo_pending_reg;

endmodule
