`include "hsb_defs.vh"

module hsb_l1_checker #(
    parameter LOAD_PORTS    = 2,
    parameter L1_SETS       = 128,
    parameter L1_WAYS       = 8,
    parameter MSHRS         = 16,
    parameter GROUP_LINES   = 16,
    parameter WB_BUFFERS    = 8,
    parameter SNOOP_ID_BITS = 8,
    parameter BULK_PORTS    = 4,
    parameter LINE_BITS     = 42,
    parameter SET_BITS      = $clog2(L1_SETS),
    parameter WAY_BITS      = $clog2(L1_WAYS),
    parameter SLOT_BITS     = $clog2(GROUP_LINES),
    parameter MSHR_ID_BITS  = $clog2(MSHRS),
    parameter WB_IDX_BITS   = $clog2(WB_BUFFERS),
    parameter ROW_BITS      = L1_WAYS * (LINE_BITS - SET_BITS)
) (
    input logic               clk,
    input logic               rst,
    input logic [L1_WAYS-1:0] cfg_way_enable,
    input logic [        3:0] rank_bits,

    // requests into the maintenance pipeline
    input logic                     snp_l1_valid,
    input logic                     snp_l1_replay,
    input logic [              1:0] snp_l1_opcode,
    input logic [    LINE_BITS-1:0] snp_l1_line,
    input logic [SNOOP_ID_BITS-1:0] snp_l1_id,
    input logic [    SLOT_BITS-1:0] snp_l1_slot,
    input logic                     l1_snp_ready,
    input logic                     mshr_l1_fill_valid,
    input logic [ MSHR_ID_BITS-1:0] mshr_l1_fill_id,
    input logic [    LINE_BITS-1:0] mshr_l1_fill_line,
    input logic                     mshr_l1_fill_state,
    input logic                     mshr_l1_fill_lock,
    input logic                     mshr_l1_fill_dataless,
    input logic                     mshr_l1_fill_pinned,
    input logic [     WAY_BITS-1:0] mshr_l1_fill_way,
    input logic [    SLOT_BITS-1:0] mshr_l1_fill_slot,
    input logic [  WB_IDX_BITS-1:0] mshr_l1_fill_wb_index,
    input logic [            511:0] mshr_l1_fill_data,
    input logic                     l1_mshr_fill_ready,
    input logic                     grp_l1_valid,
    input logic [              1:0] grp_l1_op,
    input logic [    LINE_BITS-1:0] grp_l1_line,
    input logic [    SLOT_BITS-1:0] grp_l1_slot,
    input logic                     grp_l1_need_data,
    input logic                     grp_l1_pass,
    input logic                     l1_grp_ready,

    // results
    input logic                     l1_snp_res_valid,
    input logic [              1:0] l1_snp_res_action,
    input logic [SNOOP_ID_BITS-1:0] l1_snp_res_id,
    input logic                     l1_mshr_fill_done_valid,
    input logic                     l1_mshr_fill_done_alloc,
    input logic                     l1_notice_valid,
    input logic [    LINE_BITS-1:0] l1_notice_line,
    input logic                     l1_grp_res_valid,
    input logic                     l1_mshr_wb_take_valid,
    input logic                     l1_rdata_valid,
    input logic [              1:0] l1_rdata_dest,
    input logic [              7:0] l1_rdata_tag,

    // loads and bulk writes
    input logic [         LOAD_PORTS-1:0] l1_fwd_tag_grant,
    input logic [         LOAD_PORTS-1:0] l1_fwd_data_grant,
    input logic [LOAD_PORTS*SET_BITS-1:0] fwd_l1_data_set,
    input logic [         LOAD_PORTS-1:0] fwd_l1_data_half,
    input logic [         BULK_PORTS-1:0] l1_grp_bw_grant,
    input logic [BULK_PORTS*SET_BITS-1:0] grp_l1_bw_set,
    input logic [BULK_PORTS*WAY_BITS-1:0] grp_l1_bw_way,
    input logic                           grp_l1_unlock,

    // internal state
    input logic [2*L1_SETS*L1_WAYS-1:0] state_vec,
    input logic [  L1_SETS*L1_WAYS-1:0] lock_vec,
    input logic [  L1_SETS*L1_WAYS-1:0] pin_vec,
    input logic                         tag_write_valid,
    input logic [         SET_BITS-1:0] tag_write_set,
    input logic [         ROW_BITS-1:0] tag_write_row,
    input logic [         ROW_BITS-1:0] tag_read_row,
    input logic                         update_valid,
    input logic                         update_lock,
    input logic [         SET_BITS-1:0] update_set,
    input logic [         WAY_BITS-1:0] update_way,
    input logic                         update_state_write,
    input logic [                  1:0] update_state,
    input logic [        LINE_BITS-1:0] update_line,
    input logic [          L1_WAYS-1:0] repl_candidate,
    input logic [         WAY_BITS-1:0] repl_way,
    input logic                         repl_found,
    input logic [          L1_WAYS-1:0] repl_invalid,
    input logic                         fill_new_tag,
    input logic [         WAY_BITS-1:0] fill_way,
    input logic                         fill_pinned,
    input logic [         WAY_BITS-1:0] fill_pinned_way,
    input logic                         fill_dataless,
    input logic                         m1_fill,
    input logic                         m1_snoop,
    input logic                         m1_hit,
    input logic                         m1_snoop_reads,
    input logic                         m1_hit_locked,
    input logic                         m1_hit_dirty,
    input logic                         maint_valid,
    input logic                         maint_write,
    input logic [         SET_BITS-1:0] maint_set,
    input logic [         WAY_BITS-1:0] maint_way,
    input logic                         merge_late,

    // fill rules
    input logic fill_writes,
    input logic fill_keep,
    input logic fill_victim,
    input logic fill_buffer,
    input logic fill_grant_e,
    input logic fill_lock,
    input logic l1_err,

    // way walk
    input logic                cfg_walk_valid,
    input logic [WAY_BITS-1:0] cfg_walk_way,
    input logic                l1_walk_done,
    input logic                walk_take,
    input logic [SET_BITS-1:0] walk_set,
    input logic                walk_in_flight,
    input logic                m1_walk,
    input logic [         1:0] m1_walk_state,
    input logic                m1_walk_buffer,
    input logic [ L1_SETS-1:0] walk_dirty_left,
    input logic                walk_skip_ok,
    input logic                walk_hold_valid,
    input logic                walk_spare_valid,
    input logic [ L1_WAYS-1:0] cfg_fill_enable,
    input logic                cfg_old_epoch,
    input logic                change_busy,
    input logic                head_old_epoch,
    input logic                walk_revisit_valid,
    input logic [ L1_SETS-1:0] walk_revisit_sets,
    input logic [ L1_SETS-1:0] walk_passed,

    // cover only
    input logic [L1_WAYS-1:0] set_lock,
    input logic [L1_WAYS-1:0] requested_way_enable
);

  localparam ENTRIES = L1_SETS * L1_WAYS;
  localparam TAG_BITS = LINE_BITS - SET_BITS;
  localparam BANKS = 8;

  // owned (E or M) entries
  logic [ENTRIES-1:0] owned_vec;
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      owned_vec[entry] = state_vec[2*entry+1];
    end
  end

  // locked ways of the set being written, spread over their tag fields
  logic [ROW_BITS-1:0] locked_tag_mask;
  always_comb begin
    for (int way = 0; way < L1_WAYS; way++) begin
      locked_tag_mask[way*TAG_BITS+:TAG_BITS] = {TAG_BITS{lock_vec[tag_write_set*L1_WAYS+way]}};
    end
  end

  // bank users of this cycle
  logic bank_conflict;
  always_comb begin
    logic [BANKS-1:0] used;
    logic [BANKS-1:0] want;
    used = '0;
    want = '0;
    bank_conflict = 1'b0;
    if (maint_valid) begin
      used = BANKS'(2'b11) << (2 * maint_set[1:0]);
    end
    for (int port = 0; port < BULK_PORTS; port++) begin
      if (l1_grp_bw_grant[port]) begin
        want = BANKS'(2'b11) << (2 * grp_l1_bw_set[port*SET_BITS+:2]);
        bank_conflict = bank_conflict | (|(used & want));
        used = used | want;
      end
    end
    for (int port = 0; port < LOAD_PORTS; port++) begin
      if (l1_fwd_data_grant[port]) begin
        want = BANKS'(1) << {fwd_l1_data_set[port*SET_BITS+:2], fwd_l1_data_half[port]};
        bank_conflict = bank_conflict | (|(used & want));
        used = used | want;
      end
    end
  end

  // bulk writes only to locked lines
  logic bulk_unlocked;
  always_comb begin
    bulk_unlocked = 1'b0;
    for (int port = 0; port < BULK_PORTS; port++) begin
      if (l1_grp_bw_grant[port] &&
          !lock_vec[{grp_l1_bw_set[port*SET_BITS+:SET_BITS], grp_l1_bw_way[port*WAY_BITS+:WAY_BITS]}]) begin
        bulk_unlocked = 1'b1;
      end
    end
  end

  // rank of the last lock since the last unlock
  wire  [LINE_BITS-1:0] rank_mask = ~({LINE_BITS{1'b1}} << rank_bits);
  wire  [LINE_BITS-1:0] lock_rank = update_line & rank_mask;
  wire                  lock_event = update_valid & update_lock;
  logic [LINE_BITS-1:0] last_rank_reg;
  logic                 last_valid_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_valid_reg <= 1'b0;
      last_rank_reg  <= '0;
    end else if (lock_event) begin
      last_valid_reg <= 1'b1;
      last_rank_reg  <= lock_rank;
    end else if (grp_l1_unlock) begin
      last_valid_reg <= 1'b0;
    end
  end

  wire issue = (snp_l1_valid & l1_snp_ready) | (mshr_l1_fill_valid & l1_mshr_fill_ready) |
      (grp_l1_valid & l1_grp_ready) | walk_take;
  wire [WAY_BITS+SET_BITS-1:0] fill_entry = {tag_write_set, fill_way};
  wire [WAY_BITS+SET_BITS-1:0] maint_entry = {maint_set, maint_way};

  // shadow of the tag copies, which reset leaves alone
  logic [ROW_BITS-1:0] tag_shadow[L1_SETS];

  always_ff @(posedge clk) begin
    if (tag_write_valid) tag_shadow[tag_write_set] <= tag_write_row;
  end

  // lines that leave the cache in this cycle
  logic                 notice_due;
  logic [LINE_BITS-1:0] notice_due_line;

  always_comb begin
    logic [ROW_BITS-1:0] row;
    notice_due = 1'b0;
    notice_due_line = '0;
    row = tag_shadow[update_set];
    if (update_valid && update_state_write && update_state == `HSB_ST_I &&
        state_vec[2*{update_set, update_way}+:2] != `HSB_ST_I) begin
      notice_due = 1'b1;
      notice_due_line = {row[update_way*TAG_BITS+:TAG_BITS], update_set};
    end
    row = tag_shadow[tag_write_set];
    for (int way = 0; way < L1_WAYS; way++) begin
      if (tag_write_valid && state_vec[2*(tag_write_set*L1_WAYS+way)+:2] != `HSB_ST_I &&
          tag_write_row[way*TAG_BITS+:TAG_BITS] != row[way*TAG_BITS+:TAG_BITS]) begin
        notice_due = 1'b1;
        notice_due_line = {row[way*TAG_BITS+:TAG_BITS], tag_write_set};
      end
    end
  end

  // The notice leaves hsb_l1 one cycle after the line does. hsb_fwd counts its load windows
  // from that cycle, so a notice that came late or early would let a stale load through.
  a_notice_on_loss :
  assert property (@(posedge clk) disable iff (rst)
      notice_due |=> l1_notice_valid && l1_notice_line == $past(
      notice_due_line
  ))
  else $error("a line left the cache without a notice in the next cycle");

  a_notice_no_alloc :
  assert property (@(posedge clk) disable iff (rst) m1_fill ##1 l1_mshr_fill_done_valid &&
      !l1_mshr_fill_done_alloc |-> l1_notice_valid && l1_notice_line == $past(
      update_line
  ))
  else $error("a fill that did not allocate raised no notice with its results");

  a_notice_reset :
  assert property (@(posedge clk) rst ##1 rst |-> !l1_notice_valid)
  else $error("notice during reset");

  // locked lines
  a_lock_owned :
  assert property (@(posedge clk) disable iff (rst) (lock_vec & ~owned_vec) == '0)
  else $error("a locked line is not E or M");

  a_lock_held :
  assert property (@(posedge clk) disable iff (rst) !grp_l1_unlock |=> ($past(
      lock_vec
  ) & ~lock_vec) == '0)
  else $error("a lock bit fell without an unlock");

  a_unlock_all :
  assert property (@(posedge clk) disable iff (rst) grp_l1_unlock && !lock_event |=> lock_vec == '0)
  else $error("a lock bit survived an unlock");

  a_locked_tag_kept :
  assert property (@(posedge clk) disable iff (rst)
      tag_write_valid |-> ((tag_write_row ^ tag_read_row) & locked_tag_mask) == '0)
  else $error("a fill rewrote the tag of a locked way");

  a_fill_keeps_written :
  assert property (@(posedge clk) disable iff (rst)
      fill_writes && m1_hit |-> !m1_hit_dirty && !m1_hit_locked)
  else $error("a fill wrote over a dirty or locked line");

  a_fill_keep_owned :
  assert property (@(posedge clk) disable iff (rst)
      m1_fill && fill_keep |-> fill_grant_e || fill_lock)
  else $error("a shared grant found the line dirty or locked");

  a_grant_not_kept :
  assert property (@(posedge clk) disable iff (rst) m1_fill && !fill_dataless |-> !fill_keep)
  else $error("a data grant found its line dirty or locked");

  a_keep_error :
  assert property (@(posedge clk) disable iff (rst)
      m1_fill && !fill_dataless && fill_keep |=> l1_err)
  else $error("a data grant kept its line without the error");

  a_error_from_keep :
  assert property (@(posedge clk) disable iff (rst) l1_err |-> $past(
      m1_fill && !fill_dataless && fill_keep
  ))
  else $error("l1 error without a kept data grant");

  a_fill_victim_buffer :
  assert property (@(posedge clk) disable iff (rst) fill_victim |-> fill_buffer)
  else $error("a fill without a write-back buffer evicted a dirty line");

  a_locked_not_evicted :
  assert property (@(posedge clk) disable iff (rst) fill_new_tag |-> !lock_vec[fill_entry])
  else $error("a fill took a locked way");

  a_locked_not_supplied :
  assert property (@(posedge clk) disable iff (rst)
      m1_snoop_reads |-> !m1_hit_locked && m1_hit_dirty)
  else $error("snoop data read from a locked or clean line");

  a_snoop_read_unlocked :
  assert property (@(posedge clk) disable iff (rst)
      l1_snp_res_valid && maint_valid && !maint_write |-> !lock_vec[maint_entry])
  else $error("snoop data read from a locked line");

  a_snoop_data_follows :
  assert property (@(posedge clk) disable iff (rst)
      l1_snp_res_valid && l1_snp_res_action == `HSB_SACT_RESP_DATA && !$past(
      l1_mshr_wb_take_valid
  ) |=> l1_rdata_valid && l1_rdata_dest == `HSB_RDST_SNOOP && l1_rdata_tag == 8'($past(
      l1_snp_res_id
  )))
  else $error("snoop data missing in m3");

  // A locked line keeps its tag and never falls in state, and a snoop that met it in M1 parks
  // or is Nacked. Together these are the lock invariant that the l1 proof shows at small sizes.
  logic [ENTRIES*2-1:0] state_last_reg;
  logic [  ENTRIES-1:0] lock_last_reg;
  logic [  ENTRIES-1:0] locked_fell;
  logic [  L1_WAYS-1:0] locked_tag_moved;
  logic                 m1_line_locked;

  always_ff @(posedge clk) begin
    state_last_reg <= state_vec;
    lock_last_reg  <= rst ? '0 : lock_vec;
  end

  always_comb begin
    logic [ROW_BITS-1:0] row;
    row = tag_shadow[tag_write_set];
    for (int entry = 0; entry < ENTRIES; entry++) begin
      locked_fell[entry] = lock_last_reg[entry] &&
          state_vec[2*entry+:2] < state_last_reg[2*entry+:2];
    end
    for (int way = 0; way < L1_WAYS; way++) begin
      locked_tag_moved[way] = tag_write_valid && lock_vec[tag_write_set*L1_WAYS+way] &&
          tag_write_row[way*TAG_BITS+:TAG_BITS] != row[way*TAG_BITS+:TAG_BITS];
    end
    row = tag_shadow[update_set];
    m1_line_locked = 1'b0;
    for (int way = 0; way < L1_WAYS; way++) begin
      if (lock_vec[update_set*L1_WAYS+way] &&
          state_vec[2*(update_set*L1_WAYS+way)+:2] != `HSB_ST_I &&
          row[way*TAG_BITS+:TAG_BITS] == update_line[LINE_BITS-1:SET_BITS]) begin
        m1_line_locked = 1'b1;
      end
    end
  end

  a_locked_line_kept :
  assert property (@(posedge clk) disable iff (rst) locked_tag_moved == '0)
  else $error("the tag of a locked line was replaced");

  a_locked_state_kept :
  assert property (@(posedge clk) disable iff (rst) locked_fell == '0)
  else $error("a locked line was downgraded");

  a_locked_snoop_held :
  assert property (@(posedge clk) disable iff (rst)
      m1_snoop && m1_line_locked |=> l1_snp_res_valid &&
      (l1_snp_res_action == `HSB_SACT_PARK || l1_snp_res_action == `HSB_SACT_NACK))
  else $error("a snoop to a locked line was answered");

  a_bulk_locked :
  assert property (@(posedge clk) disable iff (rst) !bulk_unlocked)
  else $error("bulk write to an unlocked line");

  // locks in strictly increasing rank, line mod 2**rank_bits, between two unlocks
  a_lock_rank_order :
  assert property (@(posedge clk) disable iff (rst)
      lock_event && last_valid_reg && !grp_l1_unlock |-> lock_rank > last_rank_reg)
  else $error("lock taken out of rank order");

  // replacement
  a_repl_candidate :
  assert property (@(posedge clk) disable iff (rst)
      repl_found |-> repl_candidate[repl_way] && cfg_way_enable[repl_way])
  else $error("replacement chose a way that is not a candidate");

  a_repl_found :
  assert property (@(posedge clk) disable iff (rst) repl_found == |repl_candidate)
  else $error("replacement found no way among its candidates");

  a_repl_invalid_first :
  assert property (@(posedge clk) disable iff (rst)
      repl_found && |(repl_candidate & repl_invalid) |-> repl_invalid[repl_way])
  else $error("replacement passed over an invalid candidate");

  a_victim_not_pinned :
  assert property (@(posedge clk) disable iff (rst)
      fill_new_tag && pin_vec[fill_entry] |-> fill_pinned && fill_pinned_way == fill_way)
  else $error("a pinned way was chosen as victim");

  a_victim_enabled :
  assert property (@(posedge clk) disable iff (rst)
      fill_new_tag && !fill_pinned |-> cfg_way_enable[fill_way])
  else $error("a disabled way was chosen as victim");

  a_dataless_hits :
  assert property (@(posedge clk) disable iff (rst) m1_fill && fill_dataless |-> m1_hit)
  else $error("dataless fill without the line");

  // way walk
  logic [L1_SETS-1:0] walked_reg;
  logic               walk_clear;
  logic               disabled_valid;

  always_comb begin
    walk_clear     = 1'b1;
    disabled_valid = 1'b0;
    for (int set = 0; set < L1_SETS; set++) begin
      if (state_vec[2*(set*L1_WAYS+int'(cfg_walk_way))+:2] != `HSB_ST_I) walk_clear = 1'b0;
      for (int way = 0; way < L1_WAYS; way++) begin
        if (!cfg_way_enable[way] && state_vec[2*(set*L1_WAYS+way)+:2] != `HSB_ST_I)
          disabled_valid = 1'b1;
      end
    end
  end

  // the way being disabled, and whether every other enabled way of the fill's set is held
  logic fill_leaving;
  logic fill_cornered;
  assign fill_leaving = cfg_walk_valid && fill_new_tag && fill_way == cfg_walk_way;
  assign fill_cornered = (cfg_fill_enable & ~set_lock & ~pin_vec[update_set*L1_WAYS+:L1_WAYS]) == '0;

  always_ff @(posedge clk) begin
    if (rst || !cfg_walk_valid) begin
      walked_reg <= '0;
    end else if (walk_take) begin
      walked_reg[walk_set] <= 1'b1;
    end
  end

  a_walk_way_disabled :
  assert property (@(posedge clk) disable iff (rst) cfg_walk_valid |-> !cfg_fill_enable[cfg_walk_way])
  else $error("the walked way is still open to fills");

  a_walk_spares_held :
  assert property (@(posedge clk) disable iff (rst)
      m1_walk && update_state_write |-> !lock_vec[update_set*L1_WAYS+int'(update_way)]
          && !pin_vec[update_set*L1_WAYS+int'(update_way)])
  else $error("a walk step evicted a locked or pinned line");

  a_walk_fill_exception :
  assert property (@(posedge clk) disable iff (rst)
      fill_leaving |-> fill_lock && cfg_old_epoch && head_old_epoch && fill_cornered)
  else $error("a fill took the way being disabled outside the old-epoch exception");

  a_walk_revisit_drained :
  assert property (@(posedge clk) disable iff (rst)
      walk_take && walked_reg[walk_set] |-> !cfg_old_epoch)
  else $error("a set was walked again before the old epoch drained");

  a_disabled_way_empty :
  assert property (@(posedge clk) disable iff (rst) !change_busy |-> !disabled_valid)
  else $error("a valid line in a disabled way after the change was done");

  a_walk_buffer_first :
  assert property (@(posedge clk) disable iff (rst)
      m1_walk && m1_walk_state == `HSB_ST_M |-> m1_walk_buffer)
  else $error("a walk step met a dirty line without a write-back buffer");

  a_walk_only_while_valid :
  assert property (@(posedge clk) disable iff (rst) walk_take |-> cfg_walk_valid)
  else $error("a walk step outside a walk");

  a_walk_done_clear :
  assert property (@(posedge clk) disable iff (rst)
      l1_walk_done |-> cfg_walk_valid && walk_clear && !walk_in_flight && !cfg_old_epoch)
  else $error("walk done with a valid line left in the way");

  c_fill_without_buffer :
  cover property (@(posedge clk) disable iff (rst) m1_fill && !fill_buffer && !fill_lock);
  c_walk_dirty_step :
  cover property (@(posedge clk) disable iff (rst) m1_walk && m1_walk_state == `HSB_ST_M);
  c_walk_done :
  cover property (@(posedge clk) disable iff (rst) l1_walk_done);
  c_walk_exception_fill :
  cover property (@(posedge clk) disable iff (rst) fill_leaving);
  c_walk_revisit :
  cover property (@(posedge clk) disable iff (rst)
      walk_take && !cfg_old_epoch && walk_revisit_sets[walk_set]);
  c_walk_pass_over :
  cover property (@(posedge clk) disable iff (rst)
      walk_passed != '0 || (walk_revisit_valid && m1_walk));
  c_walk_waits_for_buffer :
  cover property (@(posedge clk) disable iff (rst)
      walk_skip_ok && |walk_dirty_left && !walk_hold_valid && !walk_spare_valid);
  c_fill_all_locked :
  cover property (@(posedge clk) disable iff (rst)
      m1_fill && !fill_lock && !m1_hit && &(set_lock | ~cfg_way_enable));
  c_dataless_pinned :
  cover property (@(posedge clk) disable iff (rst) m1_fill && fill_dataless && fill_pinned);
  c_way_disabled_locked :
  cover property (@(posedge clk) disable iff (rst)
      |(lock_vec & ~{L1_SETS{requested_way_enable}}));

  // pipeline
  a_fill_two_slots :
  assert property (@(posedge clk) disable iff (rst)
      mshr_l1_fill_valid && l1_mshr_fill_ready |=> !issue)
  else $error("an operation entered right behind a fill");

  a_results_apart :
  assert property (@(posedge clk) disable iff (rst)
      l1_snp_res_valid |-> !l1_mshr_fill_done_valid && !l1_grp_res_valid)
  else $error("snoop result beside another result");

  a_merge_slot_free :
  assert property (@(posedge clk) disable iff (rst) merge_late |-> $past(!issue, 3))
  else $error("late merge data over another operation's read data");

  a_bank_exclusive :
  assert property (@(posedge clk) disable iff (rst) !bank_conflict)
  else $error("two accesses to one bank in one cycle");

  a_tag_copy_free :
  assert property (@(posedge clk) disable iff (rst)
      tag_write_valid |-> l1_fwd_tag_grant == '0 && !issue)
  else $error("tag copy read while written");

  // held requests
  a_snoop_held :
  assert property (@(posedge clk) disable iff (rst)
      snp_l1_valid && !l1_snp_ready |=> snp_l1_valid &&
          $stable(
      {snp_l1_replay, snp_l1_opcode, snp_l1_line, snp_l1_id, snp_l1_slot}
  ))
  else $error("snoop request changed before ready");

  a_fill_held :
  assert property (@(posedge clk) disable iff (rst)
      mshr_l1_fill_valid && !l1_mshr_fill_ready |=> mshr_l1_fill_valid &&
          $stable(
      {mshr_l1_fill_id, mshr_l1_fill_line, mshr_l1_fill_state, mshr_l1_fill_lock,
                   mshr_l1_fill_dataless, mshr_l1_fill_pinned, mshr_l1_fill_way,
                   mshr_l1_fill_slot, mshr_l1_fill_wb_index, mshr_l1_fill_data}
  ))
  else $error("fill request changed before ready");

  a_group_held :
  assert property (@(posedge clk) disable iff (rst)
      grp_l1_valid && !l1_grp_ready |=> grp_l1_valid &&
          $stable(
      {grp_l1_op, grp_l1_line, grp_l1_slot, grp_l1_need_data, grp_l1_pass}
  ))
  else $error("group request changed before ready");

  // reset
  a_reset_quiet :
  assert property (@(posedge clk)
      rst |-> !l1_snp_ready && !l1_mshr_fill_ready && !l1_grp_ready &&
          l1_fwd_tag_grant == '0 && l1_fwd_data_grant == '0 && l1_grp_bw_grant == '0 &&
          !l1_snp_res_valid && !l1_mshr_fill_done_valid && !l1_grp_res_valid && !l1_rdata_valid)
  else $error("activity during reset");

endmodule

bind hsb_l1 hsb_l1_checker #(
    .LOAD_PORTS   (LOAD_PORTS),
    .L1_SETS      (L1_SETS),
    .L1_WAYS      (L1_WAYS),
    .MSHRS        (MSHRS),
    .GROUP_LINES  (GROUP_LINES),
    .WB_BUFFERS   (WB_BUFFERS),
    .SNOOP_ID_BITS(SNOOP_ID_BITS),
    .BULK_PORTS   (BULK_PORTS)
) u_hsb_l1_checker (
    .clk                    (clk),
    .rst                    (rst),
    .cfg_way_enable         (cfg_way_enable),
    // modulus of the enclosing block, which hsb_l1 itself never sees
    .rank_bits              (hsb_top.cfg_rank_bits),
    .snp_l1_valid           (snp_l1_valid),
    .snp_l1_replay          (snp_l1_replay),
    .snp_l1_opcode          (snp_l1_opcode),
    .snp_l1_line            (snp_l1_line),
    .snp_l1_id              (snp_l1_id),
    .snp_l1_slot            (snp_l1_slot),
    .l1_snp_ready           (l1_snp_ready),
    .mshr_l1_fill_valid     (mshr_l1_fill_valid),
    .mshr_l1_fill_id        (mshr_l1_fill_id),
    .mshr_l1_fill_line      (mshr_l1_fill_line),
    .mshr_l1_fill_state     (mshr_l1_fill_state),
    .mshr_l1_fill_lock      (mshr_l1_fill_lock),
    .mshr_l1_fill_dataless  (mshr_l1_fill_dataless),
    .mshr_l1_fill_pinned    (mshr_l1_fill_pinned),
    .mshr_l1_fill_way       (mshr_l1_fill_way),
    .mshr_l1_fill_slot      (mshr_l1_fill_slot),
    .mshr_l1_fill_wb_index  (mshr_l1_fill_wb_index),
    .mshr_l1_fill_data      (mshr_l1_fill_data),
    .l1_mshr_fill_ready     (l1_mshr_fill_ready),
    .grp_l1_valid           (grp_l1_valid),
    .grp_l1_op              (grp_l1_op),
    .grp_l1_line            (grp_l1_line),
    .grp_l1_slot            (grp_l1_slot),
    .grp_l1_need_data       (grp_l1_need_data),
    .grp_l1_pass            (grp_l1_pass),
    .l1_grp_ready           (l1_grp_ready),
    .l1_snp_res_valid       (l1_snp_res_valid),
    .l1_snp_res_action      (l1_snp_res_action),
    .l1_snp_res_id          (l1_snp_res_id),
    .l1_mshr_fill_done_valid(l1_mshr_fill_done_valid),
    .l1_mshr_fill_done_alloc(l1_mshr_fill_done_alloc),
    .l1_notice_valid        (l1_notice_valid),
    .l1_notice_line         (l1_notice_line),
    .l1_grp_res_valid       (l1_grp_res_valid),
    .l1_mshr_wb_take_valid  (l1_mshr_wb_take_valid),
    .l1_rdata_valid         (l1_rdata_valid),
    .l1_rdata_dest          (l1_rdata_dest),
    .l1_rdata_tag           (l1_rdata_tag),
    .l1_fwd_tag_grant       (l1_fwd_tag_grant),
    .l1_fwd_data_grant      (l1_fwd_data_grant),
    .fwd_l1_data_set        (fwd_l1_data_set),
    .fwd_l1_data_half       (fwd_l1_data_half),
    .l1_grp_bw_grant        (l1_grp_bw_grant),
    .grp_l1_bw_set          (grp_l1_bw_set),
    .grp_l1_bw_way          (grp_l1_bw_way),
    .grp_l1_unlock          (grp_l1_unlock),
    .state_vec              (state_vec),
    .lock_vec               (lock_vec),
    .pin_vec                (pin_vec),
    .tag_write_valid        (tag_write_valid),
    .tag_write_set          (tag_write_set),
    .tag_write_row          (tag_write_row),
    .tag_read_row           (tag_read_row),
    .update_valid           (update_valid),
    .update_lock            (update_lock),
    .update_set             (update_set),
    .update_way             (update_way),
    .update_state_write     (update_state_write),
    .update_state           (update_state),
    .update_line            (u_pipe.m1_line_reg),
    .repl_candidate         (repl_candidate),
    .repl_way               (repl_way),
    .repl_found             (repl_found),
    .repl_invalid           (repl_invalid),
    .fill_new_tag           (u_pipe.fill_new_tag),
    .fill_way               (u_pipe.fill_way),
    .fill_pinned            (u_pipe.m1_fill_pinned_reg),
    .fill_pinned_way        (u_pipe.m1_fill_way_reg),
    .fill_dataless          (u_pipe.m1_fill_dataless_reg),
    .m1_fill                (u_pipe.is_fill),
    .m1_snoop               (u_pipe.is_snoop),
    .m1_hit                 (u_pipe.hit),
    .m1_snoop_reads         (u_pipe.snoop_reads),
    .m1_hit_locked          (u_pipe.hit_locked),
    .m1_hit_dirty           (u_pipe.hit_dirty),
    .maint_valid            (maint_valid),
    .maint_write            (maint_write),
    .maint_set              (maint_set),
    .maint_way              (maint_way),
    .merge_late             (u_pipe.m4_merge_reg),
    .fill_writes            (u_pipe.fill_writes),
    .fill_keep              (u_pipe.fill_keep),
    .fill_victim            (u_pipe.fill_victim),
    .fill_buffer            (u_pipe.m1_fill_buffer_reg),
    .fill_grant_e           (u_pipe.m1_fill_state_reg),
    .fill_lock              (u_pipe.m1_fill_lock_reg),
    .l1_err                 (l1_err),
    .cfg_walk_valid         (cfg_walk_valid),
    .cfg_walk_way           (cfg_walk_way),
    .l1_walk_done           (l1_walk_done),
    .walk_take              (u_pipe.walk_take),
    .walk_set               (u_walk.step_set),
    .walk_in_flight         (u_pipe.walk_in_flight),
    .m1_walk                (u_pipe.is_walk),
    .m1_walk_state          (u_pipe.walk_state),
    .m1_walk_buffer         (u_pipe.m1_walk_buffer_reg),
    .walk_dirty_left        (u_walk.way_dirty & u_walk.work),
    .walk_skip_ok           (u_walk.skip_ok),
    .walk_hold_valid        (u_walk.hold_valid_reg),
    .walk_spare_valid       (mshr_l1_walk_spare_valid),
    .cfg_fill_enable        (cfg_fill_enable),
    .cfg_old_epoch          (cfg_old_epoch),
    .change_busy            (hsb_top.cfg_lock_hold),
    .head_old_epoch         (hsb_top.sb_grp_epoch != hsb_top.cfg_epoch),
    .walk_revisit_valid     (walk_revisit_valid),
    .walk_revisit_sets      (u_walk.revisit_reg),
    .walk_passed            (u_walk.passed),
    .set_lock               (u_pipe.set_lock),
    // mask as last written by firmware, ahead of the drain that applies it
    .requested_way_enable   (hsb_top.u_cfg.way_enable_reg)
);
