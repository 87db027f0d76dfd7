`include "hsb_defs.vh"

module hsb_grp_formal #(
    parameter SB_ENTRIES  = 4,
    parameter L1_SETS     = 2,
    parameter L1_WAYS     = 2,
    parameter GROUP_LINES = 2,
    parameter EPOCH_BITS  = 2,
    parameter BULK_PORTS  = 2,
    parameter LINE_BITS   = 2
) (
    input wire clk,
    input wire rst,
    input wire [3:0] cfg_rank_bits,
    input wire [EPOCH_BITS-1:0] cfg_epoch,
    input wire cfg_lock_hold,
    input wire sb_grp_valid,
    input wire [1:0] sb_grp_kind,
    input wire [$clog2(SB_ENTRIES)-1:0] sb_grp_head,
    input wire [$clog2(GROUP_LINES+1)-1:0] sb_grp_count,
    input wire [EPOCH_BITS-1:0] sb_grp_epoch,
    input wire sb_grp_next_valid,
    input wire [$clog2(SB_ENTRIES)-1:0] sb_grp_next_head,
    input wire [$clog2(GROUP_LINES+1)-1:0] sb_grp_next_count,
    input wire [SB_ENTRIES*LINE_BITS-1:0] sb_entry_short,
    input wire [SB_ENTRIES-1:0] sb_entry_full,
    input wire l1_grp_ready,
    input wire probe_owned,
    input wire [1:0] lock_outcome,
    input wire install_now,
    input wire install_found,
    input wire [$clog2(L1_WAYS)-1:0] l1_grp_res_way,
    input wire [BULK_PORTS-1:0] l1_grp_bw_grant,
    input wire mshr_grp_pf_ready,
    input wire mshr_grp_ord_ready,
    input wire mshr_l1_fill_valid,
    input wire [LINE_BITS-1:0] mshr_l1_fill_short,
    input wire l1_mshr_fill_ready,
    input wire pf_fill_valid,
    input wire [LINE_BITS-1:0] pf_fill_short,
    input wire pf_nack_valid,
    input wire [LINE_BITS-1:0] pf_nack_short,
    input wire snp_park_empty
);

  localparam SB_IDX_BITS = $clog2(SB_ENTRIES);
  localparam SLOT_BITS = $clog2(GROUP_LINES);
  localparam COUNT_BITS = $clog2(GROUP_LINES + 1);
  localparam RANK_BITS = $clog2(L1_SETS * L1_WAYS);

  // lines from a small address space
  reg [SB_ENTRIES*42-1:0] sb_entry_line;
  integer entry;
  always @* begin
    sb_entry_line = 0;
    for (entry = 0; entry < SB_ENTRIES; entry = entry + 1)
      sb_entry_line[entry*42+:LINE_BITS] = sb_entry_short[entry*LINE_BITS+:LINE_BITS];
  end

  wire grp_sb_done;
  wire grp_sb_merge_valid;
  wire grp_l1_valid;
  wire [1:0] grp_l1_op;
  wire [41:0] grp_l1_line;
  wire [SLOT_BITS-1:0] grp_l1_slot;
  wire grp_l1_need_data;
  wire grp_l1_pass;
  wire [BULK_PORTS-1:0] grp_l1_bw_valid;
  wire grp_l1_unlock;
  wire grp_mshr_ord_valid;
  wire [SLOT_BITS-1:0] grp_mshr_ord_slot;

  // abstract maintenance pipeline: M1 decides, M2 reports, M3 sends merge data
  reg m1_valid_reg;
  reg m1_fill_reg;
  reg [1:0] m1_op_reg;
  reg [SLOT_BITS-1:0] m1_slot_reg;
  reg m1_pass_reg;
  reg m1_need_reg;
  reg squash_valid_reg;
  reg squash_pass_reg;
  reg res_valid_reg;
  reg [2:0] res_code_reg;
  reg [SLOT_BITS-1:0] res_slot_reg;
  reg res_pass_reg;
  reg rdata_valid_reg;
  reg [SLOT_BITS-1:0] rdata_slot_reg;
  reg ord_taken_reg;
  reg [SLOT_BITS-1:0] ord_slot_reg;

  wire m1_lock = m1_valid_reg && m1_op_reg == `HSB_GOP_LOCK;
  wire m1_squashed = m1_lock && squash_valid_reg && m1_pass_reg == squash_pass_reg;
  wire [2:0] lock_code = lock_outcome == 2'd0 ? `HSB_GRES_FAIL_S :
      lock_outcome == 2'd1 ? `HSB_GRES_FAIL_I : `HSB_GRES_LOCKED;
  reg [2:0] m1_code;
  always @* begin
    if (m1_fill_reg) m1_code = install_found ? `HSB_GRES_INSTALLED : `HSB_GRES_FAIL_I;
    else if (!m1_lock) m1_code = probe_owned ? `HSB_GRES_OWNED : `HSB_GRES_NOT_OWNED;
    else if (m1_squashed) m1_code = `HSB_GRES_SQUASHED;
    else m1_code = lock_code;
  end
  wire m1_report = m1_valid_reg || m1_fill_reg;

  always @(posedge clk) begin
    if (rst) begin
      m1_valid_reg <= 1'b0;
      m1_fill_reg <= 1'b0;
      squash_valid_reg <= 1'b0;
      squash_pass_reg <= 1'b0;
      res_valid_reg <= 1'b0;
      rdata_valid_reg <= 1'b0;
      ord_taken_reg <= 1'b0;
    end else begin
      m1_valid_reg <= grp_l1_valid && l1_grp_ready;
      m1_fill_reg <= install_now;
      if (m1_lock && !m1_squashed) begin
        squash_valid_reg <= m1_code != `HSB_GRES_LOCKED;
        squash_pass_reg <= m1_pass_reg;
      end
      res_valid_reg <= m1_report;
      rdata_valid_reg <= m1_report && (m1_code == `HSB_GRES_INSTALLED ||
          m1_code == `HSB_GRES_LOCKED && m1_need_reg);
      if (grp_mshr_ord_valid && mshr_grp_ord_ready) ord_taken_reg <= 1'b1;
      else if (m1_fill_reg) ord_taken_reg <= 1'b0;
    end
    m1_op_reg <= grp_l1_op;
    m1_slot_reg <= install_now ? ord_slot_reg : grp_l1_slot;
    m1_pass_reg <= grp_l1_pass;
    m1_need_reg <= grp_l1_need_data;
    res_code_reg <= m1_code;
    res_slot_reg <= m1_slot_reg;
    res_pass_reg <= m1_pass_reg && !m1_fill_reg;
    rdata_slot_reg <= res_slot_reg;
    if (grp_mshr_ord_valid && mshr_grp_ord_ready) ord_slot_reg <= grp_mshr_ord_slot;
  end

  hsb_grp #(
      .SB_ENTRIES (SB_ENTRIES),
      .L1_SETS    (L1_SETS),
      .L1_WAYS    (L1_WAYS),
      .GROUP_LINES(GROUP_LINES),
      .EPOCH_BITS (EPOCH_BITS),
      .BULK_PORTS (BULK_PORTS)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .cfg_rank_bits     (cfg_rank_bits),
      .cfg_epoch         (cfg_epoch),
      .cfg_lock_hold     (cfg_lock_hold),
      .sb_grp_valid      (sb_grp_valid),
      .sb_grp_kind       (sb_grp_kind),
      .sb_grp_head       (sb_grp_head),
      .sb_grp_count      (sb_grp_count),
      .sb_grp_epoch      (sb_grp_epoch),
      .sb_grp_next_valid (sb_grp_next_valid),
      .sb_grp_next_head  (sb_grp_next_head),
      .sb_grp_next_count (sb_grp_next_count),
      .sb_grp_amo_op     (4'd0),
      .sb_grp_amo_offset (6'd0),
      .sb_grp_amo_size   (2'd3),
      .sb_grp_amo_operand(64'd0),
      .sb_entry_line     (sb_entry_line),
      .sb_entry_full     (sb_entry_full),
      .grp_sb_merge_valid(grp_sb_merge_valid),
      .grp_sb_merge_index(),
      .grp_sb_merge_data (),
      .grp_sb_read_index (),
      .sb_grp_read_data  ({BULK_PORTS * 512{1'b0}}),
      .grp_sb_done       (grp_sb_done),
      .grp_l1_valid      (grp_l1_valid),
      .grp_l1_op         (grp_l1_op),
      .grp_l1_line       (grp_l1_line),
      .grp_l1_slot       (grp_l1_slot),
      .grp_l1_need_data  (grp_l1_need_data),
      .grp_l1_pass       (grp_l1_pass),
      .l1_grp_ready      (l1_grp_ready),
      .l1_grp_res_valid  (res_valid_reg),
      .l1_grp_res_code   (res_code_reg),
      .l1_grp_res_slot   (res_slot_reg),
      .l1_grp_res_way    (l1_grp_res_way),
      .l1_grp_res_pass   (res_pass_reg),
      .l1_rdata_valid    (rdata_valid_reg),
      .l1_rdata_dest     (`HSB_RDST_MERGE),
      .l1_rdata_tag      ({{(8 - SLOT_BITS) {1'b0}}, rdata_slot_reg}),
      .l1_rdata          (512'd0),
      .grp_l1_bw_valid   (grp_l1_bw_valid),
      .grp_l1_bw_set     (),
      .grp_l1_bw_way     (),
      .grp_l1_bw_data    (),
      .l1_grp_bw_grant   (l1_grp_bw_grant),
      .grp_l1_unlock     (grp_l1_unlock),
      .grp_mshr_pf_valid (),
      .grp_mshr_pf_line  (),
      .mshr_grp_pf_ready (mshr_grp_pf_ready),
      .mshr_grp_pf_fill_valid(pf_fill_valid),
      .mshr_grp_pf_fill_line({{(42 - LINE_BITS) {1'b0}}, pf_fill_short}),
      .mshr_grp_pf_nack_valid(pf_nack_valid),
      .mshr_grp_pf_nack_line({{(42 - LINE_BITS) {1'b0}}, pf_nack_short}),
      .grp_mshr_ord_valid(grp_mshr_ord_valid),
      .grp_mshr_ord_line (),
      .grp_mshr_ord_upgrade(),
      .grp_mshr_ord_way  (),
      .grp_mshr_ord_slot (grp_mshr_ord_slot),
      .mshr_grp_ord_ready(mshr_grp_ord_ready),
      .mshr_l1_fill_valid(mshr_l1_fill_valid),
      .mshr_l1_fill_line ({{(42 - LINE_BITS) {1'b0}}, mshr_l1_fill_short}),
      .l1_mshr_fill_ready(l1_mshr_fill_ready),
      .snp_park_empty    (snp_park_empty),
      .s_fence_done      (),
      .s_amo_resp_valid  (),
      .s_amo_resp_data   (),
      .grp_amo_busy      (),
      .grp_ev_group      ()
  );

  function automatic [RANK_BITS-1:0] rank_of;
    input [41:0] line;
    begin
      rank_of = line[RANK_BITS-1:0] & ~({RANK_BITS{1'b1}} << cfg_rank_bits);
    end
  endfunction

  function automatic [41:0] line_at;
    input [SB_IDX_BITS-1:0] head;
    input integer slot;
    reg [SB_IDX_BITS-1:0] index;
    begin
      index = head + slot[SB_IDX_BITS-1:0];
      line_at = sb_entry_line[index*42+:42];
    end
  endfunction

  // sb item views
  reg head_distinct;
  reg next_distinct;
  reg head_has_line;
  integer a;
  integer b;
  always @* begin
    head_distinct = 1'b1;
    next_distinct = 1'b1;
    head_has_line = 1'b0;
    for (a = 0; a < GROUP_LINES; a = a + 1) begin
      if (a < sb_grp_count && line_at(sb_grp_head, a) == grp_l1_line) head_has_line = 1'b1;
      for (b = a + 1; b < GROUP_LINES; b = b + 1) begin
        if (b < sb_grp_count && rank_of(line_at(sb_grp_head, a)) == rank_of(line_at(sb_grp_head, b)))
          head_distinct = 1'b0;
        if (b < sb_grp_next_count &&
            rank_of(line_at(sb_grp_next_head, a)) == rank_of(line_at(sb_grp_next_head, b)))
          next_distinct = 1'b0;
      end
    end
  end

  // history
  reg started_reg = 1'b0;
  reg head_valid_reg;
  reg [1:0] head_kind_reg;
  reg [SB_IDX_BITS-1:0] head_reg;
  reg [COUNT_BITS-1:0] count_reg;
  reg [EPOCH_BITS-1:0] epoch_reg;
  reg next_valid_reg;
  reg [SB_IDX_BITS-1:0] next_head_reg;
  reg [COUNT_BITS-1:0] next_count_reg;
  reg done_reg;
  reg [SB_ENTRIES*42-1:0] line_reg;
  reg [3:0] rank_bits_reg;
  reg park_empty_reg;
  reg reset_reg;
  reg lock_req_reg;

  wire lock_req = grp_l1_valid && grp_l1_op == `HSB_GOP_LOCK;
  wire lock_accept = lock_req && l1_grp_ready;
  wire res_squashed = res_valid_reg && res_code_reg == `HSB_GRES_SQUASHED;

  // lock requests since the last unlock, less those squashed
  reg [GROUP_LINES-1:0] active_reg;
  reg [RANK_BITS*GROUP_LINES-1:0] active_rank_reg;
  reg phase_reg;
  reg [SB_IDX_BITS-1:0] phase_head_reg;
  reg any_active;
  reg [RANK_BITS-1:0] max_rank;
  integer s;

  always @* begin
    any_active = 1'b0;
    max_rank = 0;
    for (s = 0; s < GROUP_LINES; s = s + 1) begin
      if (active_reg[s] && (!any_active || active_rank_reg[s*RANK_BITS+:RANK_BITS] > max_rank))
        max_rank = active_rank_reg[s*RANK_BITS+:RANK_BITS];
      if (active_reg[s]) any_active = 1'b1;
    end
  end

  always @(posedge clk) begin
    started_reg <= 1'b1;
    head_valid_reg <= sb_grp_valid && !rst;
    head_kind_reg <= sb_grp_kind;
    head_reg <= sb_grp_head;
    count_reg <= sb_grp_count;
    epoch_reg <= sb_grp_epoch;
    next_valid_reg <= sb_grp_next_valid && !rst;
    next_head_reg <= sb_grp_next_head;
    next_count_reg <= sb_grp_next_count;
    done_reg <= grp_sb_done;
    line_reg <= sb_entry_line;
    rank_bits_reg <= cfg_rank_bits;
    park_empty_reg <= snp_park_empty;
    reset_reg <= rst;
    lock_req_reg <= lock_req && !rst;
    if (rst || grp_l1_unlock) begin
      active_reg <= 0;
      phase_reg <= 1'b0;
    end else begin
      if (lock_accept) begin
        active_reg[grp_l1_slot] <= 1'b1;
        active_rank_reg[grp_l1_slot*RANK_BITS+:RANK_BITS] <= rank_of(grp_l1_line);
        phase_reg <= 1'b1;
        if (!phase_reg) phase_head_reg <= sb_grp_head;
      end
      if (res_squashed) active_reg[res_slot_reg] <= 1'b0;
    end
  end

  // lines of the head item and of the next group stay put while shown
  reg lines_kept;
  reg [SB_IDX_BITS-1:0] index;
  always @* begin
    lines_kept = 1'b1;
    for (a = 0; a < GROUP_LINES; a = a + 1) begin
      index = head_reg + a[SB_IDX_BITS-1:0];
      if (head_valid_reg && !done_reg && a < count_reg &&
          sb_entry_line[index*42+:42] != line_reg[index*42+:42])
        lines_kept = 1'b0;
      index = next_head_reg + a[SB_IDX_BITS-1:0];
      if (next_valid_reg && a < next_count_reg &&
          sb_entry_line[index*42+:42] != line_reg[index*42+:42])
        lines_kept = 1'b0;
    end
  end

  // sb side
  always @* begin
    if (!started_reg) assume (rst);
    assume (cfg_rank_bits <= RANK_BITS);
    assume (sb_grp_kind == `HSB_ITEM_GROUP);
    assume (!sb_grp_valid || sb_grp_count >= 1 && sb_grp_count <= GROUP_LINES);
    assume (!sb_grp_valid || head_distinct);
    assume (!sb_grp_next_valid || sb_grp_valid && sb_grp_next_count >= 1 &&
            sb_grp_next_count <= GROUP_LINES && next_distinct &&
            sb_grp_next_head == sb_grp_head + sb_grp_count);
    if (started_reg && !rst) begin
      assume (cfg_rank_bits == rank_bits_reg);
      assume (lines_kept);
      assume (!head_valid_reg || done_reg ||
              sb_grp_valid && sb_grp_head == head_reg && sb_grp_count == count_reg &&
              sb_grp_epoch == epoch_reg);
      assume (!next_valid_reg || done_reg ||
              sb_grp_next_valid && sb_grp_next_head == next_head_reg &&
              sb_grp_next_count == next_count_reg);
      assume (!(next_valid_reg && done_reg) ||
              sb_grp_valid && sb_grp_head == next_head_reg && sb_grp_count == next_count_reg);
    end
  end

  // l1 side: a fill installs only the taken ordered request, in a slot of its own
  always @* begin
    assume (!install_now || ord_taken_reg && !m1_fill_reg && !l1_grp_ready);
  end

  // properties
  wire first_lock = lock_accept && !phase_reg;
  wire epoch_hold = cfg_lock_hold && sb_grp_epoch == cfg_epoch;
  always @* begin
    if (!rst) begin
      grp_ascending : assert (!(lock_accept && any_active && rank_of(grp_l1_line) <= max_rank));
      grp_one_group : assert (!(lock_accept && (!sb_grp_valid || !head_has_line ||
                                                phase_reg && sb_grp_head != phase_head_reg)));
      grp_park_empty : assert (!(started_reg && !reset_reg && lock_req && !phase_reg &&
                                 !lock_req_reg && !park_empty_reg));
      grp_hold : assert (!(first_lock && epoch_hold));
    end
  end

endmodule
