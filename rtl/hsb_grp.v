`include "hsb_defs.vh"

module hsb_grp #(
    parameter SB_ENTRIES  = 32,
    parameter L1_SETS     = 128,
    parameter L1_WAYS     = 8,
    parameter GROUP_LINES = 16,
    parameter EPOCH_BITS  = 2,
    parameter BULK_PORTS  = 4
) (
    input wire clk,
    input wire rst,

    input wire [3:0] cfg_rank_bits,
    input wire [EPOCH_BITS-1:0] cfg_epoch,
    input wire cfg_lock_hold,

    // sb head item
    input  wire                                      sb_grp_valid,
    input  wire [                               1:0] sb_grp_kind,
    input  wire [            $clog2(SB_ENTRIES)-1:0] sb_grp_head,
    input  wire [         $clog2(GROUP_LINES+1)-1:0] sb_grp_count,
    input  wire [                    EPOCH_BITS-1:0] sb_grp_epoch,
    input  wire                                      sb_grp_next_valid,
    input  wire [            $clog2(SB_ENTRIES)-1:0] sb_grp_next_head,
    input  wire [         $clog2(GROUP_LINES+1)-1:0] sb_grp_next_count,
    input  wire [                               3:0] sb_grp_amo_op,
    /* verilator lint_off UNUSEDSIGNAL */
    // an amo is aligned, so its two low offset bits are zero
    input  wire [                               5:0] sb_grp_amo_offset,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                               1:0] sb_grp_amo_size,
    input  wire [                              63:0] sb_grp_amo_operand,
    input  wire [SB_ENTRIES*`HSB_LINE_ADDR_BITS-1:0] sb_entry_line,
    input  wire [                    SB_ENTRIES-1:0] sb_entry_full,
    output wire                                      grp_sb_merge_valid,
    output wire [            $clog2(SB_ENTRIES)-1:0] grp_sb_merge_index,
    output wire [           `HSB_LINE_DATA_BITS-1:0] grp_sb_merge_data,
    output wire [ BULK_PORTS*$clog2(SB_ENTRIES)-1:0] grp_sb_read_index,
    input  wire [BULK_PORTS*`HSB_LINE_DATA_BITS-1:0] sb_grp_read_data,
    output wire                                      grp_sb_done,

    // maintenance pipeline requests
    output wire                           grp_l1_valid,
    output wire [                    1:0] grp_l1_op,
    output wire [`HSB_LINE_ADDR_BITS-1:0] grp_l1_line,
    output wire [$clog2(GROUP_LINES)-1:0] grp_l1_slot,
    output wire                           grp_l1_need_data,
    output wire                           grp_l1_pass,
    input  wire                           l1_grp_ready,
    input  wire                           l1_grp_res_valid,
    input  wire [                    2:0] l1_grp_res_code,
    input  wire [$clog2(GROUP_LINES)-1:0] l1_grp_res_slot,
    input  wire [    $clog2(L1_WAYS)-1:0] l1_grp_res_way,
    /* verilator lint_off UNUSEDSIGNAL */
    // squash is tracked by result order, so the echoed pass bit is not needed
    input  wire                           l1_grp_res_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                           l1_rdata_valid,
    input  wire [                    1:0] l1_rdata_dest,
    input  wire [                    7:0] l1_rdata_tag,
    input  wire [`HSB_LINE_DATA_BITS-1:0] l1_rdata,

    // lines of the head and next group, for the way walk and the victim choice
    output wire [                    GROUP_LINES-1:0] grp_l1_head_valid,
    output wire [GROUP_LINES*`HSB_LINE_ADDR_BITS-1:0] grp_l1_head_line,
    output wire [                    GROUP_LINES-1:0] grp_l1_next_valid,
    output wire [GROUP_LINES*`HSB_LINE_ADDR_BITS-1:0] grp_l1_next_line,

    // bulk write and unlock
    output wire [                    BULK_PORTS-1:0] grp_l1_bw_valid,
    output wire [    BULK_PORTS*$clog2(L1_SETS)-1:0] grp_l1_bw_set,
    output wire [    BULK_PORTS*$clog2(L1_WAYS)-1:0] grp_l1_bw_way,
    output wire [BULK_PORTS*`HSB_LINE_DATA_BITS-1:0] grp_l1_bw_data,
    input  wire [                    BULK_PORTS-1:0] l1_grp_bw_grant,
    output wire                                      grp_l1_unlock,

    // ownership requests
    output wire                           grp_mshr_pf_valid,
    output wire [`HSB_LINE_ADDR_BITS-1:0] grp_mshr_pf_line,
    input  wire                           mshr_grp_pf_ready,
    input  wire                           mshr_grp_pf_fill_valid,
    input  wire [`HSB_LINE_ADDR_BITS-1:0] mshr_grp_pf_fill_line,
    input  wire                           mshr_grp_pf_nack_valid,
    input  wire [`HSB_LINE_ADDR_BITS-1:0] mshr_grp_pf_nack_line,
    output wire                           grp_mshr_ord_valid,
    output wire [`HSB_LINE_ADDR_BITS-1:0] grp_mshr_ord_line,
    output wire                           grp_mshr_ord_upgrade,
    output wire [    $clog2(L1_WAYS)-1:0] grp_mshr_ord_way,
    output wire [$clog2(GROUP_LINES)-1:0] grp_mshr_ord_slot,
    input  wire                           mshr_grp_ord_ready,

    // fills taken by the maintenance pipeline
    input wire                           mshr_l1_fill_valid,
    input wire [`HSB_LINE_ADDR_BITS-1:0] mshr_l1_fill_line,
    input wire                           l1_mshr_fill_ready,

    input wire snp_park_empty,

    // fence and amo completion
    output wire        s_fence_done,
    output wire        s_amo_resp_valid,
    output wire [63:0] s_amo_resp_data,
    output wire        grp_amo_busy,
    output wire        grp_ev_group
);

  localparam LINE_BITS = `HSB_LINE_ADDR_BITS;
  localparam SB_IDX_BITS = $clog2(SB_ENTRIES);
  localparam SET_BITS = $clog2(L1_SETS);
  localparam WAY_BITS = $clog2(L1_WAYS);
  localparam SLOT_BITS = $clog2(GROUP_LINES);
  localparam COUNT_BITS = $clog2(GROUP_LINES + 1);
  localparam RANK_BITS = $clog2(L1_SETS * L1_WAYS);
  localparam KEY_BITS = RANK_BITS + 1;
  localparam NODES = 2 * GROUP_LINES - 1;
  localparam PORT_BITS = $clog2(BULK_PORTS);
  localparam ROUND_BITS = COUNT_BITS - PORT_BITS;
  localparam SUM_BITS = SB_IDX_BITS + SLOT_BITS + 1;
  localparam TAG_BITS = 8;
  localparam BANK_SLOTS = 2 * GROUP_LINES;
  localparam BANK_BITS = SLOT_BITS + 1;
  localparam [GROUP_LINES-1:0] NO_SLOTS = 0;
  localparam [GROUP_LINES-1:0] ONE_SLOT = 1;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_RUN = 3'd1;
  localparam [2:0] STATE_COMPUTE = 3'd2;
  localparam [2:0] STATE_WRITE = 3'd3;
  localparam [2:0] STATE_FENCE = 3'd4;

  // sb index of a slot, the carry drops out of the wrap
  function [SB_IDX_BITS-1:0] entry_of;
    input [SB_IDX_BITS-1:0] head;
    input [SLOT_BITS:0] slot;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SUM_BITS-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      sum = {{(SLOT_BITS + 1) {1'b0}}, head} + {{SB_IDX_BITS{1'b0}}, slot};
      entry_of = sum[SB_IDX_BITS-1:0];
    end
  endfunction

  integer i;

  // item state
  reg [2:0] state_reg;
  reg [1:0] kind_reg;
  reg [SB_IDX_BITS-1:0] head_reg;
  reg [COUNT_BITS-1:0] count_reg;
  reg [LINE_BITS-1:0] line_reg[0:GROUP_LINES-1];
  reg [WAY_BITS-1:0] way_reg[0:GROUP_LINES-1];
  reg [GROUP_LINES-1:0] full_reg;

  // per-slot progress
  reg [GROUP_LINES-1:0] locked_reg;
  reg [GROUP_LINES-1:0] issued_reg;
  reg [GROUP_LINES-1:0] need_reg;
  reg [GROUP_LINES-1:0] merged_reg;
  reg [GROUP_LINES-1:0] probe_reg;
  reg [GROUP_LINES-1:0] prefetch_reg;
  reg [GROUP_LINES-1:0] pending_reg;

  // next sealed group
  reg next_valid_reg;
  reg [SB_IDX_BITS-1:0] next_head_reg;
  reg [COUNT_BITS-1:0] next_count_reg;
  reg [LINE_BITS-1:0] next_line_reg[0:GROUP_LINES-1];
  reg [GROUP_LINES-1:0] next_full_reg;
  reg [GROUP_LINES-1:0] next_probe_reg;
  reg [GROUP_LINES-1:0] next_prefetch_reg;
  reg [GROUP_LINES-1:0] next_pending_reg;

  // probes in the maintenance pipeline, two stages, with the bank they belong to
  reg [1:0] flight_valid_reg;
  reg [1:0] flight_next_reg;
  reg [SLOT_BITS-1:0] flight_slot_reg;

  // fills and prefetch ends seen one cycle late
  reg fill_seen_reg;
  reg [LINE_BITS-1:0] fill_line_reg;
  reg end_fill_reg;
  reg [LINE_BITS-1:0] end_fill_line_reg;
  reg end_nack_reg;
  reg [LINE_BITS-1:0] end_nack_line_reg;

  // prefetch offers refused in the current round
  reg [BANK_SLOTS-1:0] refused_reg;

  // request to the maintenance pipeline
  reg req_valid_reg;
  reg [1:0] req_op_reg;
  reg [SLOT_BITS-1:0] req_slot_reg;
  reg req_next_reg;
  reg req_need_reg;
  reg req_pass_reg;
  reg pass_reg;
  reg phase_reg;
  reg hold_reg;
  reg failed_reg;
  reg probe_lead_reg;
  reg probe_first_reg;

  // ordered request
  reg ord_valid_reg;
  reg ord_wait_reg;
  reg ord_filled_reg;
  reg [SLOT_BITS-1:0] ord_slot_reg;
  reg ord_upgrade_reg;
  reg [WAY_BITS-1:0] ord_way_reg;

  // amo
  reg [3:0] amo_op_reg;
  reg [5:2] amo_offset_reg;
  reg amo_word_reg;
  reg [63:0] amo_operand_reg;
  reg [63:0] amo_old_reg;
  reg [63:0] amo_new_reg;

  wire state_idle = state_reg == STATE_IDLE;
  wire state_run = state_reg == STATE_RUN;
  wire state_compute = state_reg == STATE_COMPUTE;
  wire state_write = state_reg == STATE_WRITE;
  wire state_fence = state_reg == STATE_FENCE;
  wire state_busy = state_run || state_compute || state_write;
  wire kind_amo = kind_reg == `HSB_ITEM_AMO;

  // group membership
  wire [GROUP_LINES-1:0] member;
  wire [GROUP_LINES-1:0] next_member;
  wire [GROUP_LINES-1:0] fetch_member;

  // the head is read from the sb only when idle, the next group only when busy
  wire [SB_IDX_BITS-1:0] fetch_head = state_idle ? sb_grp_head : sb_grp_next_head;
  wire [COUNT_BITS-1:0] fetch_count = state_idle ? sb_grp_count : sb_grp_next_count;

  genvar s;
  generate
    for (s = 0; s < GROUP_LINES; s = s + 1) begin : g_member
      localparam [COUNT_BITS-1:0] SLOT_COUNT = s;
      assign member[s] = count_reg > SLOT_COUNT;
      assign next_member[s] = next_count_reg > SLOT_COUNT;
      assign fetch_member[s] = fetch_count > SLOT_COUNT;
    end
  endgenerate

  // item lines seen by the l1
  assign grp_l1_head_valid = state_busy ? member : NO_SLOTS;
  assign grp_l1_next_valid = next_valid_reg ? next_member : NO_SLOTS;

  generate
    for (s = 0; s < GROUP_LINES; s = s + 1) begin : g_export
      assign grp_l1_head_line[s*LINE_BITS+:LINE_BITS] = line_reg[s];
      assign grp_l1_next_line[s*LINE_BITS+:LINE_BITS] = next_line_reg[s];
    end
  endgenerate

  // item take and next-group fetch
  wire take = state_idle && sb_grp_valid;
  wire take_lines = take && sb_grp_kind != `HSB_ITEM_FENCE;
  wire write_last;
  wire next_fetch = state_busy && !write_last && sb_grp_next_valid && !next_valid_reg;
  wire promote = write_last && next_valid_reg;
  wire start = take || promote;

  // ranks follow cfg_rank_bits every cycle rather than being kept from the take,
  // so an item held over a change of modulus locks in the order of the new one
  wire [RANK_BITS-1:0] rank_mask = ~({RANK_BITS{1'b1}} << cfg_rank_bits);
  wire [LINE_BITS-1:0] fetch_line[0:GROUP_LINES-1];
  wire [GROUP_LINES-1:0] fetch_full;

  generate
    for (s = 0; s < GROUP_LINES; s = s + 1) begin : g_fetch
      localparam [SLOT_BITS:0] SLOT_INDEX = s;
      wire [SB_IDX_BITS-1:0] entry = entry_of(fetch_head, SLOT_INDEX);
      assign fetch_line[s] = sb_entry_line[entry*LINE_BITS+:LINE_BITS];
      assign fetch_full[s] = sb_entry_full[entry];
    end
  endgenerate

  // results
  wire result_probe = l1_grp_res_valid && flight_valid_reg[1] &&
      (l1_grp_res_code == `HSB_GRES_OWNED || l1_grp_res_code == `HSB_GRES_NOT_OWNED);
  wire result_not_owned = result_probe && l1_grp_res_code == `HSB_GRES_NOT_OWNED;
  wire result_locked = l1_grp_res_valid && l1_grp_res_code == `HSB_GRES_LOCKED;
  wire result_fail = state_run && l1_grp_res_valid &&
      (l1_grp_res_code == `HSB_GRES_FAIL_S || l1_grp_res_code == `HSB_GRES_FAIL_I);
  wire result_lock_done = l1_grp_res_valid &&
      (l1_grp_res_code == `HSB_GRES_LOCKED || l1_grp_res_code == `HSB_GRES_FAIL_S ||
       l1_grp_res_code == `HSB_GRES_FAIL_I || l1_grp_res_code == `HSB_GRES_SQUASHED);
  wire result_install = ord_wait_reg && l1_grp_res_valid &&
      l1_grp_res_code == `HSB_GRES_INSTALLED && l1_grp_res_slot == ord_slot_reg;
  wire [GROUP_LINES-1:0] result_slot = ONE_SLOT << l1_grp_res_slot;
  wire [GROUP_LINES-1:0] result_held = (result_locked || result_install) ? result_slot : NO_SLOTS;

  // merge data from the operation that set the lock
  wire [SLOT_BITS-1:0] merge_slot = l1_rdata_tag[SLOT_BITS-1:0];
  wire merge_tag_ok = l1_rdata_tag[TAG_BITS-1:SLOT_BITS] == 0;
  wire merge_owner = locked_reg[merge_slot] || (ord_wait_reg && ord_slot_reg == merge_slot);
  wire merge = state_run && !rst && l1_rdata_valid && l1_rdata_dest == `HSB_RDST_MERGE &&
      merge_tag_ok && member[merge_slot] && need_reg[merge_slot] && !merged_reg[merge_slot] &&
      merge_owner;

  assign grp_sb_merge_valid = merge;
  assign grp_sb_merge_index = entry_of(head_reg, {1'b0, merge_slot});
  assign grp_sb_merge_data  = l1_rdata;

  // a fill of an item line, and the end of a prefetch of one
  wire [GROUP_LINES-1:0] fill_match;
  wire [GROUP_LINES-1:0] next_fill_match;
  wire [GROUP_LINES-1:0] arrived;
  wire [GROUP_LINES-1:0] next_arrived;

  generate
    for (s = 0; s < GROUP_LINES; s = s + 1) begin : g_fill
      assign fill_match[s] = fill_seen_reg && line_reg[s] == fill_line_reg;
      assign next_fill_match[s] = fill_seen_reg && next_line_reg[s] == fill_line_reg;
      assign arrived[s] = (end_fill_reg && line_reg[s] == end_fill_line_reg) ||
          (end_nack_reg && line_reg[s] == end_nack_line_reg);
      assign next_arrived[s] = (end_fill_reg && next_line_reg[s] == end_fill_line_reg) ||
          (end_nack_reg && next_line_reg[s] == end_nack_line_reg);
    end
  endgenerate

  // lowest probe slots, and the prefetch offer over both banks, head first
  // A refused offer is set aside until every other wanted line has been offered,
  // so that a busy line does not hold up the rest. A line whose prefetch has just
  // ended is not offered, because a nacked entry frees at once and would take it.
  wire [BANK_SLOTS-1:0] prefetch_want = {
    next_prefetch_reg & ~next_arrived, state_run ? prefetch_reg & ~arrived : NO_SLOTS
  };
  wire [BANK_SLOTS-1:0] prefetch_fresh = prefetch_want & ~refused_reg;
  wire prefetch_round_over = prefetch_fresh == 0;
  wire [BANK_SLOTS-1:0] prefetch_offer = prefetch_round_over ? prefetch_want : prefetch_fresh;
  reg [SLOT_BITS-1:0] probe_slot;
  reg [SLOT_BITS-1:0] next_probe_slot;
  reg [BANK_BITS-1:0] prefetch_pick;

  always @* begin
    probe_slot = 0;
    next_probe_slot = 0;
    prefetch_pick = 0;
    for (i = GROUP_LINES - 1; i >= 0; i = i - 1) begin
      if (probe_reg[i]) probe_slot = i[SLOT_BITS-1:0];
      if (next_probe_reg[i]) next_probe_slot = i[SLOT_BITS-1:0];
    end
    for (i = BANK_SLOTS - 1; i >= 0; i = i - 1) begin
      if (prefetch_offer[i]) prefetch_pick = i[BANK_BITS-1:0];
    end
  end

  // smallest unlocked rank
  wire req_lock_pending = req_valid_reg && req_op_reg == `HSB_GOP_LOCK;
  wire [GROUP_LINES-1:0] req_slot_mask = ONE_SLOT << req_slot_reg;
  wire [GROUP_LINES-1:0] candidate = member & ~locked_reg & ~issued_reg &
      ~(req_lock_pending ? req_slot_mask : NO_SLOTS);
  wire [KEY_BITS-1:0] node_key[0:NODES-1];
  wire [SLOT_BITS-1:0] node_slot[0:NODES-1];

  generate
    for (s = 0; s < GROUP_LINES; s = s + 1) begin : g_leaf
      localparam [SLOT_BITS-1:0] SLOT_INDEX = s;
      assign node_key[GROUP_LINES-1+s]  = {~candidate[s], line_reg[s][RANK_BITS-1:0] & rank_mask};
      assign node_slot[GROUP_LINES-1+s] = SLOT_INDEX;
    end
    for (s = 0; s < GROUP_LINES - 1; s = s + 1) begin : g_node
      wire left = node_key[2*s+1] <= node_key[2*s+2];
      assign node_key[s]  = left ? node_key[2*s+1] : node_key[2*s+2];
      assign node_slot[s] = left ? node_slot[2*s+1] : node_slot[2*s+2];
    end
  endgenerate

  wire pick_valid = !node_key[0][KEY_BITS-1];
  wire [SLOT_BITS-1:0] pick_slot = node_slot[0];

  // request selection
  // locks go first and probes fill the cycles in which no lock may issue, head
  // before next group
  // a lock waits while its own line has a prefetch queued or in flight, so that
  // a line on its way is not asked for again on the reserved mshr. The first lock
  // does not wait for the other lines, so the locks overlap their prefetches
  // after a failed lock the next item probes every line before its first lock,
  // so that its missing lines are prefetched together
  // a first lock already loaded when the hold rises is withdrawn at the output,
  // because it would otherwise reach the pipeline in that cycle
  wire epoch_hold = cfg_lock_hold && sb_grp_epoch == cfg_epoch;
  wire first_lock = req_lock_pending && !phase_reg;
  wire lock_withdraw = first_lock && epoch_hold;
  wire req_free = !req_valid_reg || l1_grp_ready || lock_withdraw;
  wire req_accept = grp_l1_valid && l1_grp_ready;
  wire probe_accept = req_accept && req_op_reg == `HSB_GOP_PROBE;
  wire probe_any = |probe_reg;
  wire lines_ready;
  wire head_flight = |(flight_valid_reg & ~flight_next_reg);
  wire first_ready = snp_park_empty && !epoch_hold;
  wire pick_waits = pending_reg[pick_slot] || prefetch_reg[pick_slot];
  wire lock_allowed = state_run && pick_valid && !hold_reg && !result_fail && !pick_waits &&
      (phase_reg || first_ready) &&
      !(probe_lead_reg && (probe_any || head_flight));
  wire load_lock = req_free && lock_allowed;
  wire load_probe = state_run && req_free && probe_any && !lock_allowed && !lines_ready;
  wire load_next_probe = state_busy && req_free && |next_probe_reg && !lock_allowed &&
      !load_probe && !write_last;
  wire load_need = kind_amo || !full_reg[pick_slot];
  wire [GROUP_LINES-1:0] load_lock_mask = load_lock ? ONE_SLOT << pick_slot : NO_SLOTS;
  wire [GROUP_LINES-1:0] accept_lock_mask = (req_accept && req_op_reg == `HSB_GOP_LOCK) ?
      req_slot_mask : NO_SLOTS;
  wire [GROUP_LINES-1:0] ord_slot_mask = ord_wait_reg ? ONE_SLOT << ord_slot_reg : NO_SLOTS;

  // prefetch sent or refused this cycle, by bank
  wire prefetch_send = grp_mshr_pf_valid && mshr_grp_pf_ready;
  wire prefetch_refuse = grp_mshr_pf_valid && !mshr_grp_pf_ready;
  wire [BANK_SLOTS-1:0] prefetch_picked = {{(BANK_SLOTS - 1) {1'b0}}, 1'b1} << prefetch_pick;
  wire [BANK_SLOTS-1:0] prefetch_sent = prefetch_send ? prefetch_picked : {BANK_SLOTS{1'b0}};

  // probe results, by bank
  wire result_next = flight_next_reg[1];
  wire [GROUP_LINES-1:0] not_owned = (result_not_owned && !result_next && state_run) ?
      result_slot & member : NO_SLOTS;
  wire [GROUP_LINES-1:0] next_not_owned = (result_not_owned && result_next) ?
      result_slot & next_member : NO_SLOTS;

  // lines already on their way are not probed again after a failed lock
  wire req_probe = req_valid_reg && !req_next_reg && req_op_reg == `HSB_GOP_PROBE;
  wire [GROUP_LINES-1:0] probe_busy = pending_reg | prefetch_reg |
      (req_probe ? req_slot_mask : NO_SLOTS) |
      ((flight_valid_reg[0] && !flight_next_reg[0]) ? ONE_SLOT << flight_slot_reg : NO_SLOTS) |
      (load_probe ? ONE_SLOT << probe_slot : NO_SLOTS);

  // no prefetch once the line's lock is under way
  wire [GROUP_LINES-1:0] prefetch_stop = locked_reg | issued_reg | ord_slot_mask |
      (req_lock_pending ? req_slot_mask : NO_SLOTS) | load_lock_mask |
      (result_fail ? result_slot : NO_SLOTS);

  // next values of the next-group bank, which a promotion moves to the head
  wire [GROUP_LINES-1:0] next_probe_load = load_next_probe ? ONE_SLOT << next_probe_slot : NO_SLOTS;
  wire [GROUP_LINES-1:0] next_probe_new = next_probe_reg & ~next_probe_load;
  wire [GROUP_LINES-1:0] next_prefetch_new = (next_prefetch_reg | next_not_owned) &
      ~prefetch_sent[BANK_SLOTS-1:GROUP_LINES] & ~next_fill_match & ~next_arrived;
  wire [GROUP_LINES-1:0] next_pending_new = (next_pending_reg |
      prefetch_sent[BANK_SLOTS-1:GROUP_LINES]) & ~next_arrived;

  assign grp_l1_valid = req_valid_reg && !lock_withdraw && !rst;
  assign grp_l1_op = req_op_reg;
  assign grp_l1_line = req_next_reg ? next_line_reg[req_slot_reg] : line_reg[req_slot_reg];
  assign grp_l1_slot = req_slot_reg;
  assign grp_l1_need_data = req_need_reg;
  assign grp_l1_pass = req_pass_reg;

  assign grp_mshr_pf_valid = |prefetch_want && !rst;
  assign grp_mshr_pf_line = prefetch_pick[SLOT_BITS] ? next_line_reg[prefetch_pick[SLOT_BITS-1:0]] :
      line_reg[prefetch_pick[SLOT_BITS-1:0]];

  // a fill of the line since the failed lock makes the result stale
  wire ord_fill_now = |(fill_match & (ONE_SLOT << ord_slot_reg));
  wire ord_stale = ord_filled_reg || ord_fill_now;

  assign grp_mshr_ord_valid = ord_valid_reg && !rst;
  assign grp_mshr_ord_line = line_reg[ord_slot_reg];
  assign grp_mshr_ord_upgrade = ord_upgrade_reg && !ord_stale;
  assign grp_mshr_ord_way = ord_way_reg;
  assign grp_mshr_ord_slot = ord_slot_reg;

  // every line locked and full, counting the result and merge of this cycle
  wire [GROUP_LINES-1:0] locked_now = locked_reg | result_held;
  wire [GROUP_LINES-1:0] merged_now = merged_reg | (merge ? ONE_SLOT << merge_slot : NO_SLOTS);
  wire [GROUP_LINES-1:0] issued_now = issued_reg & ~(result_lock_done ? result_slot : NO_SLOTS);
  wire req_head = req_valid_reg && !req_next_reg;
  assign lines_ready = &(locked_now | ~member) && &(merged_now | ~need_reg | ~member) &&
      !req_head && issued_now == 0 && !hold_reg && !ord_wait_reg;

  // bulk write, port p takes slots p, p+BULK_PORTS, ...
  wire [BULK_PORTS-1:0] port_more;

  genvar p;
  generate
    for (p = 0; p < BULK_PORTS; p = p + 1) begin : g_port
      localparam [PORT_BITS-1:0] PORT_INDEX = p;
      reg [ROUND_BITS-1:0] round_reg;
      wire [COUNT_BITS-1:0] slot = {round_reg, PORT_INDEX};
      wire offer = state_write && slot < count_reg && !rst;
      wire [ROUND_BITS-1:0] round_next = round_reg + {{(ROUND_BITS - 1) {1'b0}}, 1'b1};
      wire [COUNT_BITS-1:0] slot_next = {round_next, PORT_INDEX};
      wire [`HSB_LINE_DATA_BITS-1:0] read_data = sb_grp_read_data[p*`HSB_LINE_DATA_BITS+: `HSB_LINE_DATA_BITS];
      reg [`HSB_LINE_DATA_BITS-1:0] write_data;

      // amo result replaces its doubleword
      always @* begin
        write_data = read_data;
        if (kind_amo) write_data[{amo_offset_reg[5:3], 6'd0}+:64] = amo_new_reg;
      end

      assign port_more[p] = offer && !(l1_grp_bw_grant[p] && slot_next >= count_reg);
      assign grp_l1_bw_valid[p] = offer;
      assign grp_l1_bw_set[p*SET_BITS+:SET_BITS] = line_reg[slot[SLOT_BITS-1:0]][SET_BITS-1:0];
      assign grp_l1_bw_way[p*WAY_BITS+:WAY_BITS] = way_reg[slot[SLOT_BITS-1:0]];
      assign grp_l1_bw_data[p*`HSB_LINE_DATA_BITS+:`HSB_LINE_DATA_BITS] = write_data;
      assign grp_sb_read_index[p*SB_IDX_BITS+:SB_IDX_BITS] = entry_of(head_reg, slot);

      always @(posedge clk) begin
        if (rst || !state_write) round_reg <= 0;
        else if (offer && l1_grp_bw_grant[p]) round_reg <= round_next;
      end
    end
  endgenerate

  // amo alu
  wire [63:0] amo_new;
  wire [63:0] amo_old_value;

  hsb_grp_amo u_amo (
      .op       (amo_op_reg),
      .word     (amo_word_reg),
      .high_word(amo_offset_reg[2]),
      .old_dword(amo_old_reg),
      .operand  (amo_operand_reg),
      .new_dword(amo_new),
      .old_value(amo_old_value)
  );

  // completion in the cycle of the last bulk-write grant
  assign write_last = state_write && port_more == 0;
  assign grp_sb_done = (write_last || state_fence) && !rst;
  assign grp_l1_unlock = write_last && !rst;
  assign grp_ev_group = grp_l1_unlock;
  assign s_fence_done = state_fence;
  assign s_amo_resp_valid = grp_l1_unlock && kind_amo;
  assign s_amo_resp_data = amo_old_value;
  assign grp_amo_busy = kind_amo && state_busy;

  // state
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_IDLE;
      kind_reg  <= `HSB_ITEM_GROUP;
      head_reg  <= 0;
      count_reg <= 0;
    end else begin
      case (state_reg)
        STATE_IDLE:
        if (sb_grp_valid) begin
          state_reg <= sb_grp_kind == `HSB_ITEM_FENCE ? STATE_FENCE : STATE_RUN;
          kind_reg  <= sb_grp_kind;
          head_reg  <= sb_grp_head;
          count_reg <= sb_grp_kind == `HSB_ITEM_FENCE ? 0 : sb_grp_count;
        end
        STATE_RUN: if (lines_ready) state_reg <= kind_amo ? STATE_COMPUTE : STATE_WRITE;
        STATE_COMPUTE: state_reg <= STATE_WRITE;
        STATE_WRITE:
        if (promote) begin
          state_reg <= STATE_RUN;
          kind_reg  <= `HSB_ITEM_GROUP;
          head_reg  <= next_head_reg;
          count_reg <= next_count_reg;
        end else if (write_last) begin
          state_reg <= STATE_IDLE;
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  // lines and amo operands of the item and of the next group
  always @(posedge clk) begin
    if (take_lines) begin
      for (i = 0; i < GROUP_LINES; i = i + 1) line_reg[i] <= fetch_line[i];
      full_reg        <= fetch_full;
      amo_op_reg      <= sb_grp_amo_op;
      amo_offset_reg  <= sb_grp_amo_offset[5:2];
      amo_word_reg    <= sb_grp_amo_size == 2'd2;
      amo_operand_reg <= sb_grp_amo_operand;
    end else if (promote) begin
      for (i = 0; i < GROUP_LINES; i = i + 1) line_reg[i] <= next_line_reg[i];
      full_reg <= next_full_reg;
    end
    if (next_fetch) begin
      for (i = 0; i < GROUP_LINES; i = i + 1) next_line_reg[i] <= fetch_line[i];
      next_head_reg  <= sb_grp_next_head;
      next_count_reg <= sb_grp_next_count;
      next_full_reg  <= fetch_full;
    end
    for (i = 0; i < GROUP_LINES; i = i + 1) begin
      if (result_held[i]) way_reg[i] <= l1_grp_res_way;
    end
    if (merge && kind_amo) amo_old_reg <= l1_rdata[{amo_offset_reg[5:3], 6'd0}+:64];
    if (state_compute) amo_new_reg <= amo_new;
  end

  // per-slot progress
  always @(posedge clk) begin
    if (rst || start || write_last) begin
      locked_reg <= 0;
      issued_reg <= 0;
      need_reg   <= 0;
      merged_reg <= 0;
      if (!rst && promote) begin
        probe_reg    <= next_probe_new;
        prefetch_reg <= next_prefetch_new;
        pending_reg  <= next_pending_new;
      end else begin
        probe_reg    <= (!rst && take_lines) ? fetch_member : NO_SLOTS;
        prefetch_reg <= NO_SLOTS;
        pending_reg  <= NO_SLOTS;
      end
    end else begin
      locked_reg <= locked_reg | result_held;
      issued_reg <= (issued_reg | accept_lock_mask) & ~(result_lock_done ? result_slot : NO_SLOTS);
      if (result_fail) need_reg <= need_reg | result_slot;
      else if (load_lock)
        need_reg <= load_need ? need_reg | load_lock_mask : need_reg & ~load_lock_mask;
      if (merge) merged_reg <= merged_reg | (ONE_SLOT << merge_slot);
      if (result_fail)
        probe_reg <= kind_amo ? 0 : member & ~locked_reg & ~result_slot & ~probe_busy;
      else
        probe_reg <= probe_reg & ~(load_probe ? ONE_SLOT << probe_slot : NO_SLOTS) & ~load_lock_mask;
      if (!state_run) prefetch_reg <= 0;
      else
        prefetch_reg <= (prefetch_reg | not_owned) & ~prefetch_sent[GROUP_LINES-1:0] &
            ~prefetch_stop & ~fill_match & ~arrived;
      pending_reg <= (pending_reg | prefetch_sent[GROUP_LINES-1:0]) & ~arrived;
    end
  end

  // next-group bank
  always @(posedge clk) begin
    if (rst || write_last) begin
      next_valid_reg    <= 1'b0;
      next_probe_reg    <= NO_SLOTS;
      next_prefetch_reg <= NO_SLOTS;
      next_pending_reg  <= NO_SLOTS;
    end else if (next_fetch) begin
      next_valid_reg    <= 1'b1;
      next_probe_reg    <= fetch_member;
      next_prefetch_reg <= NO_SLOTS;
      next_pending_reg  <= NO_SLOTS;
    end else begin
      next_probe_reg    <= next_probe_new;
      next_prefetch_reg <= next_prefetch_new;
      next_pending_reg  <= next_pending_new;
    end
  end

  // refused offers, forgotten when the banks change
  always @(posedge clk) begin
    if (rst || start || write_last || next_fetch) refused_reg <= {BANK_SLOTS{1'b0}};
    else if (prefetch_round_over)
      refused_reg <= prefetch_refuse ? prefetch_picked : {BANK_SLOTS{1'b0}};
    else if (prefetch_refuse) refused_reg <= refused_reg | prefetch_picked;
  end

  // probe flight, fill sighting and prefetch ends
  // fills and ends are matched a cycle after the pipeline took the fill, by which
  // time every probe that missed it has reported, and its mshr still refuses a
  // prefetch of the line
  always @(posedge clk) begin
    if (rst) begin
      flight_valid_reg <= 2'b00;
      flight_next_reg  <= 2'b00;
      fill_seen_reg    <= 1'b0;
      end_fill_reg     <= 1'b0;
      end_nack_reg     <= 1'b0;
    end else begin
      flight_valid_reg[0] <= probe_accept && !(write_last && !req_next_reg);
      flight_valid_reg[1] <= flight_valid_reg[0] && !(write_last && !flight_next_reg[0]);
      flight_next_reg[0] <= req_next_reg && !write_last;
      flight_next_reg[1] <= flight_next_reg[0] && !write_last;
      flight_slot_reg <= req_slot_reg;
      fill_seen_reg <= mshr_l1_fill_valid && l1_mshr_fill_ready;
      end_fill_reg <= mshr_grp_pf_fill_valid;
      end_nack_reg <= mshr_grp_pf_nack_valid;
    end
    fill_line_reg     <= mshr_l1_fill_line;
    end_fill_line_reg <= mshr_grp_pf_fill_line;
    end_nack_line_reg <= mshr_grp_pf_nack_line;
  end

  // pipeline request
  always @(posedge clk) begin
    if (rst) begin
      req_valid_reg   <= 1'b0;
      req_op_reg      <= `HSB_GOP_PROBE;
      req_slot_reg    <= 0;
      req_next_reg    <= 1'b0;
      req_need_reg    <= 1'b0;
      req_pass_reg    <= 1'b0;
      pass_reg        <= 1'b0;
      phase_reg       <= 1'b0;
      hold_reg        <= 1'b0;
      failed_reg      <= 1'b0;
      probe_lead_reg  <= 1'b0;
      probe_first_reg <= 1'b0;
    end else begin
      if (load_lock || load_probe || load_next_probe) begin
        req_valid_reg <= 1'b1;
        req_op_reg    <= load_lock ? `HSB_GOP_LOCK : `HSB_GOP_PROBE;
        req_slot_reg  <= load_lock ? pick_slot : load_probe ? probe_slot : next_probe_slot;
        req_next_reg  <= load_next_probe;
        req_need_reg  <= load_lock && load_need;
        req_pass_reg  <= pass_reg;
      end else if (req_accept || lock_withdraw) begin
        req_valid_reg <= 1'b0;
      end else if (promote) begin
        req_next_reg <= 1'b0;
      end

      // failed lock flips the pass for every later lock. A locked fill that finds
      // no way also reports a failure, but it leaves the squash in the pipeline as
      // it was, so the pass must stay
      if (result_fail && !ord_wait_reg) pass_reg <= ~pass_reg;

      if (start) phase_reg <= 1'b0;
      else if (req_accept && req_op_reg == `HSB_GOP_LOCK) phase_reg <= 1'b1;

      // probe policy
      if (start) begin
        failed_reg     <= 1'b0;
        probe_lead_reg <= take ? probe_first_reg : failed_reg;
      end else if (result_fail) begin
        failed_reg <= 1'b1;
      end
      if (write_last) probe_first_reg <= failed_reg;

      if (result_fail) hold_reg <= 1'b1;
      else if (!ord_wait_reg && !ord_valid_reg && issued_reg == 0 && !req_lock_pending)
        hold_reg <= 1'b0;
    end
  end

  // ordered request on the reserved mshr
  // a fill of the line behind the failed lock can leave the line owned, in another
  // way or gone again, and an upgrade could then get a dataless grant for a line
  // the l1 does not hold. The request goes out as ReadUnique instead, which is
  // always granted with data. The fill's mshr keeps the request out until then
  always @(posedge clk) begin
    if (rst) begin
      ord_valid_reg   <= 1'b0;
      ord_wait_reg    <= 1'b0;
      ord_filled_reg  <= 1'b0;
      ord_slot_reg    <= 0;
      ord_upgrade_reg <= 1'b0;
      ord_way_reg     <= 0;
    end else if (result_fail) begin
      ord_valid_reg   <= 1'b1;
      ord_wait_reg    <= 1'b1;
      ord_filled_reg  <= |(fill_match & result_slot);
      ord_slot_reg    <= l1_grp_res_slot;
      ord_upgrade_reg <= l1_grp_res_code == `HSB_GRES_FAIL_S;
      ord_way_reg     <= l1_grp_res_way;
    end else begin
      if (ord_valid_reg && ord_stale) ord_upgrade_reg <= 1'b0;
      if (mshr_grp_ord_ready) ord_valid_reg <= 1'b0;
      if (result_install) ord_wait_reg <= 1'b0;
    end
  end

endmodule
