`include "hsb_defs.vh"

module hsb_grp_checker #(
    parameter SB_ENTRIES  = 32,
    parameter L1_SETS     = 128,
    parameter L1_WAYS     = 8,
    parameter GROUP_LINES = 16,
    parameter EPOCH_BITS  = 2,
    parameter BULK_PORTS  = 4
) (
    input logic                                  clk,
    input logic                                  rst,
    input logic [                           3:0] cfg_rank_bits,
    input logic [                EPOCH_BITS-1:0] cfg_epoch,
    input logic                                  cfg_lock_hold,
    input logic                                  sb_grp_valid,
    input logic [                           1:0] sb_grp_kind,
    input logic [        $clog2(SB_ENTRIES)-1:0] sb_grp_head,
    input logic [     $clog2(GROUP_LINES+1)-1:0] sb_grp_count,
    input logic [                EPOCH_BITS-1:0] sb_grp_epoch,
    input logic                                  sb_grp_next_valid,
    input logic [        $clog2(SB_ENTRIES)-1:0] sb_grp_next_head,
    input logic [     $clog2(GROUP_LINES+1)-1:0] sb_grp_next_count,
    input logic [                           5:0] sb_grp_amo_offset,
    input logic [                           1:0] sb_grp_amo_size,
    input logic [             SB_ENTRIES*42-1:0] sb_entry_line,
    input logic [                SB_ENTRIES-1:0] sb_entry_full,
    input logic                                  grp_sb_merge_valid,
    input logic [                         511:0] grp_sb_merge_data,
    input logic                                  grp_sb_done,
    input logic                                  grp_l1_valid,
    input logic [                           1:0] grp_l1_op,
    input logic [                          41:0] grp_l1_line,
    input logic [       $clog2(GROUP_LINES)-1:0] grp_l1_slot,
    input logic                                  grp_l1_need_data,
    input logic                                  grp_l1_pass,
    input logic                                  l1_grp_ready,
    input logic                                  l1_grp_res_valid,
    input logic [                           2:0] l1_grp_res_code,
    input logic [       $clog2(GROUP_LINES)-1:0] l1_grp_res_slot,
    input logic [           $clog2(L1_WAYS)-1:0] l1_grp_res_way,
    input logic [                BULK_PORTS-1:0] grp_l1_bw_valid,
    input logic [BULK_PORTS*$clog2(L1_SETS)-1:0] grp_l1_bw_set,
    input logic [BULK_PORTS*$clog2(L1_WAYS)-1:0] grp_l1_bw_way,
    input logic [            BULK_PORTS*512-1:0] grp_l1_bw_data,
    input logic [                BULK_PORTS-1:0] l1_grp_bw_grant,
    input logic                                  grp_l1_unlock,
    input logic                                  grp_mshr_pf_valid,
    input logic [                          41:0] grp_mshr_pf_line,
    input logic                                  mshr_grp_pf_ready,
    input logic                                  mshr_grp_pf_fill_valid,
    input logic [                          41:0] mshr_grp_pf_fill_line,
    input logic                                  mshr_grp_pf_nack_valid,
    input logic [                          41:0] mshr_grp_pf_nack_line,
    input logic                                  grp_mshr_ord_valid,
    input logic [                          41:0] grp_mshr_ord_line,
    input logic                                  grp_mshr_ord_upgrade,
    input logic [           $clog2(L1_WAYS)-1:0] grp_mshr_ord_way,
    input logic [       $clog2(GROUP_LINES)-1:0] grp_mshr_ord_slot,
    input logic                                  mshr_grp_ord_ready,
    input logic                                  mshr_l1_fill_valid,
    input logic [                          41:0] mshr_l1_fill_line,
    input logic                                  l1_mshr_fill_ready,
    input logic                                  snp_park_empty,
    input logic                                  s_fence_done,
    input logic                                  s_amo_resp_valid,
    input logic [                          63:0] s_amo_resp_data,
    input logic                                  take_lines,
    input logic                                  state_run,
    input logic                                  phase_reg,
    input logic                                  result_fail,
    input logic [                 GROUP_LINES-1:0] locked_reg,
    input logic [     $clog2(GROUP_LINES+1)-1:0] count_reg
);

  localparam SB_IDX_BITS = $clog2(SB_ENTRIES);
  localparam SET_BITS = $clog2(L1_SETS);
  localparam WAY_BITS = $clog2(L1_WAYS);
  localparam SLOT_BITS = $clog2(GROUP_LINES);
  localparam COUNT_BITS = $clog2(GROUP_LINES + 1);
  localparam RANK_BITS = $clog2(L1_SETS * L1_WAYS);

  function automatic logic [RANK_BITS-1:0] rank_of(input logic [RANK_BITS-1:0] line);
    return line & ~({RANK_BITS{1'b1}} << cfg_rank_bits);
  endfunction

  function automatic logic [41:0] head_line(input int slot);
    logic [SB_IDX_BITS-1:0] entry;
    entry = SB_IDX_BITS'((int'(sb_grp_head) + slot) % SB_ENTRIES);
    return sb_entry_line[entry*42+:42];
  endfunction

  // a line of the sb item that starts at head and holds count lines
  function automatic logic item_has_line(input logic [SB_IDX_BITS-1:0] head,
                                         input logic [COUNT_BITS-1:0] count,
                                         input logic [41:0] line);
    logic [SB_IDX_BITS-1:0] entry;
    item_has_line = 1'b0;
    for (int slot = 0; slot < GROUP_LINES; slot++) begin
      entry = SB_IDX_BITS'((int'(head) + slot) % SB_ENTRIES);
      if (slot < int'(count) && sb_entry_line[entry*42+:42] == line) item_has_line = 1'b1;
    end
  endfunction

  wire lock_req = grp_l1_valid && grp_l1_op == `HSB_GOP_LOCK;
  wire lock_accept = lock_req && l1_grp_ready;
  wire res_squashed = l1_grp_res_valid && l1_grp_res_code == `HSB_GRES_SQUASHED;
  wire res_failed = l1_grp_res_valid &&
      (l1_grp_res_code == `HSB_GRES_FAIL_S || l1_grp_res_code == `HSB_GRES_FAIL_I);
  wire res_held = l1_grp_res_valid &&
      (l1_grp_res_code == `HSB_GRES_LOCKED || l1_grp_res_code == `HSB_GRES_INSTALLED);
  wire res_installed = l1_grp_res_valid && l1_grp_res_code == `HSB_GRES_INSTALLED;
  wire ord_accept = grp_mshr_ord_valid && mshr_grp_ord_ready;

  // fills taken a cycle ago, whose decision stage comes after a lock result of now
  logic fill_taken;
  logic [41:0] fill_taken_line;

  always_ff @(posedge clk) begin
    fill_taken      <= !rst && mshr_l1_fill_valid && l1_mshr_fill_ready;
    fill_taken_line <= mshr_l1_fill_line;
  end

  // pass bit of each lock in flight, to know which pass a failure had
  logic fail_result_pass;
  logic [GROUP_LINES-1:0] flight_pass;

  always_ff @(posedge clk) begin
    if (lock_accept) flight_pass[grp_l1_slot] <= grp_l1_pass;
  end

  assign fail_result_pass = flight_pass[l1_grp_res_slot];

  // lock requests since the last unlock, less those squashed
  logic [GROUP_LINES-1:0] active;
  logic [RANK_BITS-1:0] active_rank[GROUP_LINES];
  logic [41:0] active_line[GROUP_LINES];
  logic [GROUP_LINES-1:0] held;
  logic [WAY_BITS-1:0] held_way[GROUP_LINES];
  logic phase_started;
  logic wait_install;
  logic [SLOT_BITS-1:0] fail_slot;
  logic fail_pass;
  logic fail_upgrade;
  logic [WAY_BITS-1:0] fail_way;
  logic [COUNT_BITS-1:0] written;
  logic ord_pending;
  logic ord_filled;

  wire fill_of_failed = fill_taken && fill_taken_line == active_line[fail_slot];

  always_ff @(posedge clk) begin
    if (rst || grp_l1_unlock) begin
      active        <= '0;
      held          <= '0;
      phase_started <= 1'b0;
      wait_install  <= 1'b0;
      written       <= '0;
    end else begin
      if (lock_accept) begin
        active[grp_l1_slot]      <= 1'b1;
        active_rank[grp_l1_slot] <= rank_of(grp_l1_line[RANK_BITS-1:0]);
        active_line[grp_l1_slot] <= grp_l1_line;
        phase_started            <= 1'b1;
      end
      if (res_squashed) active[l1_grp_res_slot] <= 1'b0;
      if (res_held) begin
        held[l1_grp_res_slot]     <= 1'b1;
        held_way[l1_grp_res_slot] <= l1_grp_res_way;
      end
      if (res_failed) begin
        wait_install <= 1'b1;
        fail_slot    <= l1_grp_res_slot;
        fail_pass    <= fail_result_pass;
        fail_upgrade <= l1_grp_res_code == `HSB_GRES_FAIL_S;
        fail_way     <= l1_grp_res_way;
      end else if (res_installed && l1_grp_res_slot == fail_slot) begin
        wait_install <= 1'b0;
      end
      written <= written + COUNT_BITS'($countones(grp_l1_bw_valid & l1_grp_bw_grant));
    end
  end

  // fills of the failed line behind its result, up to the request
  always_ff @(posedge clk) begin
    if (rst) begin
      ord_pending <= 1'b0;
      ord_filled  <= 1'b0;
    end else if (res_failed) begin
      ord_pending <= 1'b1;
      ord_filled  <= fill_taken && fill_taken_line == active_line[l1_grp_res_slot];
    end else if (ord_accept) begin
      ord_pending <= 1'b0;
      ord_filled  <= 1'b0;
    end else if (fill_of_failed) begin
      ord_filled <= 1'b1;
    end
  end

  // largest rank requested and not squashed
  logic                 any_active;
  logic [RANK_BITS-1:0] max_rank;

  always_comb begin
    any_active = 1'b0;
    max_rank   = '0;
    for (int s = 0; s < GROUP_LINES; s++) begin
      if (active[s] && (!any_active || active_rank[s] > max_rank)) max_rank = active_rank[s];
      if (active[s]) any_active = 1'b1;
    end
  end

  // group lines of distinct ranks
  logic ranks_distinct;

  always_comb begin
    ranks_distinct = 1'b1;
    for (int a = 0; a < GROUP_LINES; a++) begin
      for (int b = a + 1; b < GROUP_LINES; b++) begin
        if (b < int'(sb_grp_count) && rank_of(
                head_line(a) [RANK_BITS-1:0]
            ) == rank_of(
                head_line(b) [RANK_BITS-1:0]
            ))
          ranks_distinct = 1'b0;
      end
    end
  end

  logic [GROUP_LINES-1:0] members;
  logic                   offers_held;
  logic                   found;

  always_comb begin
    members = '0;
    for (int s = 0; s < GROUP_LINES; s++) if (s < int'(sb_grp_count)) members[s] = 1'b1;
    offers_held = 1'b1;
    found = 1'b0;
    for (int p = 0; p < BULK_PORTS; p++) begin
      if (grp_l1_bw_valid[p]) begin
        found = 1'b0;
        for (int s = 0; s < GROUP_LINES; s++) begin
          if (held[s] && members[s] && held_way[s] == grp_l1_bw_way[p*WAY_BITS+:WAY_BITS] &&
              active_line[s][SET_BITS-1:0] == grp_l1_bw_set[p*SET_BITS+:SET_BITS])
            found = 1'b1;
        end
        if (!found) offers_held = 1'b0;
      end
    end
  end

  wire [SB_IDX_BITS-1:0] lock_entry = SB_IDX_BITS'((int'(sb_grp_head) + int'(grp_l1_slot)) %
                                                   SB_ENTRIES);
  wire [COUNT_BITS-1:0] written_now = written + COUNT_BITS'($countones(
      grp_l1_bw_valid & l1_grp_bw_grant
  ));

  // a group never holds two lines of one rank
  a_group_ranks :
  assert property (@(posedge clk) disable iff (rst)
      sb_grp_valid && sb_grp_kind == `HSB_ITEM_GROUP |-> ranks_distinct);

  // Strictly ascending rank: every lock accepted since the last unlock has a
  // rank above every earlier accepted lock of this phase whose result was not
  // SQUASHED, and its slot is not already requested. A squashed lock leaves the
  // set when its result arrives, so its reissue is checked against the rest.
  a_lock_ascending :
  assert property (@(posedge clk) disable iff (rst) lock_accept |-> !any_active || rank_of(
      grp_l1_line[RANK_BITS-1:0]
  ) > max_rank);

  a_lock_once :
  assert property (@(posedge clk) disable iff (rst) lock_accept |-> !active[grp_l1_slot]);

  // between a failed lock and its install only locks of the failed pass are
  // accepted, and the pipeline squashes every one of them
  a_lock_after_fail :
  assert property (@(posedge clk) disable iff (rst)
      lock_accept && wait_install |-> grp_l1_pass == fail_pass);

  // first lock of a phase only after an empty parking buffer
  a_lock_park_empty :
  assert property (@(posedge clk) disable iff (rst) lock_req && !phase_started && !$past(
      lock_req
  ) |-> $past(
      snp_park_empty
  ));

  // every lock of a phase names a line of the head item, which stays until the unlock
  logic [SB_IDX_BITS-1:0] phase_head;

  always_ff @(posedge clk) begin
    if (lock_accept && !phase_started) phase_head <= sb_grp_head;
  end

  a_lock_head_item :
  assert property (@(posedge clk) disable iff (rst)
      lock_accept |-> sb_grp_valid && item_has_line(
      sb_grp_head, sb_grp_count, grp_l1_line
  ) && (!phase_started || sb_grp_head == phase_head));

  a_lock_need_data :
  assert property (@(posedge clk) disable iff (rst)
      lock_req |-> grp_l1_need_data == (sb_grp_kind == `HSB_ITEM_AMO || !sb_entry_full[lock_entry]));

  // ordered request names the failed line
  a_ord_failed :
  assert property (@(posedge clk) disable iff (rst)
      grp_mshr_ord_valid |-> wait_install && grp_mshr_ord_slot == fail_slot &&
      grp_mshr_ord_line == active_line[fail_slot] && (!grp_mshr_ord_upgrade || fail_upgrade) &&
      (!grp_mshr_ord_upgrade || grp_mshr_ord_way == fail_way));

  // bulk writes only with every line held
  a_write_locked :
  assert property (@(posedge clk) disable iff (rst)
      |grp_l1_bw_valid |-> sb_grp_valid && sb_grp_kind != `HSB_ITEM_FENCE &&
      (held & members) == members && offers_held);

  // unlock with done, after every line is written
  a_unlock_done :
  assert property (@(posedge clk) disable iff (rst) grp_l1_unlock |-> grp_sb_done);

  a_done_unlock :
  assert property (@(posedge clk) disable iff (rst)
      grp_sb_done && sb_grp_kind != `HSB_ITEM_FENCE |-> grp_l1_unlock);

  a_unlock_written :
  assert property (@(posedge clk) disable iff (rst)
      grp_l1_unlock |-> written_now == sb_grp_count && !wait_install);

  a_done_item :
  assert property (@(posedge clk) disable iff (rst) grp_sb_done |-> sb_grp_valid);

  a_fence_done :
  assert property (@(posedge clk) disable iff (rst)
      s_fence_done |-> grp_sb_done && sb_grp_kind == `HSB_ITEM_FENCE);

  a_amo_done :
  assert property (@(posedge clk) disable iff (rst)
      s_amo_resp_valid |-> grp_sb_done && sb_grp_kind == `HSB_ITEM_AMO);

  // an amo writes back the merged line, changed only in its own bytes
  logic [511:0] amo_line;
  logic [ 63:0] amo_bytes;
  logic [ 63:0] amo_dword;
  logic [ 63:0] amo_old;
  logic         amo_write_ok;

  always_ff @(posedge clk) begin
    if (grp_sb_merge_valid && sb_grp_kind == `HSB_ITEM_AMO) amo_line <= grp_sb_merge_data;
  end

  always_comb begin
    amo_bytes = (sb_grp_amo_size == 2'd3 ? 64'hff : 64'h0f) << sb_grp_amo_offset;
    amo_dword = amo_line[64*sb_grp_amo_offset[5:3]+:64];
    if (sb_grp_amo_size == 2'd3) amo_old = amo_dword;
    else amo_old = {32'd0, sb_grp_amo_offset[2] ? amo_dword[63:32] : amo_dword[31:0]};
    amo_write_ok = 1'b1;
    for (int b = 0; b < 64; b++)
    if (!amo_bytes[b] && grp_l1_bw_data[8*b+:8] != amo_line[8*b+:8]) amo_write_ok = 1'b0;
  end

  a_amo_write_line :
  assert property (@(posedge clk) disable iff (rst)
      grp_l1_bw_valid[0] && sb_grp_kind == `HSB_ITEM_AMO |-> amo_write_ok);

  a_amo_old_value :
  assert property (@(posedge clk) disable iff (rst) s_amo_resp_valid |-> s_amo_resp_data == amo_old);

  // no lock phase and no amo starts for an item of the held epoch
  wire epoch_held = cfg_lock_hold && sb_grp_epoch == cfg_epoch;
  wire first_lock_req = lock_req && !phase_started;

  a_lock_hold :
  assert property (@(posedge clk) disable iff (rst) lock_accept && !phase_started |-> !epoch_held);

  // probes report two cycles after the pipeline takes them, which the sequencer
  // relies on to tell head and next-group results apart
  a_probe_result :
  assert property (@(posedge clk) disable iff (rst)
      grp_l1_valid && l1_grp_ready && grp_l1_op == `HSB_GOP_PROBE |-> ##2 l1_grp_res_valid &&
      (l1_grp_res_code == `HSB_GRES_OWNED || l1_grp_res_code == `HSB_GRES_NOT_OWNED));

  // prefetches and probes only for lines of the head item or the next sealed group
  a_prefetch_line :
  assert property (@(posedge clk) disable iff (rst)
      grp_mshr_pf_valid && mshr_grp_pf_ready |-> sb_grp_valid &&
      (item_has_line(
      sb_grp_head, sb_grp_count, grp_mshr_pf_line
  ) || sb_grp_next_valid && item_has_line(
      sb_grp_next_head, sb_grp_next_count, grp_mshr_pf_line
  )));

  // a line whose prefetch ended is not offered again in the next cycle, when a
  // nacked entry is already free to take it
  a_prefetch_fill_end :
  assert property (@(posedge clk) disable iff (rst)
      mshr_grp_pf_fill_valid |=> !(grp_mshr_pf_valid && grp_mshr_pf_line == $past(
      mshr_grp_pf_fill_line
  )));

  a_prefetch_nack_end :
  assert property (@(posedge clk) disable iff (rst)
      mshr_grp_pf_nack_valid |=> !(grp_mshr_pf_valid && grp_mshr_pf_line == $past(
      mshr_grp_pf_nack_line
  )));

  a_probe_line :
  assert property (@(posedge clk) disable iff (rst)
      grp_l1_valid && grp_l1_op == `HSB_GOP_PROBE |-> sb_grp_valid &&
      (item_has_line(
      sb_grp_head, sb_grp_count, grp_l1_line
  ) || sb_grp_next_valid && item_has_line(
      sb_grp_next_head, sb_grp_next_count, grp_l1_line
  )));

  // handshakes hold until taken, except a first lock withdrawn under the hold
  a_l1_stable :
  assert property (@(posedge clk) disable iff (rst)
      grp_l1_valid && !l1_grp_ready && !first_lock_req |=> grp_l1_valid &&
      $stable(
      {grp_l1_op, grp_l1_line, grp_l1_slot, grp_l1_need_data, grp_l1_pass}
  ));

  a_l1_first_lock_stable :
  assert property (@(posedge clk) disable iff (rst)
      grp_l1_valid && !l1_grp_ready && first_lock_req |=> epoch_held || grp_l1_valid &&
      $stable(
      {grp_l1_op, grp_l1_line, grp_l1_slot, grp_l1_need_data, grp_l1_pass}
  ));

  // an upgrade only from a failure in S with no fill of its line behind it, and a
  // ReadUnique otherwise
  a_ord_fresh :
  assert property (@(posedge clk) disable iff (rst)
      grp_mshr_ord_valid |-> ord_pending &&
      grp_mshr_ord_upgrade == (fail_upgrade && !ord_filled && !fill_of_failed));

  // a waiting request keeps its payload, but an upgrade may turn into ReadUnique
  a_ord_stable :
  assert property (@(posedge clk) disable iff (rst)
      grp_mshr_ord_valid && !mshr_grp_ord_ready |=> grp_mshr_ord_valid &&
      $stable(
      {grp_mshr_ord_line, grp_mshr_ord_way, grp_mshr_ord_slot}
  ) && (!grp_mshr_ord_upgrade || $past(
      grp_mshr_ord_upgrade
  )));

  for (genvar p = 0; p < BULK_PORTS; p++) begin : g_port
    a_bw_stable :
    assert property (@(posedge clk) disable iff (rst)
        grp_l1_bw_valid[p] && !l1_grp_bw_grant[p] |=> grp_l1_bw_valid[p] &&
        $stable(
        {grp_l1_bw_set[p*SET_BITS+:SET_BITS], grp_l1_bw_way[p*WAY_BITS+:WAY_BITS],
                 grp_l1_bw_data[p*512+:512]}
    ));
  end

  // sorting and lock phase
  logic [SB_IDX_BITS-1:0] second_index;
  logic [14:0] head_rank_mask;
  logic [14:0] first_rank;
  logic [14:0] second_rank;
  assign second_index = sb_grp_head + 1'b1;
  assign head_rank_mask = ~(15'h7fff << cfg_rank_bits);
  assign first_rank = sb_entry_line[sb_grp_head*42+:15] & head_rank_mask;
  assign second_rank = sb_entry_line[second_index*42+:15] & head_rank_mask;

  c_group_sorted :
  cover property (@(posedge clk) disable iff (rst)
      take_lines && sb_grp_count >= 2 && second_rank < first_rank);
  c_lock_failed_while_holding :
  cover property (@(posedge clk) disable iff (rst) result_fail && |locked_reg);
  c_lock_phase_waits_for_parking :
  cover property (@(posedge clk) disable iff (rst) state_run && !phase_reg && !snp_park_empty);
  c_group_line_limit_unlock :
  cover property (@(posedge clk) disable iff (rst)
      grp_l1_unlock && 32'(count_reg) == GROUP_LINES);

endmodule

bind hsb_grp hsb_grp_checker #(
    .SB_ENTRIES (SB_ENTRIES),
    .L1_SETS    (L1_SETS),
    .L1_WAYS    (L1_WAYS),
    .GROUP_LINES(GROUP_LINES),
    .EPOCH_BITS (EPOCH_BITS),
    .BULK_PORTS (BULK_PORTS)
) u_checker (
    .clk                   (clk),
    .rst                   (rst),
    .cfg_rank_bits         (cfg_rank_bits),
    .cfg_epoch             (cfg_epoch),
    .cfg_lock_hold         (cfg_lock_hold),
    .sb_grp_valid          (sb_grp_valid),
    .sb_grp_kind           (sb_grp_kind),
    .sb_grp_head           (sb_grp_head),
    .sb_grp_count          (sb_grp_count),
    .sb_grp_epoch          (sb_grp_epoch),
    .sb_grp_next_valid     (sb_grp_next_valid),
    .sb_grp_next_head      (sb_grp_next_head),
    .sb_grp_next_count     (sb_grp_next_count),
    .sb_grp_amo_offset     (sb_grp_amo_offset),
    .sb_grp_amo_size       (sb_grp_amo_size),
    .sb_entry_line         (sb_entry_line),
    .sb_entry_full         (sb_entry_full),
    .grp_sb_merge_valid    (grp_sb_merge_valid),
    .grp_sb_merge_data     (grp_sb_merge_data),
    .grp_sb_done           (grp_sb_done),
    .grp_l1_valid          (grp_l1_valid),
    .grp_l1_op             (grp_l1_op),
    .grp_l1_line           (grp_l1_line),
    .grp_l1_slot           (grp_l1_slot),
    .grp_l1_need_data      (grp_l1_need_data),
    .grp_l1_pass           (grp_l1_pass),
    .l1_grp_ready          (l1_grp_ready),
    .l1_grp_res_valid      (l1_grp_res_valid),
    .l1_grp_res_code       (l1_grp_res_code),
    .l1_grp_res_slot       (l1_grp_res_slot),
    .l1_grp_res_way        (l1_grp_res_way),
    .grp_l1_bw_valid       (grp_l1_bw_valid),
    .grp_l1_bw_set         (grp_l1_bw_set),
    .grp_l1_bw_way         (grp_l1_bw_way),
    .grp_l1_bw_data        (grp_l1_bw_data),
    .l1_grp_bw_grant       (l1_grp_bw_grant),
    .grp_l1_unlock         (grp_l1_unlock),
    .grp_mshr_pf_valid     (grp_mshr_pf_valid),
    .grp_mshr_pf_line      (grp_mshr_pf_line),
    .mshr_grp_pf_ready     (mshr_grp_pf_ready),
    .mshr_grp_pf_fill_valid(mshr_grp_pf_fill_valid),
    .mshr_grp_pf_fill_line (mshr_grp_pf_fill_line),
    .mshr_grp_pf_nack_valid(mshr_grp_pf_nack_valid),
    .mshr_grp_pf_nack_line (mshr_grp_pf_nack_line),
    .grp_mshr_ord_valid    (grp_mshr_ord_valid),
    .grp_mshr_ord_line     (grp_mshr_ord_line),
    .grp_mshr_ord_upgrade  (grp_mshr_ord_upgrade),
    .grp_mshr_ord_way      (grp_mshr_ord_way),
    .grp_mshr_ord_slot     (grp_mshr_ord_slot),
    .mshr_grp_ord_ready    (mshr_grp_ord_ready),
    .mshr_l1_fill_valid    (mshr_l1_fill_valid),
    .mshr_l1_fill_line     (mshr_l1_fill_line),
    .l1_mshr_fill_ready    (l1_mshr_fill_ready),
    .snp_park_empty        (snp_park_empty),
    .s_fence_done          (s_fence_done),
    .s_amo_resp_valid      (s_amo_resp_valid),
    .s_amo_resp_data       (s_amo_resp_data),
    .take_lines            (take_lines),
    .state_run             (state_run),
    .phase_reg             (phase_reg),
    .result_fail           (result_fail),
    .locked_reg            (locked_reg),
    .count_reg             (count_reg)
);
