module hsb_sb_checker #(
    parameter SB_ENTRIES   = 32,
    parameter COMMIT_WIDTH = 2,
    parameter GROUP_LINES  = 16,
    parameter EPOCH_BITS   = 2
) (
    input wire clk,
    input wire rst,
    input wire cfg_narrow,
    input wire [3:0] cfg_rank_bits,
    input wire [EPOCH_BITS-1:0] cfg_epoch,
    input wire [COMMIT_WIDTH-1:0] sq_sb_valid,
    input wire [COMMIT_WIDTH-1:0] sb_sq_ready,
    input wire sb_old_epoch,
    input wire sb_grp_valid,
    input wire [1:0] sb_grp_kind,
    input wire [$clog2(SB_ENTRIES)-1:0] sb_grp_head,
    input wire [$clog2(GROUP_LINES+1)-1:0] sb_grp_count,
    input wire [EPOCH_BITS-1:0] sb_grp_epoch,
    input wire sb_grp_next_valid,
    input wire [$clog2(SB_ENTRIES)-1:0] sb_grp_next_head,
    input wire [$clog2(GROUP_LINES+1)-1:0] sb_grp_next_count,
    input wire [3:0] sb_grp_amo_op,
    input wire [5:0] sb_grp_amo_offset,
    input wire [1:0] sb_grp_amo_size,
    input wire [63:0] sb_grp_amo_operand,
    input wire [SB_ENTRIES*42-1:0] sb_entry_line,
    input wire grp_sb_merge_valid,
    input wire [$clog2(SB_ENTRIES)-1:0] grp_sb_merge_index,
    input wire grp_sb_done,
    input wire [COMMIT_WIDTH-1:0] sb_ev_merge,
    input wire [SB_ENTRIES-1:0] valid_reg,
    input wire [SB_ENTRIES-1:0] sealed_reg,
    input wire [SB_ENTRIES*2-1:0] kind_reg,
    input wire [SB_ENTRIES*EPOCH_BITS-1:0] epoch_reg,
    input wire [SB_ENTRIES*64-1:0] mask_reg,
    input wire [$clog2(SB_ENTRIES):0] count_reg,
    input wire [$clog2(GROUP_LINES+1)-1:0] open_count_reg,
    input wire [1:0] in_valid_reg,
    input wire [3:0] in_kind_reg,
    input wire mode_groups,
    input wire merge0,
    input wire merge_old1,
    input wire [$clog2(SB_ENTRIES)-1:0] join0_age,
    input wire [$clog2(SB_ENTRIES)-1:0] join1_age,
    input wire conflict0,
    input wire conflict1
);

  localparam N = SB_ENTRIES;
  localparam IDX_BITS = $clog2(SB_ENTRIES);

  // rank modulus of each epoch, taken while the epoch is current outside narrow mode
  reg [3:0] epoch_rank_bits[0:(1<<EPOCH_BITS)-1];
  integer e;
  always @(posedge clk) begin
    if (rst) begin
      for (e = 0; e < (1 << EPOCH_BITS); e = e + 1) epoch_rank_bits[e] <= 4'd0;
    end else if (!cfg_narrow) begin
      epoch_rank_bits[cfg_epoch] <= cfg_rank_bits;
    end
  end

  // head group contents
  logic rank_clash;
  logic entries_ok;
  logic [14:0] rank_mask;
  logic [14:0] rank_a;
  logic [14:0] rank_b;
  logic [IDX_BITS-1:0] index_a;
  logic [IDX_BITS-1:0] index_b;
  always_comb begin
    rank_clash = 1'b0;
    entries_ok = 1'b1;
    rank_mask = ~(15'h7fff << epoch_rank_bits[sb_grp_epoch]);
    index_a = '0;
    index_b = '0;
    rank_a = '0;
    rank_b = '0;
    for (int a = 0; a < GROUP_LINES; a++) begin
      if (a < sb_grp_count) begin
        index_a = sb_grp_head + a[IDX_BITS-1:0];
        rank_a  = sb_entry_line[index_a*42+:15] & rank_mask;
        if (!valid_reg[index_a] || !sealed_reg[index_a] || kind_reg[index_a*2+:2] != 2'd0 ||
            epoch_reg[index_a*EPOCH_BITS+:EPOCH_BITS] != sb_grp_epoch)
          entries_ok = 1'b0;
        for (int b = 0; b < GROUP_LINES; b++) begin
          if (b > a && b < sb_grp_count) begin
            index_b = sb_grp_head + b[IDX_BITS-1:0];
            rank_b  = sb_entry_line[index_b*42+:15] & rank_mask;
            if (rank_a == rank_b) rank_clash = 1'b1;
          end
        end
      end
    end
  end

  wire head_group = sb_grp_valid && sb_grp_kind == 2'd0;
  wire [IDX_BITS-1:0] head_length = head_group ? IDX_BITS'(sb_grp_count) : IDX_BITS'(1);
  wire [IDX_BITS-1:0] expected_next = sb_grp_head + head_length;

  // group invariants
  a_group_rank :
  assert property (@(posedge clk) disable iff (rst) head_group |-> !rank_clash);
  a_group_size :
  assert property (@(posedge clk) disable iff (rst)
      head_group |-> sb_grp_count >= 1 && int'(sb_grp_count) <= GROUP_LINES);
  a_group_entries :
  assert property (@(posedge clk) disable iff (rst) head_group |-> entries_ok);
  a_fence_count :
  assert property (@(posedge clk) disable iff (rst)
      sb_grp_valid && sb_grp_kind == 2'd1 |-> sb_grp_count == 0);
  a_amo_count :
  assert property (@(posedge clk) disable iff (rst)
      sb_grp_valid && sb_grp_kind == 2'd2 |-> sb_grp_count == 1);
  a_kind_known :
  assert property (@(posedge clk) disable iff (rst) sb_grp_valid |-> sb_grp_kind != 2'd3);

  // old-epoch flag
  logic old_entries;
  always_comb begin
    old_entries = 1'b0;
    for (int i = 0; i < N; i++)
    if (valid_reg[i] && epoch_reg[i*EPOCH_BITS+:EPOCH_BITS] != cfg_epoch) old_entries = 1'b1;
  end
  a_old_epoch_flag :
  assert property (@(posedge clk) disable iff (rst) sb_old_epoch == old_entries);
  // at most two epochs live, the current one and the one before
  logic epoch_stray;
  always_comb begin
    epoch_stray = 1'b0;
    for (int i = 0; i < N; i++)
    if (valid_reg[i] && epoch_reg[i*EPOCH_BITS+:EPOCH_BITS] != cfg_epoch &&
        epoch_reg[i*EPOCH_BITS+:EPOCH_BITS] != EPOCH_BITS'(cfg_epoch - 1'b1))
      epoch_stray = 1'b1;
  end
  a_two_epochs :
  assert property (@(posedge clk) disable iff (rst) !epoch_stray)
  else $error("an entry holds neither the current epoch nor the one before");
  a_old_epoch_group :
  assert property (@(posedge clk) disable iff (rst)
      sb_grp_valid && sb_grp_epoch != cfg_epoch |-> sb_old_epoch);

  // head item handshake
  a_done_valid :
  assert property (@(posedge clk) disable iff (rst) grp_sb_done |-> sb_grp_valid);
  a_head_stable :
  assert property (@(posedge clk) disable iff (rst)
      sb_grp_valid && !grp_sb_done |=> sb_grp_valid && $stable(
      sb_grp_kind
  ) && $stable(
      sb_grp_head
  ) && $stable(
      sb_grp_count
  ) && $stable(
      sb_grp_epoch
  ));
  a_next_place :
  assert property (@(posedge clk) disable iff (rst)
      sb_grp_next_valid |-> sb_grp_valid &&
      sb_grp_next_head == expected_next);
  a_next_size :
  assert property (@(posedge clk) disable iff (rst)
      sb_grp_next_valid |-> sb_grp_next_count >= 1 && int'(sb_grp_next_count) <= GROUP_LINES);
  a_next_shown :
  assert property (@(posedge clk) disable iff (rst)
      sb_grp_next_valid && grp_sb_done |=> sb_grp_valid && sb_grp_kind == 2'd0 &&
      sb_grp_head == $past(
      sb_grp_next_head
  ) && sb_grp_count == $past(
      sb_grp_next_count
  ));

  // lock-time merge goes into a line entry of the head group or into the head amo
  wire [IDX_BITS-1:0] merge_offset = grp_sb_merge_index - sb_grp_head;
  a_merge_target :
  assert property (@(posedge clk) disable iff (rst)
      grp_sb_merge_valid |-> sb_grp_valid && sb_grp_kind != 2'd1 &&
      int'(merge_offset) < int'(sb_grp_count) && valid_reg[grp_sb_merge_index] &&
      sealed_reg[grp_sb_merge_index] && kind_reg[grp_sb_merge_index*2+:2] == sb_grp_kind);

  // amo operation held for the whole item
  a_amo_stable :
  assert property (@(posedge clk) disable iff (rst)
      sb_grp_valid && sb_grp_kind == 2'd2 && !grp_sb_done |=> $stable(
      {sb_grp_amo_op, sb_grp_amo_offset, sb_grp_amo_size, sb_grp_amo_operand}
  ));

  // transfer handshake
  a_ready_reset :
  assert property (@(posedge clk) rst |-> sb_sq_ready == '0);
  a_ready_order :
  assert property (@(posedge clk) disable iff (rst) sb_sq_ready[COMMIT_WIDTH-1] |-> sb_sq_ready[0]);
  a_merge_event :
  assert property (@(posedge clk) disable iff (rst) |sb_ev_merge |-> $past(
      |(sq_sb_valid & sb_sq_ready)
  ));

  // occupancy
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
      int'(count_reg) + int'(in_valid_reg[0]) + int'(in_valid_reg[1]) <= SB_ENTRIES);
  a_count :
  assert property (@(posedge clk) disable iff (rst) $countones(valid_reg) == count_reg);
  a_open_limit :
  assert property (@(posedge clk) disable iff (rst) int'(open_count_reg) <= GROUP_LINES);

  // entries made by accepted transfers that did not merge, less those the drain freed
  logic [COMMIT_WIDTH-1:0] accepted_q;
  int entries_held;
  int entries_made;
  int entries_freed;

  always_comb begin
    entries_made  = $countones(accepted_q) - $countones(sb_ev_merge);
    entries_freed = !grp_sb_done ? 0 : head_group ? int'(sb_grp_count) : 1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      accepted_q   <= '0;
      entries_held <= 0;
    end else begin
      accepted_q   <= sq_sb_valid & sb_sq_ready;
      entries_held <= entries_held + entries_made - entries_freed;
    end
  end

  a_entries_balance :
  assert property (@(posedge clk) disable iff (rst) $countones(valid_reg) == entries_held);

  // one amo at a time, in an entry or accepted
  logic [$clog2(SB_ENTRIES):0] amo_entries;
  always_comb begin
    amo_entries = '0;
    for (int i = 0; i < N; i++) if (valid_reg[i] && kind_reg[i*2+:2] == 2'd2) amo_entries++;
    if (in_valid_reg[0] && in_kind_reg[1:0] == 2'd2) amo_entries++;
    if (in_valid_reg[1] && in_kind_reg[3:2] == 2'd2) amo_entries++;
  end
  a_amo_single :
  assert property (@(posedge clk) disable iff (rst) amo_entries <= 1);

  genvar entry;
  generate
    for (entry = 0; entry < N; entry++) begin : g_entry
      a_sealed_stays :
      assert property (@(posedge clk) disable iff (rst)
          valid_reg[entry] && sealed_reg[entry] |=> !valid_reg[entry] || sealed_reg[entry]);
      a_item_sealed :
      assert property (@(posedge clk) disable iff (rst)
          valid_reg[entry] && kind_reg[entry*2+:2] != 2'd0 |-> sealed_reg[entry]);
      // fences and amos hold no store bytes, so the forwarding search never sees them
      // stores never merge into an entry of another epoch, and such an entry is sealed
      a_old_epoch_kept :
      assert property (@(posedge clk) disable iff (rst)
          valid_reg[entry] && epoch_reg[entry*EPOCH_BITS+:EPOCH_BITS] != cfg_epoch &&
          !(grp_sb_merge_valid && grp_sb_merge_index == entry) |=> !valid_reg[entry] || $stable(
          mask_reg[entry*64+:64]
      ));
      a_old_epoch_sealed :
      assert property (@(posedge clk) disable iff (rst)
          valid_reg[entry] && epoch_reg[entry*EPOCH_BITS+:EPOCH_BITS] != cfg_epoch |=>
          !valid_reg[entry] || sealed_reg[entry]);
      a_item_no_bytes :
      assert property (@(posedge clk) disable iff (rst)
          valid_reg[entry] && kind_reg[entry*2+:2] != 2'd0 |-> mask_reg[entry*64+:64] == '0);
    end
  endgenerate

  // unsealed line entries counted exactly
  logic [$clog2(SB_ENTRIES):0] open_entries;
  always_comb begin
    open_entries = '0;
    for (int i = 0; i < N; i++)
    if (valid_reg[i] && !sealed_reg[i] && kind_reg[i*2+:2] == 2'd0) open_entries++;
  end
  a_open_exact :
  assert property (@(posedge clk) disable iff (rst) open_entries == {1'b0, open_count_reg});

  // coalescing
  logic join_over_entries;
  assign join_over_entries =
      (merge0 && mode_groups && 32'(join0_age) + 1 < 32'(count_reg)) ||
      (merge_old1 && 32'(join1_age) + 1 < 32'(count_reg));

  c_abc_join :
  cover property (@(posedge clk) disable iff (rst) join_over_entries);
  c_rank_conflict_stop :
  cover property (@(posedge clk) disable iff (rst) conflict0 || conflict1);
  c_group_line_limit :
  cover property (@(posedge clk) disable iff (rst)
      sb_grp_valid && sb_grp_kind == 2'd0 && 32'(sb_grp_count) == GROUP_LINES);

endmodule

bind hsb_sb hsb_sb_checker #(
    .SB_ENTRIES  (SB_ENTRIES),
    .COMMIT_WIDTH(COMMIT_WIDTH),
    .GROUP_LINES (GROUP_LINES),
    .EPOCH_BITS  (EPOCH_BITS)
) u_sb_checker (
    .clk               (clk),
    .rst               (rst),
    .cfg_narrow        (cfg_narrow),
    .cfg_rank_bits     (cfg_rank_bits),
    .cfg_epoch         (cfg_epoch),
    .sq_sb_valid       (sq_sb_valid),
    .sb_sq_ready       (sb_sq_ready),
    .sb_old_epoch      (sb_old_epoch),
    .sb_grp_valid      (sb_grp_valid),
    .sb_grp_kind       (sb_grp_kind),
    .sb_grp_head       (sb_grp_head),
    .sb_grp_count      (sb_grp_count),
    .sb_grp_epoch      (sb_grp_epoch),
    .sb_grp_next_valid (sb_grp_next_valid),
    .sb_grp_next_head  (sb_grp_next_head),
    .sb_grp_next_count (sb_grp_next_count),
    .sb_grp_amo_op     (sb_grp_amo_op),
    .sb_grp_amo_offset (sb_grp_amo_offset),
    .sb_grp_amo_size   (sb_grp_amo_size),
    .sb_grp_amo_operand(sb_grp_amo_operand),
    .sb_entry_line     (sb_entry_line),
    .grp_sb_merge_valid(grp_sb_merge_valid),
    .grp_sb_merge_index(grp_sb_merge_index),
    .grp_sb_done       (grp_sb_done),
    .sb_ev_merge       (sb_ev_merge),
    .valid_reg         (valid_reg),
    .sealed_reg        (sealed_reg),
    .kind_reg          (kind_reg),
    .epoch_reg         (epoch_reg),
    .mask_reg          (mask_reg),
    .count_reg         (count_reg),
    .open_count_reg    (open_count_reg),
    .in_valid_reg      (in_valid_reg),
    .in_kind_reg       (in_kind_reg),
    .mode_groups       (mode_groups),
    .merge0            (merge0),
    .merge_old1        (merge_old1),
    .join0_age         (join0_age),
    .join1_age         (join1_age),
    .conflict0         (conflict0),
    .conflict1         (conflict1)
);
