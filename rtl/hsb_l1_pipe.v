`include "hsb_defs.vh"

module hsb_l1_pipe #(
    parameter L1_SETS       = 128,
    parameter L1_WAYS       = 8,
    parameter MSHRS         = 16,
    parameter GROUP_LINES   = 16,
    parameter WB_BUFFERS    = 8,
    parameter SNOOP_ID_BITS = 8,
    parameter LINE_BITS     = `HSB_LINE_ADDR_BITS,
    parameter SET_BITS      = $clog2(L1_SETS),
    parameter WAY_BITS      = $clog2(L1_WAYS),
    parameter MSHR_ID_BITS  = $clog2(MSHRS),
    parameter SLOT_BITS     = $clog2(GROUP_LINES),
    parameter WB_IDX_BITS   = $clog2(WB_BUFFERS),
    parameter ROW_BITS      = L1_WAYS * (LINE_BITS - SET_BITS)
) (
    input wire               clk,
    input wire               rst,
    input wire [L1_WAYS-1:0] cfg_way_enable,
    input wire [L1_WAYS-1:0] cfg_fill_enable,
    input wire               cfg_old_epoch,

    // snoops
    input  wire                     snp_l1_valid,
    input  wire                     snp_l1_replay,
    input  wire [              1:0] snp_l1_opcode,
    input  wire [    LINE_BITS-1:0] snp_l1_line,
    input  wire [SNOOP_ID_BITS-1:0] snp_l1_id,
    input  wire [    SLOT_BITS-1:0] snp_l1_slot,
    output wire                     l1_snp_ready,
    output wire                     l1_snp_res_valid,
    output reg  [              1:0] l1_snp_res_action,
    output reg                      l1_snp_res_state,
    output reg                      l1_snp_res_replay,
    output reg  [SNOOP_ID_BITS-1:0] l1_snp_res_id,
    output reg  [              1:0] l1_snp_res_opcode,
    output reg  [    LINE_BITS-1:0] l1_snp_res_line,
    output reg  [    SLOT_BITS-1:0] l1_snp_res_slot,

    // fills
    input  wire                           mshr_l1_fill_valid,
    input  wire [       MSHR_ID_BITS-1:0] mshr_l1_fill_id,
    input  wire [          LINE_BITS-1:0] mshr_l1_fill_line,
    input  wire                           mshr_l1_fill_state,
    input  wire                           mshr_l1_fill_lock,
    input  wire                           mshr_l1_fill_dataless,
    input  wire                           mshr_l1_fill_pinned,
    input  wire                           mshr_l1_fill_prefetch,
    input  wire [           WAY_BITS-1:0] mshr_l1_fill_way,
    input  wire [          SLOT_BITS-1:0] mshr_l1_fill_slot,
    input  wire                           mshr_l1_fill_wb_valid,
    input  wire [        WB_IDX_BITS-1:0] mshr_l1_fill_wb_index,
    input  wire [`HSB_LINE_DATA_BITS-1:0] mshr_l1_fill_data,
    output wire                           l1_mshr_fill_ready,
    output wire                           l1_mshr_fill_done_valid,
    output reg  [       MSHR_ID_BITS-1:0] l1_mshr_fill_done_id,
    output reg                            l1_mshr_fill_done_alloc,
    output reg                            l1_mshr_fill_done_victim,
    output reg  [          LINE_BITS-1:0] l1_mshr_fill_done_victim_line,

    // write-back buffers
    input  wire [          WB_BUFFERS-1:0] mshr_wb_valid,
    input  wire [WB_BUFFERS*LINE_BITS-1:0] mshr_wb_line,
    output wire                            l1_mshr_wb_take_valid,
    output wire [         WB_IDX_BITS-1:0] l1_mshr_wb_take_index,
    output wire [       SNOOP_ID_BITS-1:0] l1_mshr_wb_take_id,

    // way walk
    input  wire                   walk_valid,
    input  wire [   SET_BITS-1:0] walk_set,
    input  wire [   WAY_BITS-1:0] walk_way,
    input  wire                   walk_buffer,
    input  wire [WB_IDX_BITS-1:0] walk_wb_index,
    output wire                   walk_take,
    output wire                   walk_in_flight,
    output wire                   walk_revisit_valid,
    output wire [   SET_BITS-1:0] walk_revisit_set,
    input  wire                   walk_release_valid,
    input  wire [WB_IDX_BITS-1:0] walk_release_index,
    output wire                   l1_mshr_walk_res_valid,
    output wire [WB_IDX_BITS-1:0] l1_mshr_walk_res_index,
    output wire                   l1_mshr_walk_res_victim,
    output wire [  LINE_BITS-1:0] l1_mshr_walk_res_line,

    // group sequencer requests
    input  wire                 grp_l1_valid,
    input  wire [          1:0] grp_l1_op,
    input  wire [LINE_BITS-1:0] grp_l1_line,
    input  wire [SLOT_BITS-1:0] grp_l1_slot,
    input  wire                 grp_l1_need_data,
    input  wire                 grp_l1_pass,
    output wire                 l1_grp_ready,
    output wire                 l1_grp_res_valid,
    output reg  [          2:0] l1_grp_res_code,
    output reg  [SLOT_BITS-1:0] l1_grp_res_slot,
    output reg  [ WAY_BITS-1:0] l1_grp_res_way,
    output reg                  l1_grp_res_pass,

    // read data, notices, events
    output wire                           l1_rdata_valid,
    output wire [                    1:0] l1_rdata_dest,
    output wire [                    7:0] l1_rdata_tag,
    output wire [`HSB_LINE_DATA_BITS-1:0] l1_rdata,
    output wire                           l1_notice_valid,
    output wire [          LINE_BITS-1:0] l1_notice_line,
    output reg                            l1_ev_lock,
    output reg                            l1_err,

    // maintenance tag copy
    output wire                tag_read_valid,
    output wire [SET_BITS-1:0] tag_read_set,
    input  wire [ROW_BITS-1:0] tag_read_row,
    output wire                tag_write_valid,
    output wire [SET_BITS-1:0] tag_write_set,
    output reg  [ROW_BITS-1:0] tag_write_row,

    // state, lock and pin flops
    input  wire [2*L1_SETS*L1_WAYS-1:0] state_vec,
    input  wire [  L1_SETS*L1_WAYS-1:0] lock_vec,
    input  wire [  L1_SETS*L1_WAYS-1:0] pin_vec,
    output wire                         update_valid,
    output wire [         SET_BITS-1:0] update_set,
    output wire [         WAY_BITS-1:0] update_way,
    output wire                         update_state_write,
    output wire [                  1:0] update_state,
    output wire                         update_lock,
    output wire                         update_pin_set,
    output wire                         update_pin_clear,

    // replacement
    output wire [ L1_WAYS-1:0] repl_candidate,
    output wire [ L1_WAYS-1:0] repl_invalid,
    input  wire [ L1_WAYS-1:0] head_guard,
    input  wire [WAY_BITS-1:0] repl_way,
    input  wire                repl_found,
    output wire                touch_valid,
    output wire [WAY_BITS-1:0] touch_way,

    // data banks
    output wire                           maint_valid,
    output wire                           maint_write,
    output wire [           SET_BITS-1:0] maint_set,
    output wire [           WAY_BITS-1:0] maint_way,
    output wire [`HSB_LINE_DATA_BITS-1:0] maint_wdata,
    input  wire [`HSB_LINE_DATA_BITS-1:0] maint_rdata
);

  localparam TAG_BITS = LINE_BITS - SET_BITS;
  localparam RDATA_TAG_BITS = 8;
  localparam OP_SNOOP = 2'd0;
  localparam OP_FILL = 2'd1;
  localparam OP_GROUP = 2'd2;
  localparam OP_WALK = 2'd3;

  // m0 issue: snoop, then fill or walk step in turn, then group request
  wire                           issue_hold;
  wire                           walk_ahead;
  wire                           snoop_take;
  wire                           fill_take;
  wire                           group_take;
  wire                           m0_valid;
  wire [                    1:0] m0_op;
  wire [          LINE_BITS-1:0] m0_line;
  wire [          SLOT_BITS-1:0] m0_slot;

  // m1 stage
  reg                            m1_valid_reg;
  reg  [                    1:0] m1_op_reg;
  reg  [          LINE_BITS-1:0] m1_line_reg;
  reg  [          SLOT_BITS-1:0] m1_slot_reg;
  reg                            m1_replay_reg;
  reg  [                    1:0] m1_snoop_op_reg;
  reg  [      SNOOP_ID_BITS-1:0] m1_snoop_id_reg;
  reg  [       MSHR_ID_BITS-1:0] m1_fill_id_reg;
  reg                            m1_fill_state_reg;
  reg                            m1_fill_lock_reg;
  reg                            m1_fill_dataless_reg;
  reg                            m1_fill_pinned_reg;
  reg                            m1_fill_prefetch_reg;
  reg  [           WAY_BITS-1:0] m1_fill_way_reg;
  reg  [        WB_IDX_BITS-1:0] m1_wb_index_reg;
  reg                            m1_fill_buffer_reg;
  reg  [           WAY_BITS-1:0] m1_walk_way_reg;
  reg                            m1_walk_buffer_reg;
  reg  [                    1:0] m1_group_op_reg;
  reg                            m1_need_data_reg;
  reg                            m1_pass_reg;
  reg  [`HSB_LINE_DATA_BITS-1:0] fill_data_reg;

  // lock squash
  reg                            squash_valid_reg;
  reg                            squash_pass_reg;
  reg                            walk_first_reg;

  // m2 stage
  reg                            m2_snoop_reg;
  reg                            m2_fill_reg;
  reg                            m2_group_reg;
  reg                            m2_read_reg;
  reg                            m2_write_reg;
  reg  [           SET_BITS-1:0] m2_set_reg;
  reg  [           WAY_BITS-1:0] m2_way_reg;
  reg                            m2_out_reg;
  reg  [                    1:0] m2_out_dest_reg;
  reg  [     RDATA_TAG_BITS-1:0] m2_out_tag_reg;
  reg                            m2_out_ram_reg;
  reg                            m2_late_merge_reg;
  reg  [     RDATA_TAG_BITS-1:0] m2_merge_tag_reg;
  reg                            m2_victim_reg;
  reg  [          LINE_BITS-1:0] m2_victim_line_reg;
  reg  [        WB_IDX_BITS-1:0] m2_wb_index_reg;
  reg                            m2_walk_reg;
  reg                            m2_walk_buffer_reg;
  reg                            m2_walk_victim_reg;

  // m3 stage and the spare output slot behind a fill
  reg                            m3_write_reg;
  reg  [           SET_BITS-1:0] m3_set_reg;
  reg  [           WAY_BITS-1:0] m3_way_reg;
  reg                            m3_out_reg;
  reg  [                    1:0] m3_out_dest_reg;
  reg  [     RDATA_TAG_BITS-1:0] m3_out_tag_reg;
  reg                            m3_out_ram_reg;
  reg                            m3_late_merge_reg;
  reg  [     RDATA_TAG_BITS-1:0] m3_merge_tag_reg;
  reg                            m3_victim_reg;
  reg  [          LINE_BITS-1:0] m3_victim_line_reg;
  reg  [        WB_IDX_BITS-1:0] m3_wb_index_reg;
  reg                            m3_walk_reg;
  reg                            m4_merge_reg;
  reg  [     RDATA_TAG_BITS-1:0] m4_merge_tag_reg;
  reg  [`HSB_LINE_DATA_BITS-1:0] fill_data_m3_reg;

  // A walk step that lost a slot to a fill goes ahead of the next fill, so fills and the
  // walk share what snoops leave.
  assign issue_hold = m1_valid_reg & (m1_op_reg == OP_FILL);
  assign walk_ahead = walk_valid & walk_first_reg;
  assign l1_snp_ready = ~rst & ~issue_hold;
  assign l1_mshr_fill_ready = ~rst & ~issue_hold & ~snp_l1_valid & ~walk_ahead;
  assign walk_take = walk_valid & ~rst & ~issue_hold & ~snp_l1_valid
      & (walk_first_reg | ~mshr_l1_fill_valid);
  assign l1_grp_ready = ~rst & ~issue_hold & ~snp_l1_valid & ~mshr_l1_fill_valid & ~walk_valid;

  assign snoop_take = snp_l1_valid & l1_snp_ready;
  assign fill_take = mshr_l1_fill_valid & l1_mshr_fill_ready;
  assign group_take = grp_l1_valid & l1_grp_ready;
  assign m0_valid = snoop_take | fill_take | walk_take | group_take;
  assign m0_op = snp_l1_valid ? OP_SNOOP : fill_take ? OP_FILL : walk_take ? OP_WALK : OP_GROUP;
  assign m0_line            = snp_l1_valid ? snp_l1_line :
                              fill_take ? mshr_l1_fill_line :
                              walk_take ? {{(LINE_BITS - SET_BITS) {1'b0}}, walk_set} : grp_l1_line;
  assign m0_slot = snp_l1_valid ? snp_l1_slot : fill_take ? mshr_l1_fill_slot : grp_l1_slot;

  assign tag_read_valid = m0_valid;
  assign tag_read_set = m0_line[SET_BITS-1:0];

  always @(posedge clk) begin
    if (rst) begin
      m1_valid_reg <= 1'b0;
    end else begin
      m1_valid_reg <= m0_valid;
    end
  end

  always @(posedge clk) begin
    if (m0_valid) begin
      m1_op_reg            <= m0_op;
      m1_line_reg          <= m0_line;
      m1_slot_reg          <= m0_slot;
      m1_replay_reg        <= snp_l1_replay;
      m1_snoop_op_reg      <= snp_l1_opcode;
      m1_snoop_id_reg      <= snp_l1_id;
      m1_fill_id_reg       <= mshr_l1_fill_id;
      m1_fill_state_reg    <= mshr_l1_fill_state;
      m1_fill_lock_reg     <= mshr_l1_fill_lock;
      m1_fill_dataless_reg <= mshr_l1_fill_dataless;
      m1_fill_pinned_reg   <= mshr_l1_fill_pinned;
      m1_fill_prefetch_reg <= mshr_l1_fill_prefetch;
      m1_fill_way_reg      <= mshr_l1_fill_way;
      m1_wb_index_reg      <= walk_take ? walk_wb_index : mshr_l1_fill_wb_index;
      m1_fill_buffer_reg   <= mshr_l1_fill_wb_valid;
      m1_walk_way_reg      <= walk_way;
      m1_walk_buffer_reg   <= walk_buffer;
      m1_group_op_reg      <= grp_l1_op;
      m1_need_data_reg     <= grp_l1_need_data;
      m1_pass_reg          <= grp_l1_pass;
    end
    if (fill_take) begin
      fill_data_reg <= mshr_l1_fill_data;
    end
  end

  // m1 lookup
  wire    [ SET_BITS-1:0] m1_set = m1_line_reg[SET_BITS-1:0];
  wire    [ TAG_BITS-1:0] m1_tag = m1_line_reg[LINE_BITS-1:SET_BITS];
  wire    [2*L1_WAYS-1:0] set_state = state_vec[m1_set*2*L1_WAYS+:2*L1_WAYS];
  wire    [  L1_WAYS-1:0] set_lock = lock_vec[m1_set*L1_WAYS+:L1_WAYS];
  wire    [  L1_WAYS-1:0] set_pin = pin_vec[m1_set*L1_WAYS+:L1_WAYS];
  reg     [  L1_WAYS-1:0] way_valid;
  reg     [  L1_WAYS-1:0] way_owned;
  reg     [  L1_WAYS-1:0] way_dirty;
  reg     [  L1_WAYS-1:0] match;
  reg     [ WAY_BITS-1:0] hit_way;
  integer                 way;

  always @* begin
    hit_way = {WAY_BITS{1'b0}};
    for (way = 0; way < L1_WAYS; way = way + 1) begin
      way_valid[way] = set_state[2*way+:2] != `HSB_ST_I;
      way_owned[way] = set_state[2*way+1];
      way_dirty[way] = set_state[2*way+:2] == `HSB_ST_M;
      match[way] = way_valid[way] && tag_read_row[way*TAG_BITS+:TAG_BITS] == m1_tag;
      if (match[way]) begin
        hit_way = hit_way | way[WAY_BITS-1:0];
      end
    end
  end

  wire hit = |match;
  wire hit_owned = |(match & way_owned);
  wire hit_dirty = |(match & way_dirty);
  wire hit_locked = |(match & set_lock);

  wire is_snoop = m1_valid_reg & (m1_op_reg == OP_SNOOP);
  wire is_fill = m1_valid_reg & (m1_op_reg == OP_FILL);
  wire is_group = m1_valid_reg & (m1_op_reg == OP_GROUP);
  wire is_walk = m1_valid_reg & (m1_op_reg == OP_WALK);

  // a fill without a write-back buffer may only take a clean or invalid way
  wire [L1_WAYS-1:0] way_free = ~set_lock & ~set_pin & ~(way_dirty &{L1_WAYS{~m1_fill_buffer_reg}});
  wire [L1_WAYS-1:0] prefetch_guard = m1_fill_prefetch_reg ? head_guard & way_valid : {L1_WAYS{1'b0}};
  wire [L1_WAYS-1:0] way_leaving = cfg_way_enable & ~cfg_fill_enable;

  // An old-epoch ordered fill may take the way being disabled when every other enabled way
  // of the set is locked or pinned, because its group may hold one line in each of them.
  wire old_fill_cornered = m1_fill_lock_reg & cfg_old_epoch
      & ((cfg_fill_enable & ~set_lock & ~set_pin) == {L1_WAYS{1'b0}});
  wire [L1_WAYS-1:0] exception_ways = old_fill_cornered ? way_leaving : {L1_WAYS{1'b0}};

  assign repl_candidate = (cfg_fill_enable | exception_ways) & way_free & ~prefetch_guard;
  assign repl_invalid   = ~way_valid;

  // snoop decision
  wire snoop_shared = m1_snoop_op_reg == `HSB_SNP_SHARED;
  wire snoop_prefetch = m1_snoop_op_reg == `HSB_SNP_UNIQUE_PREFETCH;
  wire snoop_acts = is_snoop & hit & ~hit_locked;
  wire snoop_reads = snoop_acts & hit_dirty;
  wire snoop_notice = snoop_acts & ~snoop_shared;
  reg [WB_BUFFERS-1:0] buffer_match;
  reg [WB_IDX_BITS-1:0] buffer_index;
  integer buffer;

  // the buffer of a dirty victim in m2 or m3 may not show in mshr_wb_valid yet
  wire fill_victim_match = m3_victim_reg & (m3_victim_line_reg == m1_line_reg);
  wire walk_victim_match = m2_walk_victim_reg & (m2_victim_line_reg == m1_line_reg);
  wire victim_match = fill_victim_match | walk_victim_match;

  always @* begin
    buffer_index = fill_victim_match ? m3_wb_index_reg :
        walk_victim_match ? m2_wb_index_reg : {WB_IDX_BITS{1'b0}};
    for (buffer = 0; buffer < WB_BUFFERS; buffer = buffer + 1) begin
      buffer_match[buffer] = mshr_wb_valid[buffer] &&
          mshr_wb_line[buffer*LINE_BITS+:LINE_BITS] == m1_line_reg;
      if (buffer_match[buffer]) begin
        buffer_index = buffer_index | buffer[WB_IDX_BITS-1:0];
      end
    end
  end

  wire snoop_take_buffer = is_snoop & ~hit & ((|buffer_match) | victim_match);
  reg [1:0] snoop_action;

  always @* begin
    if (hit && hit_locked) begin
      snoop_action = snoop_prefetch ? `HSB_SACT_NACK : `HSB_SACT_PARK;
    end else if (hit_dirty || (!hit && ((|buffer_match) || victim_match))) begin
      snoop_action = `HSB_SACT_RESP_DATA;
    end else begin
      snoop_action = `HSB_SACT_RESP;
    end
  end

  assign l1_mshr_wb_take_valid = ~rst & snoop_take_buffer;
  assign l1_mshr_wb_take_index = buffer_index;
  assign l1_mshr_wb_take_id    = m1_snoop_id_reg;

  // fill decision
  // a pinned way that is being disabled is left unless the exception holds
  wire pin_usable = m1_fill_pinned_reg
      & (cfg_fill_enable[m1_fill_way_reg] | exception_ways[m1_fill_way_reg]);
  wire fill_alloc = m1_fill_dataless_reg ? hit : (hit | pin_usable | repl_found);
  wire [WAY_BITS-1:0] fill_way = hit ? hit_way : pin_usable ? m1_fill_way_reg : repl_way;
  wire fill_new_tag = is_fill & fill_alloc & ~hit;
  wire fill_evict = fill_new_tag & way_valid[fill_way];
  wire fill_victim = fill_evict & way_dirty[fill_way];
  wire fill_locks = is_fill & fill_alloc & m1_fill_lock_reg;
  wire fill_reports = is_fill & m1_fill_lock_reg;

  // No request for data is open while the line is dirty or locked here, so a data grant that
  // finds it so raises the error. The copy and its state stay and the grant data is dropped, and
  // a locked install merges the copy, as a dataless grant does.
  wire fill_keep = hit & (hit_dirty | hit_locked);
  wire fill_writes = is_fill & fill_alloc & ~m1_fill_dataless_reg & ~fill_keep;
  wire fill_copy = m1_fill_dataless_reg | fill_keep;
  wire fill_reads = fill_victim | (fill_locks & fill_copy);
  wire fill_late_merge = fill_locks & ~m1_fill_dataless_reg & fill_victim;
  wire [LINE_BITS-1:0] victim_line = {tag_read_row[fill_way*TAG_BITS+:TAG_BITS], m1_set};
  wire [1:0] fill_install_state =
      (m1_fill_lock_reg || m1_fill_state_reg == `HSB_GRANT_E) ? `HSB_ST_E : `HSB_ST_S;

  always @* begin
    tag_write_row = tag_read_row;
    if (fill_new_tag) begin
      tag_write_row[fill_way*TAG_BITS+:TAG_BITS] = m1_tag;
    end
  end

  assign tag_write_valid = is_fill;
  assign tag_write_set   = m1_set;

  // group request decision
  wire group_lock = m1_group_op_reg == `HSB_GOP_LOCK;
  wire squashed = group_lock & squash_valid_reg & (m1_pass_reg == squash_pass_reg);
  wire lock_taken = is_group & group_lock & ~squashed & hit_owned;
  wire lock_failed = is_group & group_lock & ~squashed & ~hit_owned;
  wire lock_reads = lock_taken & m1_need_data_reg;
  reg [2:0] group_code;

  always @* begin
    if (!group_lock) begin
      group_code = hit_owned ? `HSB_GRES_OWNED : `HSB_GRES_NOT_OWNED;
    end else if (squashed) begin
      group_code = `HSB_GRES_SQUASHED;
    end else if (hit_owned) begin
      group_code = `HSB_GRES_LOCKED;
    end else if (hit) begin
      group_code = `HSB_GRES_FAIL_S;
    end else begin
      group_code = `HSB_GRES_FAIL_I;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      squash_valid_reg <= 1'b0;
      squash_pass_reg  <= 1'b0;
    end else if (is_group && group_lock && !squashed) begin
      squash_valid_reg <= ~hit_owned;
      squash_pass_reg  <= m1_pass_reg;
    end
  end

  // walk step, which passes over a locked or pinned line and has its set visited again
  wire [1:0] walk_state = set_state[2*m1_walk_way_reg+:2];
  wire walk_held = set_lock[m1_walk_way_reg] | set_pin[m1_walk_way_reg];
  wire walk_acts = is_walk & (walk_state != `HSB_ST_I) & ~walk_held;
  wire walk_victim = walk_acts & (walk_state == `HSB_ST_M);
  wire walk_passes = is_walk & (walk_state != `HSB_ST_I) & walk_held;
  wire [LINE_BITS-1:0] walk_line = {tag_read_row[m1_walk_way_reg*TAG_BITS+:TAG_BITS], m1_set};
  wire fill_leaving = is_fill & fill_alloc & way_leaving[fill_way];

  assign walk_revisit_valid = walk_passes | fill_leaving;
  assign walk_revisit_set = m1_set;

  // state, lock, pin and replacement updates
  assign update_valid = m1_valid_reg;
  assign update_set = m1_set;
  assign update_way = is_fill ? fill_way : is_walk ? m1_walk_way_reg : hit_way;
  assign update_state_write = snoop_acts | (is_fill & fill_alloc & ~fill_keep) | walk_acts;
  assign update_state       = is_fill ? fill_install_state :
      (is_snoop & snoop_shared) ? `HSB_ST_S : `HSB_ST_I;
  assign update_lock = lock_taken | fill_locks;
  assign update_pin_set = lock_failed & hit;
  assign update_pin_clear = is_fill & fill_alloc & (m1_fill_lock_reg | m1_fill_pinned_reg);
  assign touch_valid = (is_fill & fill_alloc) | (is_group & ~squashed & hit);
  assign touch_way = update_way;

  // notices
  // The notice is decided in M1 but leaves from a register in M2, to keep the victim choice off
  // the miss acceptance path. A load that read the line in M1 is still in S1 or S2 when it arrives.
  wire notice_now = snoop_notice | fill_evict | (is_fill & ~fill_alloc) | walk_acts;
  wire [LINE_BITS-1:0] notice_line_now = fill_evict ? victim_line : is_walk ? walk_line : m1_line_reg;
  reg notice_valid_reg;
  reg [LINE_BITS-1:0] notice_line_reg;

  always @(posedge clk) begin
    if (rst) notice_valid_reg <= 1'b0;
    else notice_valid_reg <= notice_now;
    notice_line_reg <= notice_line_now;
  end

  assign l1_notice_valid = notice_valid_reg;
  assign l1_notice_line  = notice_line_reg;

  // m2 results
  reg [RDATA_TAG_BITS-1:0] snoop_tag;
  reg [RDATA_TAG_BITS-1:0] victim_tag;
  reg [RDATA_TAG_BITS-1:0] slot_tag;

  // read data tags, zero-extended
  always @* begin
    snoop_tag                    = {RDATA_TAG_BITS{1'b0}};
    victim_tag                   = {RDATA_TAG_BITS{1'b0}};
    slot_tag                     = {RDATA_TAG_BITS{1'b0}};
    snoop_tag[SNOOP_ID_BITS-1:0] = m1_snoop_id_reg;
    victim_tag[WB_IDX_BITS-1:0]  = m1_wb_index_reg;
    slot_tag[SLOT_BITS-1:0]      = m1_slot_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      m2_snoop_reg       <= 1'b0;
      m2_fill_reg        <= 1'b0;
      m2_group_reg       <= 1'b0;
      m2_read_reg        <= 1'b0;
      m2_write_reg       <= 1'b0;
      m2_out_reg         <= 1'b0;
      m2_late_merge_reg  <= 1'b0;
      m2_victim_reg      <= 1'b0;
      m2_walk_reg        <= 1'b0;
      m2_walk_victim_reg <= 1'b0;
    end else begin
      m2_snoop_reg <= is_snoop;
      m2_fill_reg <= is_fill;
      m2_group_reg <= is_group | fill_reports;
      m2_read_reg <= snoop_reads | fill_reads | lock_reads | walk_victim;
      m2_write_reg <= fill_writes;
      m2_out_reg        <= snoop_reads | fill_reads | lock_reads | (fill_locks & ~fill_late_merge)
          | walk_victim;
      m2_late_merge_reg <= fill_late_merge;
      m2_victim_reg <= fill_victim;
      m2_walk_reg <= is_walk;
      m2_walk_victim_reg <= walk_victim;
    end
  end

  always @(posedge clk) begin
    l1_snp_res_action <= snoop_action;
    l1_snp_res_state <= (snoop_acts & snoop_shared) ? `HSB_FINAL_S : `HSB_FINAL_I;
    l1_snp_res_replay <= m1_replay_reg;
    l1_snp_res_id <= m1_snoop_id_reg;
    l1_snp_res_opcode <= m1_snoop_op_reg;
    l1_snp_res_line <= m1_line_reg;
    l1_snp_res_slot <= m1_slot_reg;
    l1_mshr_fill_done_id <= m1_fill_id_reg;
    l1_mshr_fill_done_alloc <= fill_alloc;
    l1_mshr_fill_done_victim <= fill_victim;
    l1_mshr_fill_done_victim_line <= victim_line;
    l1_grp_res_code <= is_fill ? (fill_alloc ? `HSB_GRES_INSTALLED : `HSB_GRES_FAIL_I) : group_code;
    l1_grp_res_slot <= m1_slot_reg;
    l1_grp_res_way <= update_way;
    l1_grp_res_pass <= is_group & m1_pass_reg;
    m2_set_reg <= m1_set;
    m2_way_reg <= update_way;
    m2_victim_line_reg <= is_walk ? walk_line : victim_line;
    m2_wb_index_reg <= m1_wb_index_reg;
    m2_walk_buffer_reg <= m1_walk_buffer_reg;
    m2_merge_tag_reg <= slot_tag;
    m2_out_ram_reg <= ~fill_locks | fill_copy | fill_victim;
    if (snoop_reads) begin
      m2_out_dest_reg <= `HSB_RDST_SNOOP;
      m2_out_tag_reg  <= snoop_tag;
    end else if (fill_victim || walk_victim) begin
      m2_out_dest_reg <= `HSB_RDST_VICTIM;
      m2_out_tag_reg  <= victim_tag;
    end else begin
      m2_out_dest_reg <= `HSB_RDST_MERGE;
      m2_out_tag_reg  <= slot_tag;
    end
  end

  assign l1_snp_res_valid        = ~rst & m2_snoop_reg;
  assign l1_mshr_fill_done_valid = ~rst & m2_fill_reg;
  assign l1_grp_res_valid        = ~rst & m2_group_reg;

  // walk buffer results, and the release of a held buffer that no step needed
  assign l1_mshr_walk_res_valid  = ~rst & ((m2_walk_reg & m2_walk_buffer_reg) | walk_release_valid);
  assign l1_mshr_walk_res_index  = m2_walk_reg ? m2_wb_index_reg : walk_release_index;
  assign l1_mshr_walk_res_victim = m2_walk_reg & m2_walk_victim_reg;
  assign l1_mshr_walk_res_line   = m2_victim_line_reg;
  assign walk_in_flight          = is_walk | m2_walk_reg | m3_walk_reg;

  always @(posedge clk) begin
    if (rst) begin
      walk_first_reg <= 1'b0;
    end else if (walk_take) begin
      walk_first_reg <= 1'b0;
    end else if (fill_take && walk_valid) begin
      walk_first_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      l1_ev_lock <= 1'b0;
      l1_err     <= 1'b0;
    end else begin
      l1_ev_lock <= update_valid & update_lock;
      l1_err     <= is_fill & ~m1_fill_dataless_reg & fill_keep;
    end
  end

  // m3 and the slot behind it
  always @(posedge clk) begin
    if (rst) begin
      m3_write_reg      <= 1'b0;
      m3_out_reg        <= 1'b0;
      m3_late_merge_reg <= 1'b0;
      m3_victim_reg     <= 1'b0;
      m4_merge_reg      <= 1'b0;
      m3_walk_reg       <= 1'b0;
    end else begin
      m3_walk_reg       <= m2_walk_reg;
      m3_write_reg      <= m2_write_reg;
      m3_out_reg        <= m2_out_reg;
      m3_late_merge_reg <= m2_late_merge_reg;
      m3_victim_reg     <= m2_victim_reg;
      m4_merge_reg      <= m3_late_merge_reg;
    end
  end

  always @(posedge clk) begin
    m3_set_reg         <= m2_set_reg;
    m3_way_reg         <= m2_way_reg;
    m3_out_dest_reg    <= m2_out_dest_reg;
    m3_out_tag_reg     <= m2_out_tag_reg;
    m3_out_ram_reg     <= m2_out_ram_reg;
    m3_merge_tag_reg   <= m2_merge_tag_reg;
    m3_victim_line_reg <= m2_victim_line_reg;
    m3_wb_index_reg    <= m2_wb_index_reg;
    m4_merge_tag_reg   <= m3_merge_tag_reg;
    if (m2_fill_reg) begin
      fill_data_m3_reg <= fill_data_reg;
    end
  end

  // one data access: m2 read or m3 fill write, never both
  assign maint_valid    = m2_read_reg | m3_write_reg;
  assign maint_write    = ~m2_read_reg;
  assign maint_set      = m2_read_reg ? m2_set_reg : m3_set_reg;
  assign maint_way      = m2_read_reg ? m2_way_reg : m3_way_reg;
  assign maint_wdata    = fill_data_m3_reg;

  // the slot behind a fill carries its merge data when the victim took m3
  assign l1_rdata_valid = ~rst & (m3_out_reg | m4_merge_reg);
  assign l1_rdata_dest  = m3_out_reg ? m3_out_dest_reg : `HSB_RDST_MERGE;
  assign l1_rdata_tag   = m3_out_reg ? m3_out_tag_reg : m4_merge_tag_reg;
  assign l1_rdata       = (m3_out_reg && m3_out_ram_reg) ? maint_rdata : fill_data_m3_reg;

endmodule
