`include "hsb_defs.vh"

module hsb_l1 #(
    parameter LOAD_PORTS    = 2,
    parameter L1_SETS       = 128,
    parameter L1_WAYS       = 8,
    parameter MSHRS         = 16,
    parameter GROUP_LINES   = 16,
    parameter WB_BUFFERS    = 8,
    parameter SNOOP_ID_BITS = 8,
    parameter BULK_PORTS    = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [        L1_WAYS-1:0] cfg_way_enable,
    input  wire [        L1_WAYS-1:0] cfg_fill_enable,
    input  wire                       cfg_walk_valid,
    input  wire [$clog2(L1_WAYS)-1:0] cfg_walk_way,
    input  wire                       cfg_old_epoch,
    output wire                       l1_walk_walked,
    output wire                       l1_walk_done,

    // load lookups
    input  wire [                    LOAD_PORTS-1:0] fwd_l1_tag_valid,
    input  wire [`HSB_LINE_ADDR_BITS*LOAD_PORTS-1:0] fwd_l1_tag_line,
    output wire [                    LOAD_PORTS-1:0] l1_fwd_tag_grant,
    output wire [                    LOAD_PORTS-1:0] l1_fwd_hit,
    output wire [    $clog2(L1_WAYS)*LOAD_PORTS-1:0] l1_fwd_way,
    input  wire [                    LOAD_PORTS-1:0] fwd_l1_data_valid,
    input  wire [    $clog2(L1_SETS)*LOAD_PORTS-1:0] fwd_l1_data_set,
    input  wire [    $clog2(L1_WAYS)*LOAD_PORTS-1:0] fwd_l1_data_way,
    input  wire [                    LOAD_PORTS-1:0] fwd_l1_data_half,
    output wire [                    LOAD_PORTS-1:0] l1_fwd_data_grant,
    output wire [     `HSB_BEAT_BITS*LOAD_PORTS-1:0] l1_fwd_data,

    // snoops
    input  wire                           snp_l1_valid,
    input  wire                           snp_l1_replay,
    input  wire [                    1:0] snp_l1_opcode,
    input  wire [`HSB_LINE_ADDR_BITS-1:0] snp_l1_line,
    input  wire [      SNOOP_ID_BITS-1:0] snp_l1_id,
    input  wire [$clog2(GROUP_LINES)-1:0] snp_l1_slot,
    output wire                           l1_snp_ready,
    output wire                           l1_snp_res_valid,
    output wire [                    1:0] l1_snp_res_action,
    output wire                           l1_snp_res_state,
    output wire                           l1_snp_res_replay,
    output wire [      SNOOP_ID_BITS-1:0] l1_snp_res_id,
    output wire [                    1:0] l1_snp_res_opcode,
    output wire [`HSB_LINE_ADDR_BITS-1:0] l1_snp_res_line,
    output wire [$clog2(GROUP_LINES)-1:0] l1_snp_res_slot,

    // fills
    input  wire                           mshr_l1_fill_valid,
    input  wire [      $clog2(MSHRS)-1:0] mshr_l1_fill_id,
    input  wire [`HSB_LINE_ADDR_BITS-1:0] mshr_l1_fill_line,
    input  wire                           mshr_l1_fill_state,
    input  wire                           mshr_l1_fill_lock,
    input  wire                           mshr_l1_fill_dataless,
    input  wire                           mshr_l1_fill_pinned,
    input  wire                           mshr_l1_fill_prefetch,
    input  wire [    $clog2(L1_WAYS)-1:0] mshr_l1_fill_way,
    input  wire [$clog2(GROUP_LINES)-1:0] mshr_l1_fill_slot,
    input  wire                           mshr_l1_fill_wb_valid,
    input  wire [ $clog2(WB_BUFFERS)-1:0] mshr_l1_fill_wb_index,
    input  wire [`HSB_LINE_DATA_BITS-1:0] mshr_l1_fill_data,
    output wire                           l1_mshr_fill_ready,
    output wire                           l1_mshr_fill_done_valid,
    output wire [      $clog2(MSHRS)-1:0] l1_mshr_fill_done_id,
    output wire                           l1_mshr_fill_done_alloc,
    output wire                           l1_mshr_fill_done_victim,
    output wire [`HSB_LINE_ADDR_BITS-1:0] l1_mshr_fill_done_victim_line,

    // write-back buffers
    input  wire [                    WB_BUFFERS-1:0] mshr_wb_valid,
    input  wire [`HSB_LINE_ADDR_BITS*WB_BUFFERS-1:0] mshr_wb_line,
    output wire                                      l1_mshr_wb_take_valid,
    output wire [            $clog2(WB_BUFFERS)-1:0] l1_mshr_wb_take_index,
    output wire [                 SNOOP_ID_BITS-1:0] l1_mshr_wb_take_id,

    // walk write-back buffers
    output wire                           l1_mshr_walk_claim,
    input  wire                           mshr_l1_walk_spare_valid,
    input  wire [ $clog2(WB_BUFFERS)-1:0] mshr_l1_walk_spare_index,
    output wire                           l1_mshr_walk_take,
    output wire                           l1_mshr_walk_res_valid,
    output wire [ $clog2(WB_BUFFERS)-1:0] l1_mshr_walk_res_index,
    output wire                           l1_mshr_walk_res_victim,
    output wire [`HSB_LINE_ADDR_BITS-1:0] l1_mshr_walk_res_line,

    // group sequencer requests
    input  wire                           grp_l1_valid,
    input  wire [                    1:0] grp_l1_op,
    input  wire [`HSB_LINE_ADDR_BITS-1:0] grp_l1_line,
    input  wire [$clog2(GROUP_LINES)-1:0] grp_l1_slot,
    input  wire                           grp_l1_need_data,
    input  wire                           grp_l1_pass,
    output wire                           l1_grp_ready,
    output wire                           l1_grp_res_valid,
    output wire [                    2:0] l1_grp_res_code,
    output wire [$clog2(GROUP_LINES)-1:0] l1_grp_res_slot,
    output wire [    $clog2(L1_WAYS)-1:0] l1_grp_res_way,
    output wire                           l1_grp_res_pass,

    // head and next group lines
    input wire [                    GROUP_LINES-1:0] grp_l1_head_valid,
    input wire [GROUP_LINES*`HSB_LINE_ADDR_BITS-1:0] grp_l1_head_line,
    input wire [                    GROUP_LINES-1:0] grp_l1_next_valid,
    input wire [GROUP_LINES*`HSB_LINE_ADDR_BITS-1:0] grp_l1_next_line,

    // bulk write and unlock
    input  wire [                    BULK_PORTS-1:0] grp_l1_bw_valid,
    input  wire [    BULK_PORTS*$clog2(L1_SETS)-1:0] grp_l1_bw_set,
    input  wire [    BULK_PORTS*$clog2(L1_WAYS)-1:0] grp_l1_bw_way,
    input  wire [BULK_PORTS*`HSB_LINE_DATA_BITS-1:0] grp_l1_bw_data,
    output wire [                    BULK_PORTS-1:0] l1_grp_bw_grant,
    input  wire                                      grp_l1_unlock,

    // read data, notices, events
    output wire                            l1_rdata_valid,
    output wire [                     1:0] l1_rdata_dest,
    output wire [                     7:0] l1_rdata_tag,
    output wire [ `HSB_LINE_DATA_BITS-1:0] l1_rdata,
    output wire                            l1_notice_valid,
    output wire [ `HSB_LINE_ADDR_BITS-1:0] l1_notice_line,
    output wire [$clog2(BULK_PORTS+1)-1:0] l1_ev_write,
    output wire                            l1_ev_lock,
    output wire                            l1_err
);

  localparam LINE_BITS = `HSB_LINE_ADDR_BITS;
  localparam SET_BITS = $clog2(L1_SETS);
  localparam WAY_BITS = $clog2(L1_WAYS);
  localparam TAG_BITS = LINE_BITS - SET_BITS;
  localparam ROW_BITS = L1_WAYS * TAG_BITS;
  localparam ENTRIES = L1_SETS * L1_WAYS;
  localparam WB_IDX_BITS = $clog2(WB_BUFFERS);

  // maintenance tag copy
  wire                           tag_read_valid;
  wire [           SET_BITS-1:0] tag_read_set;
  wire [           ROW_BITS-1:0] tag_read_row;
  wire                           tag_write_valid;
  wire [           SET_BITS-1:0] tag_write_set;
  wire [           ROW_BITS-1:0] tag_write_row;

  // state, lock and pin flops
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

  // replacement
  wire [            L1_WAYS-1:0] repl_candidate;
  wire [            L1_WAYS-1:0] repl_invalid;
  wire [            L1_WAYS-1:0] head_guard;
  wire [           WAY_BITS-1:0] repl_way;
  wire                           repl_found;
  wire                           touch_valid;
  wire [           WAY_BITS-1:0] touch_way;

  // maintenance data access
  wire                           maint_valid;
  wire                           maint_write;
  wire [           SET_BITS-1:0] maint_set;
  wire [           WAY_BITS-1:0] maint_way;
  wire [`HSB_LINE_DATA_BITS-1:0] maint_wdata;
  wire [`HSB_LINE_DATA_BITS-1:0] maint_rdata;

  // way walk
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
      .l1_walk_walked          (l1_walk_walked),
      .l1_walk_done            (l1_walk_done),
      .state_vec               (state_vec),
      .lock_vec                (lock_vec),
      .pin_vec                 (pin_vec),
      .grp_l1_head_valid       (grp_l1_head_valid),
      .grp_l1_head_line        (grp_l1_head_line),
      .grp_l1_next_valid       (grp_l1_next_valid),
      .grp_l1_next_line        (grp_l1_next_line),
      .l1_mshr_walk_claim      (l1_mshr_walk_claim),
      .mshr_l1_walk_spare_valid(mshr_l1_walk_spare_valid),
      .mshr_l1_walk_spare_index(mshr_l1_walk_spare_index),
      .l1_mshr_walk_take       (l1_mshr_walk_take),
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
      .tag_row   (tag_read_row),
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
      .SNOOP_ID_BITS(SNOOP_ID_BITS),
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
      .l1_snp_res_state             (l1_snp_res_state),
      .l1_snp_res_replay            (l1_snp_res_replay),
      .l1_snp_res_id                (l1_snp_res_id),
      .l1_snp_res_opcode            (l1_snp_res_opcode),
      .l1_snp_res_line              (l1_snp_res_line),
      .l1_snp_res_slot              (l1_snp_res_slot),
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
      .mshr_l1_fill_data            (mshr_l1_fill_data),
      .l1_mshr_fill_ready           (l1_mshr_fill_ready),
      .l1_mshr_fill_done_valid      (l1_mshr_fill_done_valid),
      .l1_mshr_fill_done_id         (l1_mshr_fill_done_id),
      .l1_mshr_fill_done_alloc      (l1_mshr_fill_done_alloc),
      .l1_mshr_fill_done_victim     (l1_mshr_fill_done_victim),
      .l1_mshr_fill_done_victim_line(l1_mshr_fill_done_victim_line),
      .mshr_wb_valid                (mshr_wb_valid),
      .mshr_wb_line                 (mshr_wb_line),
      .l1_mshr_wb_take_valid        (l1_mshr_wb_take_valid),
      .l1_mshr_wb_take_index        (l1_mshr_wb_take_index),
      .l1_mshr_wb_take_id           (l1_mshr_wb_take_id),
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
      .l1_mshr_walk_res_valid       (l1_mshr_walk_res_valid),
      .l1_mshr_walk_res_index       (l1_mshr_walk_res_index),
      .l1_mshr_walk_res_victim      (l1_mshr_walk_res_victim),
      .l1_mshr_walk_res_line        (l1_mshr_walk_res_line),
      .grp_l1_valid                 (grp_l1_valid),
      .grp_l1_op                    (grp_l1_op),
      .grp_l1_line                  (grp_l1_line),
      .grp_l1_slot                  (grp_l1_slot),
      .grp_l1_need_data             (grp_l1_need_data),
      .grp_l1_pass                  (grp_l1_pass),
      .l1_grp_ready                 (l1_grp_ready),
      .l1_grp_res_valid             (l1_grp_res_valid),
      .l1_grp_res_code              (l1_grp_res_code),
      .l1_grp_res_slot              (l1_grp_res_slot),
      .l1_grp_res_way               (l1_grp_res_way),
      .l1_grp_res_pass              (l1_grp_res_pass),
      .l1_rdata_valid               (l1_rdata_valid),
      .l1_rdata_dest                (l1_rdata_dest),
      .l1_rdata_tag                 (l1_rdata_tag),
      .l1_rdata                     (l1_rdata),
      .l1_notice_valid              (l1_notice_valid),
      .l1_notice_line               (l1_notice_line),
      .l1_ev_lock                   (l1_ev_lock),
      .l1_err                       (l1_err),
      .tag_read_valid               (tag_read_valid),
      .tag_read_set                 (tag_read_set),
      .tag_read_row                 (tag_read_row),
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
      .maint_valid                  (maint_valid),
      .maint_write                  (maint_write),
      .maint_set                    (maint_set),
      .maint_way                    (maint_way),
      .maint_wdata                  (maint_wdata),
      .maint_rdata                  (maint_rdata)
  );

  hsb_l1_tags #(
      .LOAD_PORTS(LOAD_PORTS),
      .L1_SETS   (L1_SETS),
      .L1_WAYS   (L1_WAYS),
      .LINE_BITS (LINE_BITS)
  ) u_tags (
      .clk             (clk),
      .rst             (rst),
      .fwd_l1_tag_valid(fwd_l1_tag_valid),
      .fwd_l1_tag_line (fwd_l1_tag_line),
      .l1_fwd_tag_grant(l1_fwd_tag_grant),
      .l1_fwd_hit      (l1_fwd_hit),
      .l1_fwd_way      (l1_fwd_way),
      .state_vec       (state_vec),
      .read_valid      (tag_read_valid),
      .read_set        (tag_read_set),
      .read_row        (tag_read_row),
      .write_valid     (tag_write_valid),
      .write_set       (tag_write_set),
      .write_row       (tag_write_row)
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
      .bulk_grant        (l1_grp_bw_grant),
      .bulk_set          (grp_l1_bw_set),
      .bulk_way          (grp_l1_bw_way),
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

  hsb_l1_data #(
      .LOAD_PORTS(LOAD_PORTS),
      .L1_SETS   (L1_SETS),
      .L1_WAYS   (L1_WAYS),
      .BULK_PORTS(BULK_PORTS)
  ) u_data (
      .clk              (clk),
      .rst              (rst),
      .maint_valid      (maint_valid),
      .maint_write      (maint_write),
      .maint_set        (maint_set),
      .maint_way        (maint_way),
      .maint_wdata      (maint_wdata),
      .maint_rdata      (maint_rdata),
      .grp_l1_bw_valid  (grp_l1_bw_valid),
      .grp_l1_bw_set    (grp_l1_bw_set),
      .grp_l1_bw_way    (grp_l1_bw_way),
      .grp_l1_bw_data   (grp_l1_bw_data),
      .l1_grp_bw_grant  (l1_grp_bw_grant),
      .l1_ev_write      (l1_ev_write),
      .fwd_l1_data_valid(fwd_l1_data_valid),
      .fwd_l1_data_set  (fwd_l1_data_set),
      .fwd_l1_data_way  (fwd_l1_data_way),
      .fwd_l1_data_half (fwd_l1_data_half),
      .l1_fwd_data_grant(l1_fwd_data_grant),
      .l1_fwd_data      (l1_fwd_data)
  );

endmodule
