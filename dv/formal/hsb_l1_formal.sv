`include "hsb_defs.vh"

module hsb_l1_formal #(
    parameter L1_SETS     = 2,
    parameter L1_WAYS     = 4,
    parameter LINE_BITS   = 4,
    parameter MSHRS       = 2,
    parameter GROUP_LINES = 2,
    parameter WB_BUFFERS  = 2,
    parameter BULK_PORTS  = 2,
    parameter SET_BITS    = $clog2(L1_SETS),
    parameter WAY_BITS    = $clog2(L1_WAYS),
    parameter SLOT_BITS   = $clog2(GROUP_LINES),
    parameter WB_IDX_BITS = $clog2(WB_BUFFERS)
) (
    input wire                clk,
    input wire                rst,
    input wire [ L1_WAYS-1:0] cfg_way_enable,
    input wire [ L1_WAYS-1:0] cfg_fill_enable,
    input wire                cfg_walk_valid,
    input wire [WAY_BITS-1:0] cfg_walk_way,
    input wire                cfg_old_epoch,

    input wire                 snp_l1_valid,
    input wire                 snp_l1_replay,
    input wire [          1:0] snp_l1_opcode,
    input wire [LINE_BITS-1:0] snp_l1_line,
    input wire                 snp_l1_id,
    input wire [SLOT_BITS-1:0] snp_l1_slot,

    input wire                            mshr_l1_fill_valid,
    input wire [       $clog2(MSHRS)-1:0] mshr_l1_fill_id,
    input wire [           LINE_BITS-1:0] mshr_l1_fill_line,
    input wire                            mshr_l1_fill_state,
    input wire                            mshr_l1_fill_lock,
    input wire                            mshr_l1_fill_dataless,
    input wire                            mshr_l1_fill_pinned,
    input wire                            mshr_l1_fill_prefetch,
    input wire [            WAY_BITS-1:0] mshr_l1_fill_way,
    input wire [           SLOT_BITS-1:0] mshr_l1_fill_slot,
    input wire                            mshr_l1_fill_wb_valid,
    input wire [         WB_IDX_BITS-1:0] mshr_l1_fill_wb_index,
    input wire [          WB_BUFFERS-1:0] mshr_wb_valid,
    input wire [WB_BUFFERS*LINE_BITS-1:0] mshr_wb_line,
    input wire                            mshr_l1_walk_spare_valid,
    input wire [         WB_IDX_BITS-1:0] mshr_l1_walk_spare_index,

    input wire                             grp_l1_valid,
    input wire [                      1:0] grp_l1_op,
    input wire [            LINE_BITS-1:0] grp_l1_line,
    input wire [            SLOT_BITS-1:0] grp_l1_slot,
    input wire                             grp_l1_need_data,
    input wire                             grp_l1_pass,
    input wire [          GROUP_LINES-1:0] grp_l1_head_valid,
    input wire [GROUP_LINES*LINE_BITS-1:0] grp_l1_head_line,
    input wire [          GROUP_LINES-1:0] grp_l1_next_valid,
    input wire [GROUP_LINES*LINE_BITS-1:0] grp_l1_next_line,
    input wire [           BULK_PORTS-1:0] bulk_grant,
    input wire [  BULK_PORTS*SET_BITS-1:0] bulk_set,
    input wire [  BULK_PORTS*WAY_BITS-1:0] bulk_way,
    input wire                             grp_l1_unlock
);

  localparam TAG_BITS = LINE_BITS - SET_BITS;
  localparam ROW_BITS = L1_WAYS * TAG_BITS;
  localparam ENTRIES = L1_SETS * L1_WAYS;
  localparam LINES = 1 << LINE_BITS;

  wire                           l1_snp_ready;
  wire                           l1_snp_res_valid;
  wire [                    1:0] l1_snp_res_action;
  wire [          LINE_BITS-1:0] l1_snp_res_line;
  wire                           l1_mshr_fill_ready;
  wire                           l1_grp_ready;
  wire                           l1_grp_res_valid;
  wire [                    2:0] l1_grp_res_code;
  wire [           WAY_BITS-1:0] l1_grp_res_way;

  wire                           tag_read_valid;
  wire [           SET_BITS-1:0] tag_read_set;
  wire                           tag_write_valid;
  wire [           SET_BITS-1:0] tag_write_set;
  wire [           ROW_BITS-1:0] tag_write_row;
  wire [          2*ENTRIES-1:0] state_vec;
  wire [            ENTRIES-1:0] lock_vec;
  wire [            ENTRIES-1:0] pin_vec;
  wire                           update_valid;
  wire [           SET_BITS-1:0] update_set;
  wire [           WAY_BITS-1:0] update_way;
  wire                           update_state_write;
  wire [                    1:0] update_state;
  wire                           update_lock;
  wire                           update_pin_set;
  wire                           update_pin_clear;
  wire [            L1_WAYS-1:0] repl_candidate;
  wire [            L1_WAYS-1:0] repl_invalid;
  wire [            L1_WAYS-1:0] head_guard;
  wire [           WAY_BITS-1:0] repl_way;
  wire                           repl_found;
  wire                           touch_valid;
  wire [           WAY_BITS-1:0] touch_way;

  reg  [   L1_SETS*ROW_BITS-1:0] tag_rows_reg;
  reg  [           ROW_BITS-1:0] tag_read_row_reg;

  wire                           walk_valid;
  wire [           SET_BITS-1:0] walk_set;
  wire                           walk_buffer;
  wire [        WB_IDX_BITS-1:0] walk_wb_index;
  wire                           walk_take;
  wire                           walk_in_flight;
  wire                           walk_release_valid;
  wire [        WB_IDX_BITS-1:0] walk_release_index;
  wire                           walk_revisit_valid;
  wire [           SET_BITS-1:0] walk_revisit_set;

  // data banks left out, their read data is free
  wire [`HSB_LINE_DATA_BITS-1:0] maint_rdata;

  hsb_l1_walk #(
      .L1_SETS    (L1_SETS),
      .L1_WAYS    (L1_WAYS),
      .WB_BUFFERS (WB_BUFFERS),
      .GROUP_LINES(GROUP_LINES),
      .LINE_BITS  (LINE_BITS)
  ) u_walk (
      .clk                     (clk),
      .rst                     (rst),
      .cfg_fill_enable         (cfg_fill_enable),
      .cfg_walk_valid          (cfg_walk_valid),
      .cfg_walk_way            (cfg_walk_way),
      .cfg_old_epoch           (cfg_old_epoch),
      .l1_walk_walked          (),
      .l1_walk_done            (),
      .state_vec               (state_vec),
      .lock_vec                (lock_vec),
      .pin_vec                 (pin_vec),
      .grp_l1_head_valid       (grp_l1_head_valid),
      .grp_l1_head_line        (grp_l1_head_line),
      .grp_l1_next_valid       (grp_l1_next_valid),
      .grp_l1_next_line        (grp_l1_next_line),
      .l1_mshr_walk_claim      (),
      .mshr_l1_walk_spare_valid(mshr_l1_walk_spare_valid),
      .mshr_l1_walk_spare_index(mshr_l1_walk_spare_index),
      .l1_mshr_walk_take       (),
      .release_valid           (walk_release_valid),
      .release_index           (walk_release_index),
      .step_valid              (walk_valid),
      .step_set                (walk_set),
      .step_buffer             (walk_buffer),
      .step_wb_index           (walk_wb_index),
      .step_take               (walk_take),
      .step_in_flight          (walk_in_flight),
      .revisit_valid           (walk_revisit_valid),
      .revisit_set             (walk_revisit_set)
  );

  hsb_l1_guard #(
      .L1_SETS    (L1_SETS),
      .L1_WAYS    (L1_WAYS),
      .GROUP_LINES(GROUP_LINES),
      .LINE_BITS  (LINE_BITS)
  ) u_guard (
      .set       (update_set),
      .tag_row   (tag_read_row_reg),
      .head_valid(grp_l1_head_valid),
      .head_line (grp_l1_head_line),
      .guard     (head_guard)
  );

  hsb_l1_pipe #(
      .L1_SETS      (L1_SETS),
      .L1_WAYS      (L1_WAYS),
      .MSHRS        (MSHRS),
      .GROUP_LINES  (GROUP_LINES),
      .WB_BUFFERS   (WB_BUFFERS),
      .SNOOP_ID_BITS(1),
      .LINE_BITS    (LINE_BITS)
  ) u_pipe (
      .clk                          (clk),
      .rst                          (rst),
      .cfg_way_enable               (cfg_way_enable),
      .cfg_fill_enable              (cfg_fill_enable),
      .cfg_old_epoch                (cfg_old_epoch),
      .snp_l1_valid                 (snp_l1_valid),
      .snp_l1_replay                (snp_l1_replay),
      .snp_l1_opcode                (snp_l1_opcode),
      .snp_l1_line                  (snp_l1_line),
      .snp_l1_id                    (snp_l1_id),
      .snp_l1_slot                  (snp_l1_slot),
      .l1_snp_ready                 (l1_snp_ready),
      .l1_snp_res_valid             (l1_snp_res_valid),
      .l1_snp_res_action            (l1_snp_res_action),
      .l1_snp_res_state             (),
      .l1_snp_res_replay            (),
      .l1_snp_res_id                (),
      .l1_snp_res_opcode            (),
      .l1_snp_res_line              (l1_snp_res_line),
      .l1_snp_res_slot              (),
      .mshr_l1_fill_valid           (mshr_l1_fill_valid),
      .mshr_l1_fill_id              (mshr_l1_fill_id),
      .mshr_l1_fill_line            (mshr_l1_fill_line),
      .mshr_l1_fill_state           (mshr_l1_fill_state),
      .mshr_l1_fill_lock            (mshr_l1_fill_lock),
      .mshr_l1_fill_dataless        (mshr_l1_fill_dataless),
      .mshr_l1_fill_pinned          (mshr_l1_fill_pinned),
      .mshr_l1_fill_prefetch        (mshr_l1_fill_prefetch),
      .mshr_l1_fill_way             (mshr_l1_fill_way),
      .mshr_l1_fill_slot            (mshr_l1_fill_slot),
      .mshr_l1_fill_wb_valid        (mshr_l1_fill_wb_valid),
      .mshr_l1_fill_wb_index        (mshr_l1_fill_wb_index),
      .mshr_l1_fill_data            ({`HSB_LINE_DATA_BITS{1'b0}}),
      .l1_mshr_fill_ready           (l1_mshr_fill_ready),
      .l1_mshr_fill_done_valid      (),
      .l1_mshr_fill_done_id         (),
      .l1_mshr_fill_done_alloc      (),
      .l1_mshr_fill_done_victim     (),
      .l1_mshr_fill_done_victim_line(),
      .mshr_wb_valid                (mshr_wb_valid),
      .mshr_wb_line                 (mshr_wb_line),
      .l1_mshr_wb_take_valid        (),
      .l1_mshr_wb_take_index        (),
      .l1_mshr_wb_take_id           (),
      .walk_valid                   (walk_valid),
      .walk_set                     (walk_set),
      .walk_way                     (cfg_walk_way),
      .walk_buffer                  (walk_buffer),
      .walk_wb_index                (walk_wb_index),
      .walk_take                    (walk_take),
      .walk_in_flight               (walk_in_flight),
      .walk_revisit_valid           (walk_revisit_valid),
      .walk_revisit_set             (walk_revisit_set),
      .walk_release_valid           (walk_release_valid),
      .walk_release_index           (walk_release_index),
      .l1_mshr_walk_res_valid       (),
      .l1_mshr_walk_res_index       (),
      .l1_mshr_walk_res_victim      (),
      .l1_mshr_walk_res_line        (),
      .grp_l1_valid                 (grp_l1_valid),
      .grp_l1_op                    (grp_l1_op),
      .grp_l1_line                  (grp_l1_line),
      .grp_l1_slot                  (grp_l1_slot),
      .grp_l1_need_data             (grp_l1_need_data),
      .grp_l1_pass                  (grp_l1_pass),
      .l1_grp_ready                 (l1_grp_ready),
      .l1_grp_res_valid             (l1_grp_res_valid),
      .l1_grp_res_code              (l1_grp_res_code),
      .l1_grp_res_slot              (),
      .l1_grp_res_way               (l1_grp_res_way),
      .l1_grp_res_pass              (),
      .l1_rdata_valid               (),
      .l1_rdata_dest                (),
      .l1_rdata_tag                 (),
      .l1_rdata                     (),
      .l1_notice_valid              (),
      .l1_notice_line               (),
      .l1_ev_lock                   (),
      .tag_read_valid               (tag_read_valid),
      .tag_read_set                 (tag_read_set),
      .tag_read_row                 (tag_read_row_reg),
      .tag_write_valid              (tag_write_valid),
      .tag_write_set                (tag_write_set),
      .tag_write_row                (tag_write_row),
      .state_vec                    (state_vec),
      .lock_vec                     (lock_vec),
      .pin_vec                      (pin_vec),
      .update_valid                 (update_valid),
      .update_set                   (update_set),
      .update_way                   (update_way),
      .update_state_write           (update_state_write),
      .update_state                 (update_state),
      .update_lock                  (update_lock),
      .update_pin_set               (update_pin_set),
      .update_pin_clear             (update_pin_clear),
      .repl_candidate               (repl_candidate),
      .repl_invalid                 (repl_invalid),
      .head_guard                   (head_guard),
      .repl_way                     (repl_way),
      .repl_found                   (repl_found),
      .touch_valid                  (touch_valid),
      .touch_way                    (touch_way),
      .maint_valid                  (),
      .maint_write                  (),
      .maint_set                    (),
      .maint_way                    (),
      .maint_wdata                  (),
      .maint_rdata                  (maint_rdata)
  );

  hsb_l1_state #(
      .L1_SETS   (L1_SETS),
      .L1_WAYS   (L1_WAYS),
      .BULK_PORTS(BULK_PORTS)
  ) u_state (
      .clk               (clk),
      .rst               (rst),
      .update_valid      (update_valid),
      .update_set        (update_set),
      .update_way        (update_way),
      .update_state_write(update_state_write),
      .update_state      (update_state),
      .update_lock       (update_lock),
      .update_pin_set    (update_pin_set),
      .update_pin_clear  (update_pin_clear),
      .bulk_grant        (bulk_grant),
      .bulk_set          (bulk_set),
      .bulk_way          (bulk_way),
      .unlock            (grp_l1_unlock),
      .state_vec         (state_vec),
      .lock_vec          (lock_vec),
      .pin_vec           (pin_vec)
  );

  hsb_l1_repl #(
      .L1_SETS(L1_SETS),
      .L1_WAYS(L1_WAYS)
  ) u_repl (
      .clk         (clk),
      .rst         (rst),
      .set         (update_set),
      .candidate   (repl_candidate),
      .invalid     (repl_invalid),
      .victim_way  (repl_way),
      .victim_found(repl_found),
      .touch_valid (touch_valid),
      .touch_way   (touch_way)
  );

  // Maintenance tag copy as the behavioural model of hsb_ram_sp, kept here so that the
  // properties can read every row. Free read data would let one line hit in two ways.
  always @(posedge clk) begin
    if (tag_write_valid) begin
      tag_rows_reg[tag_write_set*ROW_BITS+:ROW_BITS] <= tag_write_row;
    end else if (tag_read_valid) begin
      tag_read_row_reg <= tag_rows_reg[tag_read_set*ROW_BITS+:ROW_BITS];
    end
  end

  // locked lines, by line address
  reg     [LINES-1:0] line_locked;
  integer             line;
  integer             way;

  always @* begin
    for (line = 0; line < LINES; line = line + 1) begin
      line_locked[line] = 1'b0;
      for (way = 0; way < L1_WAYS; way = way + 1) begin
        if (lock_vec[(line%L1_SETS)*L1_WAYS+way] &&
            state_vec[2*((line%L1_SETS)*L1_WAYS+way)+:2] != `HSB_ST_I &&
            tag_rows_reg[(line%L1_SETS)*ROW_BITS+way*TAG_BITS+:TAG_BITS] == line / L1_SETS) begin
          line_locked[line] = 1'b1;
        end
      end
    end
  end

  // environment history
  reg started_reg = 1'b0;
  reg checked_reg;
  reg [LINE_BITS-1:0] group_line_m1_reg;
  reg [LINE_BITS-1:0] group_line_m2_reg;
  reg pin_known_reg;
  reg [LINE_BITS-1:0] pin_line_reg;
  reg [WAY_BITS-1:0] pin_way_reg;
  reg [2*ENTRIES-1:0] state_last_reg;
  reg [ENTRIES-1:0] lock_last_reg;
  reg [LINES-1:0] line_locked_last_reg;

  wire pin_reported = l1_grp_res_valid && l1_grp_res_code == `HSB_GRES_FAIL_S;
  wire pinned_fill_sent = mshr_l1_fill_valid && l1_mshr_fill_ready && mshr_l1_fill_pinned;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    group_line_m1_reg <= grp_l1_line;
    group_line_m2_reg <= group_line_m1_reg;
    state_last_reg <= state_vec;
    if (rst) begin
      checked_reg <= 1'b0;
      pin_known_reg <= 1'b0;
      lock_last_reg <= {ENTRIES{1'b0}};
      line_locked_last_reg <= {LINES{1'b0}};
    end else begin
      checked_reg <= 1'b1;
      lock_last_reg <= lock_vec;
      line_locked_last_reg <= line_locked;

      if (grp_l1_unlock || pinned_fill_sent) begin
        pin_known_reg <= 1'b0;
      end else if (pin_reported) begin
        pin_known_reg <= 1'b1;
        pin_line_reg  <= group_line_m2_reg;
        pin_way_reg   <= l1_grp_res_way;
      end
    end
  end

  integer port;

  always @* begin
    if (!started_reg) assume (rst);

    // the ordered upgrade of the last lock that failed in S fills the way that it reported
    assume (!(mshr_l1_fill_valid && mshr_l1_fill_pinned) ||
            (mshr_l1_fill_lock && pin_known_reg && pin_line_reg == mshr_l1_fill_line &&
             pin_way_reg == mshr_l1_fill_way));

    // bulk writes only to the lines of the lock phase
    for (port = 0; port < BULK_PORTS; port = port + 1) begin
      assume (!bulk_grant[port] ||
              lock_vec[{bulk_set[port*SET_BITS+:SET_BITS], bulk_way[port*WAY_BITS+:WAY_BITS]}]);
    end
  end

  // a locked line is never evicted, downgraded or supplied
  reg [L1_WAYS-1:0] tag_changed;
  reg [ENTRIES-1:0] state_fell;
  reg [ENTRIES-1:0] state_unowned;
  integer entry;

  always @* begin
    for (way = 0; way < L1_WAYS; way = way + 1) begin
      tag_changed[way] = tag_write_valid && lock_vec[tag_write_set*L1_WAYS+way] &&
          tag_write_row[way*TAG_BITS+:TAG_BITS] !=
          tag_rows_reg[tag_write_set*ROW_BITS+way*TAG_BITS+:TAG_BITS];
    end
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      state_fell[entry] = lock_last_reg[entry] &&
          state_vec[2*entry+:2] < state_last_reg[2*entry+:2];
      state_unowned[entry] = lock_vec[entry] && !state_vec[2*entry+1];
    end
  end

  always @* begin
    if (!rst && checked_reg) begin
      l1_locked_not_evicted : assert (tag_changed == {L1_WAYS{1'b0}});
      l1_locked_not_downgraded :
      assert (state_fell == {ENTRIES{1'b0}} && state_unowned == {ENTRIES{1'b0}});
      l1_locked_not_supplied :
      assert (!(l1_snp_res_valid && line_locked_last_reg[l1_snp_res_line] &&
                l1_snp_res_action != `HSB_SACT_PARK && l1_snp_res_action != `HSB_SACT_NACK));
    end
  end

endmodule
