`include "hsb_defs.vh"

module hsb_top #(
    parameter SQ_ENTRIES    = 64,
    parameter SB_ENTRIES    = 32,
    parameter LOAD_PORTS    = 2,
    parameter COMMIT_WIDTH  = 2,
    parameter L1_SETS       = 128,
    parameter L1_WAYS       = 8,
    parameter MSHRS         = 16,
    parameter GROUP_LINES   = 16,
    parameter WB_BUFFERS    = 8,
    parameter LOAD_ID_BITS  = 8,
    parameter SNOOP_ID_BITS = 8,
    parameter TXN_ID_BITS   = 6
) (
    input wire clk,
    input wire rst,

    // sq allocation
    input  wire [    COMMIT_WIDTH-1:0] s_alloc_valid,
    input  wire [  2*COMMIT_WIDTH-1:0] s_alloc_kind,
    input  wire [  4*COMMIT_WIDTH-1:0] s_alloc_amo_op,
    output wire                        s_alloc_ready,
    output wire [$clog2(SQ_ENTRIES):0] s_alloc_index,

    // store address and data from execution
    input wire [                       COMMIT_WIDTH-1:0] s_sta_valid,
    input wire [COMMIT_WIDTH*($clog2(SQ_ENTRIES)+1)-1:0] s_sta_index,
    input wire [                    48*COMMIT_WIDTH-1:0] s_sta_addr,
    input wire [                     2*COMMIT_WIDTH-1:0] s_sta_size,
    input wire [                       COMMIT_WIDTH-1:0] s_std_valid,
    input wire [COMMIT_WIDTH*($clog2(SQ_ENTRIES)+1)-1:0] s_std_index,
    input wire [                    64*COMMIT_WIDTH-1:0] s_std_data,

    // commit and flush
    input wire [    COMMIT_WIDTH-1:0] s_commit_valid,
    input wire                        s_flush_valid,
    input wire [$clog2(SQ_ENTRIES):0] s_flush_index,

    // fence and amo completion
    output wire        s_fence_done,
    output wire        s_amo_resp_valid,
    output wire [63:0] s_amo_resp_data,

    // load ports
    input  wire [                       LOAD_PORTS-1:0] s_load_valid,
    output wire [                       LOAD_PORTS-1:0] s_load_ready,
    input  wire [          LOAD_PORTS*LOAD_ID_BITS-1:0] s_load_id,
    input  wire [                    48*LOAD_PORTS-1:0] s_load_addr,
    input  wire [                     2*LOAD_PORTS-1:0] s_load_size,
    input  wire [LOAD_PORTS*($clog2(SQ_ENTRIES)+1)-1:0] s_load_sq_bound,
    output wire [                       LOAD_PORTS-1:0] s_load_resp_valid,
    output wire [          LOAD_PORTS*LOAD_ID_BITS-1:0] s_load_resp_id,
    output wire [                     3*LOAD_PORTS-1:0] s_load_resp_reason,
    output wire [                    64*LOAD_PORTS-1:0] s_load_resp_data,

    // miss returns
    output wire                    s_mret_valid,
    output wire [LOAD_ID_BITS-1:0] s_mret_id,
    output wire [             2:0] s_mret_reason,
    output wire [            63:0] s_mret_data,

    // notices to the load queue
    output wire                           s_notice_valid,
    output wire [`HSB_LINE_ADDR_BITS-1:0] s_notice_line,

    // apb registers
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,

    // l2 request channel
    output wire                           m_req_valid,
    input  wire                           m_req_ready,
    output wire [                    2:0] m_req_opcode,
    output wire [        TXN_ID_BITS-1:0] m_req_id,
    output wire [`HSB_LINE_ADDR_BITS-1:0] m_req_line,

    // l2 dataless responses
    input  wire                   m_rsp_valid,
    output wire                   m_rsp_ready,
    input  wire [            1:0] m_rsp_opcode,
    input  wire [TXN_ID_BITS-1:0] m_rsp_id,

    // l2 inbound data
    input  wire                      m_rdat_valid,
    output wire                      m_rdat_ready,
    input  wire [   TXN_ID_BITS-1:0] m_rdat_id,
    input  wire                      m_rdat_state,
    input  wire                      m_rdat_last,
    input  wire [`HSB_BEAT_BITS-1:0] m_rdat_data,

    // l2 snoops
    input  wire                           m_snp_valid,
    output wire                           m_snp_ready,
    input  wire [                    1:0] m_snp_opcode,
    input  wire [      SNOOP_ID_BITS-1:0] m_snp_id,
    input  wire [`HSB_LINE_ADDR_BITS-1:0] m_snp_line,

    // l2 snoop responses and completion acknowledgements
    output wire                     m_srsp_valid,
    input  wire                     m_srsp_ready,
    output wire [              1:0] m_srsp_opcode,
    output wire [SNOOP_ID_BITS-1:0] m_srsp_id,
    output wire                     m_srsp_state,

    // l2 outbound data
    output wire                      m_wdat_valid,
    input  wire                      m_wdat_ready,
    output wire                      m_wdat_kind,
    output wire [ SNOOP_ID_BITS-1:0] m_wdat_id,
    output wire                      m_wdat_cancel,
    output wire                      m_wdat_last,
    output wire [`HSB_BEAT_BITS-1:0] m_wdat_data
);

  localparam LINE_BITS = `HSB_LINE_ADDR_BITS;
  localparam SQ_IDX_BITS = $clog2(SQ_ENTRIES) + 1;
  localparam SB_IDX_BITS = $clog2(SB_ENTRIES);
  localparam SET_BITS = $clog2(L1_SETS);
  localparam WAY_BITS = $clog2(L1_WAYS);
  localparam MSHR_ID_BITS = $clog2(MSHRS);
  localparam WB_IDX_BITS = $clog2(WB_BUFFERS);
  localparam SLOT_BITS = $clog2(GROUP_LINES);
  localparam COUNT_BITS = $clog2(GROUP_LINES + 1);
  localparam EPOCH_BITS = 2;
  localparam BULK_PORTS = 4;
  localparam W = COMMIT_WIDTH;
  localparam P = LOAD_PORTS;

  // configuration
  wire [                               1:0] cfg_mode;
  wire                                      cfg_narrow;
  wire [                              15:0] cfg_drain_timer;
  wire [                     SB_IDX_BITS:0] cfg_watermark;
  wire [                       L1_WAYS-1:0] cfg_way_enable;
  wire [                               3:0] cfg_rank_bits;
  wire [                    EPOCH_BITS-1:0] cfg_epoch;
  wire                                      cfg_seal_req;
  wire                                      cfg_lock_hold;
  wire                                      cfg_walk_valid;
  wire [                      WAY_BITS-1:0] cfg_walk_way;
  wire [                       L1_WAYS-1:0] cfg_fill_enable;
  wire                                      cfg_old_epoch;
  wire                                      sb_old_epoch;
  wire                                      l1_walk_walked;
  wire                                      l1_walk_done;
  wire [                   GROUP_LINES-1:0] grp_l1_head_valid;
  wire [         GROUP_LINES*LINE_BITS-1:0] grp_l1_head_line;
  wire [                   GROUP_LINES-1:0] grp_l1_next_valid;
  wire [         GROUP_LINES*LINE_BITS-1:0] grp_l1_next_line;

  // sq to sb transfer
  wire [                             W-1:0] sq_sb_valid;
  wire [                           2*W-1:0] sq_sb_kind;
  wire [                           4*W-1:0] sq_sb_amo_op;
  wire [                          48*W-1:0] sq_sb_addr;
  wire [                           2*W-1:0] sq_sb_size;
  wire [                          64*W-1:0] sq_sb_data;
  wire [                             W-1:0] sb_sq_ready;

  // forwarding searches
  wire [                             P-1:0] fwd_sq_valid;
  wire [                          48*P-1:0] fwd_sq_addr;
  wire [                           2*P-1:0] fwd_sq_size;
  wire [                 SQ_IDX_BITS*P-1:0] fwd_sq_bound;
  wire [                           8*P-1:0] sq_fwd_mask;
  wire [                          64*P-1:0] sq_fwd_data;
  wire [                             P-1:0] sq_fwd_data_pending;
  wire [                             P-1:0] sq_fwd_addr_unknown;
  wire [                             P-1:0] sq_fwd_amo_older;
  wire [                             P-1:0] fwd_sb_valid;
  wire [                          48*P-1:0] fwd_sb_addr;
  wire [                           2*P-1:0] fwd_sb_size;
  wire [                           8*P-1:0] sb_fwd_mask;
  wire [                          64*P-1:0] sb_fwd_data;
  wire                                      sb_fwd_amo_pending;
  wire                                      fwd_sb_seal;
  wire                                      grp_amo_busy;

  // load lookups in the l1
  wire [                             P-1:0] fwd_l1_tag_valid;
  wire [                   LINE_BITS*P-1:0] fwd_l1_tag_line;
  wire [                             P-1:0] l1_fwd_tag_grant;
  wire [                             P-1:0] l1_fwd_hit;
  wire [                    WAY_BITS*P-1:0] l1_fwd_way;
  wire [                             P-1:0] fwd_l1_data_valid;
  wire [                    SET_BITS*P-1:0] fwd_l1_data_set;
  wire [                    WAY_BITS*P-1:0] fwd_l1_data_way;
  wire [                             P-1:0] fwd_l1_data_half;
  wire [                             P-1:0] l1_fwd_data_grant;
  wire [              `HSB_BEAT_BITS*P-1:0] l1_fwd_data;

  // load misses
  wire [                             P-1:0] fwd_mshr_valid;
  wire [                   LINE_BITS*P-1:0] fwd_mshr_line;
  wire [                LOAD_ID_BITS*P-1:0] fwd_mshr_id;
  wire [                           6*P-1:0] fwd_mshr_offset;
  wire [                           2*P-1:0] fwd_mshr_size;
  wire [                             P-1:0] mshr_fwd_accept;

  // sb head item and entry contents
  wire                                      sb_grp_valid;
  wire [                               1:0] sb_grp_kind;
  wire [                   SB_IDX_BITS-1:0] sb_grp_head;
  wire [                    COUNT_BITS-1:0] sb_grp_count;
  wire [                    EPOCH_BITS-1:0] sb_grp_epoch;
  wire                                      sb_grp_next_valid;
  wire [                   SB_IDX_BITS-1:0] sb_grp_next_head;
  wire [                    COUNT_BITS-1:0] sb_grp_next_count;
  wire [                               3:0] sb_grp_amo_op;
  wire [                               5:0] sb_grp_amo_offset;
  wire [                               1:0] sb_grp_amo_size;
  wire [                              63:0] sb_grp_amo_operand;
  wire [          SB_ENTRIES*LINE_BITS-1:0] sb_entry_line;
  wire [                    SB_ENTRIES-1:0] sb_entry_full;
  wire                                      grp_sb_merge_valid;
  wire [                   SB_IDX_BITS-1:0] grp_sb_merge_index;
  wire [           `HSB_LINE_DATA_BITS-1:0] grp_sb_merge_data;
  wire [        BULK_PORTS*SB_IDX_BITS-1:0] grp_sb_read_index;
  wire [BULK_PORTS*`HSB_LINE_DATA_BITS-1:0] sb_grp_read_data;
  wire                                      grp_sb_done;

  // maintenance pipeline requests from hsb_grp
  wire                                      grp_l1_valid;
  wire [                               1:0] grp_l1_op;
  wire [                     LINE_BITS-1:0] grp_l1_line;
  wire [                     SLOT_BITS-1:0] grp_l1_slot;
  wire                                      grp_l1_need_data;
  wire                                      grp_l1_pass;
  wire                                      l1_grp_ready;
  wire                                      l1_grp_res_valid;
  wire [                               2:0] l1_grp_res_code;
  wire [                     SLOT_BITS-1:0] l1_grp_res_slot;
  wire [                      WAY_BITS-1:0] l1_grp_res_way;
  wire                                      l1_grp_res_pass;

  // bulk write and unlock
  wire [                    BULK_PORTS-1:0] grp_l1_bw_valid;
  wire [           BULK_PORTS*SET_BITS-1:0] grp_l1_bw_set;
  wire [           BULK_PORTS*WAY_BITS-1:0] grp_l1_bw_way;
  wire [BULK_PORTS*`HSB_LINE_DATA_BITS-1:0] grp_l1_bw_data;
  wire [                    BULK_PORTS-1:0] l1_grp_bw_grant;
  wire                                      grp_l1_unlock;

  // ownership requests from hsb_grp
  wire                                      grp_mshr_pf_valid;
  wire [                     LINE_BITS-1:0] grp_mshr_pf_line;
  wire                                      mshr_grp_pf_ready;
  wire                                      mshr_grp_pf_fill_valid;
  wire [                     LINE_BITS-1:0] mshr_grp_pf_fill_line;
  wire                                      mshr_grp_pf_nack_valid;
  wire [                     LINE_BITS-1:0] mshr_grp_pf_nack_line;
  wire                                      grp_mshr_ord_valid;
  wire [                     LINE_BITS-1:0] grp_mshr_ord_line;
  wire                                      grp_mshr_ord_upgrade;
  wire [                      WAY_BITS-1:0] grp_mshr_ord_way;
  wire [                     SLOT_BITS-1:0] grp_mshr_ord_slot;
  wire                                      mshr_grp_ord_ready;

  // snoops into the maintenance pipeline
  wire                                      snp_l1_valid;
  wire                                      snp_l1_replay;
  wire [                               1:0] snp_l1_opcode;
  wire [                     LINE_BITS-1:0] snp_l1_line;
  wire [                 SNOOP_ID_BITS-1:0] snp_l1_id;
  wire [                     SLOT_BITS-1:0] snp_l1_slot;
  wire                                      l1_snp_ready;
  wire                                      l1_snp_res_valid;
  wire [                               1:0] l1_snp_res_action;
  wire                                      l1_snp_res_state;
  wire                                      l1_snp_res_replay;
  wire [                 SNOOP_ID_BITS-1:0] l1_snp_res_id;
  wire [                               1:0] l1_snp_res_opcode;
  wire [                     LINE_BITS-1:0] l1_snp_res_line;
  wire [                     SLOT_BITS-1:0] l1_snp_res_slot;

  // fills into the maintenance pipeline
  wire                                      mshr_l1_fill_valid;
  wire [                  MSHR_ID_BITS-1:0] mshr_l1_fill_id;
  wire [                     LINE_BITS-1:0] mshr_l1_fill_line;
  wire                                      mshr_l1_fill_state;
  wire                                      mshr_l1_fill_lock;
  wire                                      mshr_l1_fill_dataless;
  wire                                      mshr_l1_fill_pinned;
  wire                                      mshr_l1_fill_prefetch;
  wire [                      WAY_BITS-1:0] mshr_l1_fill_way;
  wire [                     SLOT_BITS-1:0] mshr_l1_fill_slot;
  wire                                      mshr_l1_fill_wb_valid;
  wire [                   WB_IDX_BITS-1:0] mshr_l1_fill_wb_index;
  wire [           `HSB_LINE_DATA_BITS-1:0] mshr_l1_fill_data;
  wire                                      l1_mshr_fill_ready;
  wire                                      l1_mshr_fill_done_valid;
  wire [                  MSHR_ID_BITS-1:0] l1_mshr_fill_done_id;
  wire                                      l1_mshr_fill_done_alloc;
  wire                                      l1_mshr_fill_done_victim;
  wire [                     LINE_BITS-1:0] l1_mshr_fill_done_victim_line;

  // write-back buffers seen by the pipeline
  wire [                    WB_BUFFERS-1:0] mshr_wb_valid;
  wire [          WB_BUFFERS*LINE_BITS-1:0] mshr_wb_line;
  wire                                      l1_mshr_wb_take_valid;
  wire [                   WB_IDX_BITS-1:0] l1_mshr_wb_take_index;
  wire [                 SNOOP_ID_BITS-1:0] l1_mshr_wb_take_id;
  wire                                      l1_mshr_walk_claim;
  wire                                      mshr_l1_walk_spare_valid;
  wire [                   WB_IDX_BITS-1:0] mshr_l1_walk_spare_index;
  wire                                      l1_mshr_walk_take;
  wire                                      l1_mshr_walk_res_valid;
  wire [                   WB_IDX_BITS-1:0] l1_mshr_walk_res_index;
  wire                                      l1_mshr_walk_res_victim;
  wire [                     LINE_BITS-1:0] l1_mshr_walk_res_line;

  // read data leaving the pipeline
  wire                                      l1_rdata_valid;
  wire [                               1:0] l1_rdata_dest;
  wire [                               7:0] l1_rdata_tag;
  wire [           `HSB_LINE_DATA_BITS-1:0] l1_rdata;

  // notices, completion acknowledgements, outbound queue level
  wire                                      l1_notice_valid;
  wire [                     LINE_BITS-1:0] l1_notice_line;
  wire                                      mshr_snp_ack_valid;
  wire [                   TXN_ID_BITS-1:0] mshr_snp_ack_id;
  wire                                      snp_mshr_ack_ready;
  wire                                      mshr_snp_obq_high;
  wire                                      mshr_snp_beat;
  wire                                      mshr_snp_wdat_stall;
  wire                                      mshr_snp_wb_busy;
  wire                                      snp_mshr_wb_hold;
  wire                                      snp_park_empty;

  // events and errors
  wire [                             W-1:0] sq_ev_commit;
  wire [                             W-1:0] sb_ev_merge;
  wire [                               2:0] l1_ev_write;
  wire                                      l1_ev_lock;
  wire                                      grp_ev_group;
  wire                                      snp_ev_park;
  wire                                      snp_ev_nack;
  wire                                      mshr_err;
  wire                                      snp_err;

  // valid and ready outputs of the block, held low during reset here only
  wire                                      sq_alloc_ready;
  wire [                             P-1:0] fwd_load_ready;
  wire                                      mshr_rsp_ready;
  wire                                      mshr_rdat_ready;
  wire                                      snp_snoop_ready;
  wire [                             P-1:0] fwd_load_resp_valid;
  wire                                      mshr_mret_valid;
  wire                                      snp_notice_valid;
  wire                                      grp_fence_done;
  wire                                      grp_amo_resp_valid;
  wire                                      mshr_req_valid;
  wire                                      snp_srsp_valid;
  wire                                      mshr_wdat_valid;

  assign s_alloc_ready = sq_alloc_ready & ~rst;
  assign s_load_ready = fwd_load_ready & {P{~rst}};
  assign m_rsp_ready = mshr_rsp_ready & ~rst;
  assign m_rdat_ready = mshr_rdat_ready & ~rst;
  assign m_snp_ready = snp_snoop_ready & ~rst;
  assign s_load_resp_valid = fwd_load_resp_valid & {P{~rst}};
  assign s_mret_valid = mshr_mret_valid & ~rst;
  assign s_notice_valid = snp_notice_valid & ~rst;
  assign s_fence_done = grp_fence_done & ~rst;
  assign s_amo_resp_valid = grp_amo_resp_valid & ~rst;
  assign m_req_valid = mshr_req_valid & ~rst;
  assign m_srsp_valid = snp_srsp_valid & ~rst;
  assign m_wdat_valid = mshr_wdat_valid & ~rst;

  hsb_cfg #(
      .SB_ENTRIES  (SB_ENTRIES),
      .SQ_ENTRIES  (SQ_ENTRIES),
      .LOAD_PORTS  (LOAD_PORTS),
      .COMMIT_WIDTH(COMMIT_WIDTH),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .MSHRS       (MSHRS),
      .GROUP_LINES (GROUP_LINES),
      .EPOCH_BITS  (EPOCH_BITS)
  ) u_cfg (
      .clk            (clk),
      .rst            (rst),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_pready   (s_apb_pready),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pslverr  (s_apb_pslverr),
      .cfg_mode       (cfg_mode),
      .cfg_narrow     (cfg_narrow),
      .cfg_drain_timer(cfg_drain_timer),
      .cfg_watermark  (cfg_watermark),
      .cfg_way_enable (cfg_way_enable),
      .cfg_fill_enable(cfg_fill_enable),
      .cfg_rank_bits  (cfg_rank_bits),
      .cfg_epoch      (cfg_epoch),
      .cfg_seal_req   (cfg_seal_req),
      .cfg_lock_hold  (cfg_lock_hold),
      .cfg_walk_valid (cfg_walk_valid),
      .cfg_walk_way   (cfg_walk_way),
      .cfg_old_epoch  (cfg_old_epoch),
      .sb_old_epoch   (sb_old_epoch),
      .l1_walk_walked (l1_walk_walked),
      .l1_walk_done   (l1_walk_done),
      .sq_ev_commit   (sq_ev_commit),
      .sb_ev_merge    (sb_ev_merge),
      .l1_ev_write    (l1_ev_write),
      .l1_ev_lock     (l1_ev_lock),
      .grp_ev_group   (grp_ev_group),
      .snp_ev_park    (snp_ev_park),
      .snp_ev_nack    (snp_ev_nack),
      .mshr_err       (mshr_err),
      .snp_err        (snp_err)
  );

  hsb_sq #(
      .SQ_ENTRIES  (SQ_ENTRIES),
      .COMMIT_WIDTH(COMMIT_WIDTH),
      .LOAD_PORTS  (LOAD_PORTS)
  ) u_sq (
      .clk                (clk),
      .rst                (rst),
      .s_alloc_valid      (s_alloc_valid),
      .s_alloc_kind       (s_alloc_kind),
      .s_alloc_amo_op     (s_alloc_amo_op),
      .s_alloc_ready      (sq_alloc_ready),
      .s_alloc_index      (s_alloc_index),
      .s_sta_valid        (s_sta_valid),
      .s_sta_index        (s_sta_index),
      .s_sta_addr         (s_sta_addr),
      .s_sta_size         (s_sta_size),
      .s_std_valid        (s_std_valid),
      .s_std_index        (s_std_index),
      .s_std_data         (s_std_data),
      .s_commit_valid     (s_commit_valid),
      .s_flush_valid      (s_flush_valid),
      .s_flush_index      (s_flush_index),
      .sq_sb_valid        (sq_sb_valid),
      .sq_sb_kind         (sq_sb_kind),
      .sq_sb_amo_op       (sq_sb_amo_op),
      .sq_sb_addr         (sq_sb_addr),
      .sq_sb_size         (sq_sb_size),
      .sq_sb_data         (sq_sb_data),
      .sb_sq_ready        (sb_sq_ready),
      .fwd_sq_valid       (fwd_sq_valid),
      .fwd_sq_addr        (fwd_sq_addr),
      .fwd_sq_size        (fwd_sq_size),
      .fwd_sq_bound       (fwd_sq_bound),
      .sq_fwd_mask        (sq_fwd_mask),
      .sq_fwd_data        (sq_fwd_data),
      .sq_fwd_data_pending(sq_fwd_data_pending),
      .sq_fwd_addr_unknown(sq_fwd_addr_unknown),
      .sq_fwd_amo_older   (sq_fwd_amo_older),
      .sq_ev_commit       (sq_ev_commit)
  );

  hsb_sb #(
      .SB_ENTRIES  (SB_ENTRIES),
      .COMMIT_WIDTH(COMMIT_WIDTH),
      .LOAD_PORTS  (LOAD_PORTS),
      .GROUP_LINES (GROUP_LINES),
      .EPOCH_BITS  (EPOCH_BITS),
      .BULK_PORTS  (BULK_PORTS)
  ) u_sb (
      .clk               (clk),
      .rst               (rst),
      .cfg_mode          (cfg_mode),
      .cfg_narrow        (cfg_narrow),
      .cfg_drain_timer   (cfg_drain_timer),
      .cfg_watermark     (cfg_watermark),
      .cfg_rank_bits     (cfg_rank_bits),
      .cfg_epoch         (cfg_epoch),
      .cfg_seal_req      (cfg_seal_req),
      .sq_sb_valid       (sq_sb_valid),
      .sq_sb_kind        (sq_sb_kind),
      .sq_sb_amo_op      (sq_sb_amo_op),
      .sq_sb_addr        (sq_sb_addr),
      .sq_sb_size        (sq_sb_size),
      .sq_sb_data        (sq_sb_data),
      .sb_sq_ready       (sb_sq_ready),
      .fwd_sb_valid      (fwd_sb_valid),
      .fwd_sb_addr       (fwd_sb_addr),
      .fwd_sb_size       (fwd_sb_size),
      .sb_fwd_mask       (sb_fwd_mask),
      .sb_fwd_data       (sb_fwd_data),
      .sb_fwd_amo_pending(sb_fwd_amo_pending),
      .fwd_sb_seal       (fwd_sb_seal),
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
      .sb_entry_full     (sb_entry_full),
      .grp_sb_merge_valid(grp_sb_merge_valid),
      .grp_sb_merge_index(grp_sb_merge_index),
      .grp_sb_merge_data (grp_sb_merge_data),
      .grp_sb_read_index (grp_sb_read_index),
      .sb_grp_read_data  (sb_grp_read_data),
      .grp_sb_done       (grp_sb_done),
      .sb_old_epoch      (sb_old_epoch),
      .sb_ev_merge       (sb_ev_merge)
  );

  hsb_grp #(
      .SB_ENTRIES (SB_ENTRIES),
      .L1_SETS    (L1_SETS),
      .L1_WAYS    (L1_WAYS),
      .GROUP_LINES(GROUP_LINES),
      .EPOCH_BITS (EPOCH_BITS),
      .BULK_PORTS (BULK_PORTS)
  ) u_grp (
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
      .sb_grp_amo_op         (sb_grp_amo_op),
      .sb_grp_amo_offset     (sb_grp_amo_offset),
      .sb_grp_amo_size       (sb_grp_amo_size),
      .sb_grp_amo_operand    (sb_grp_amo_operand),
      .sb_entry_line         (sb_entry_line),
      .sb_entry_full         (sb_entry_full),
      .grp_sb_merge_valid    (grp_sb_merge_valid),
      .grp_sb_merge_index    (grp_sb_merge_index),
      .grp_sb_merge_data     (grp_sb_merge_data),
      .grp_sb_read_index     (grp_sb_read_index),
      .sb_grp_read_data      (sb_grp_read_data),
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
      .l1_grp_res_pass       (l1_grp_res_pass),
      .l1_rdata_valid        (l1_rdata_valid),
      .l1_rdata_dest         (l1_rdata_dest),
      .l1_rdata_tag          (l1_rdata_tag),
      .l1_rdata              (l1_rdata),
      .grp_l1_head_valid     (grp_l1_head_valid),
      .grp_l1_head_line      (grp_l1_head_line),
      .grp_l1_next_valid     (grp_l1_next_valid),
      .grp_l1_next_line      (grp_l1_next_line),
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
      .s_fence_done          (grp_fence_done),
      .s_amo_resp_valid      (grp_amo_resp_valid),
      .s_amo_resp_data       (s_amo_resp_data),
      .grp_amo_busy          (grp_amo_busy),
      .grp_ev_group          (grp_ev_group)
  );

  hsb_fwd #(
      .SQ_ENTRIES  (SQ_ENTRIES),
      .LOAD_PORTS  (LOAD_PORTS),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .LOAD_ID_BITS(LOAD_ID_BITS)
  ) u_fwd (
      .clk                (clk),
      .rst                (rst),
      .s_load_valid       (s_load_valid),
      .s_load_ready       (fwd_load_ready),
      .s_load_id          (s_load_id),
      .s_load_addr        (s_load_addr),
      .s_load_size        (s_load_size),
      .s_load_sq_bound    (s_load_sq_bound),
      .s_load_resp_valid  (fwd_load_resp_valid),
      .s_load_resp_id     (s_load_resp_id),
      .s_load_resp_reason (s_load_resp_reason),
      .s_load_resp_data   (s_load_resp_data),
      .fwd_sq_valid       (fwd_sq_valid),
      .fwd_sq_addr        (fwd_sq_addr),
      .fwd_sq_size        (fwd_sq_size),
      .fwd_sq_bound       (fwd_sq_bound),
      .sq_fwd_mask        (sq_fwd_mask),
      .sq_fwd_data        (sq_fwd_data),
      .sq_fwd_data_pending(sq_fwd_data_pending),
      .sq_fwd_addr_unknown(sq_fwd_addr_unknown),
      .sq_fwd_amo_older   (sq_fwd_amo_older),
      .fwd_sb_valid       (fwd_sb_valid),
      .fwd_sb_addr        (fwd_sb_addr),
      .fwd_sb_size        (fwd_sb_size),
      .sb_fwd_mask        (sb_fwd_mask),
      .sb_fwd_data        (sb_fwd_data),
      .sb_fwd_amo_pending (sb_fwd_amo_pending),
      .fwd_sb_seal        (fwd_sb_seal),
      .grp_amo_busy       (grp_amo_busy),
      .fwd_l1_tag_valid   (fwd_l1_tag_valid),
      .fwd_l1_tag_line    (fwd_l1_tag_line),
      .l1_fwd_tag_grant   (l1_fwd_tag_grant),
      .l1_fwd_hit         (l1_fwd_hit),
      .l1_fwd_way         (l1_fwd_way),
      .fwd_l1_data_valid  (fwd_l1_data_valid),
      .fwd_l1_data_set    (fwd_l1_data_set),
      .fwd_l1_data_way    (fwd_l1_data_way),
      .fwd_l1_data_half   (fwd_l1_data_half),
      .l1_fwd_data_grant  (l1_fwd_data_grant),
      .l1_fwd_data        (l1_fwd_data),
      .fwd_mshr_valid     (fwd_mshr_valid),
      .fwd_mshr_line      (fwd_mshr_line),
      .fwd_mshr_id        (fwd_mshr_id),
      .fwd_mshr_offset    (fwd_mshr_offset),
      .fwd_mshr_size      (fwd_mshr_size),
      .mshr_fwd_accept    (mshr_fwd_accept),
      .l1_notice_valid    (l1_notice_valid),
      .l1_notice_line     (l1_notice_line)
  );

  hsb_l1 #(
      .LOAD_PORTS   (LOAD_PORTS),
      .L1_SETS      (L1_SETS),
      .L1_WAYS      (L1_WAYS),
      .MSHRS        (MSHRS),
      .GROUP_LINES  (GROUP_LINES),
      .WB_BUFFERS   (WB_BUFFERS),
      .SNOOP_ID_BITS(SNOOP_ID_BITS),
      .BULK_PORTS   (BULK_PORTS)
  ) u_l1 (
      .clk                          (clk),
      .rst                          (rst),
      .cfg_way_enable               (cfg_way_enable),
      .cfg_fill_enable              (cfg_fill_enable),
      .cfg_walk_valid               (cfg_walk_valid),
      .cfg_walk_way                 (cfg_walk_way),
      .cfg_old_epoch                (cfg_old_epoch),
      .l1_walk_walked               (l1_walk_walked),
      .l1_walk_done                 (l1_walk_done),
      .fwd_l1_tag_valid             (fwd_l1_tag_valid),
      .fwd_l1_tag_line              (fwd_l1_tag_line),
      .l1_fwd_tag_grant             (l1_fwd_tag_grant),
      .l1_fwd_hit                   (l1_fwd_hit),
      .l1_fwd_way                   (l1_fwd_way),
      .fwd_l1_data_valid            (fwd_l1_data_valid),
      .fwd_l1_data_set              (fwd_l1_data_set),
      .fwd_l1_data_way              (fwd_l1_data_way),
      .fwd_l1_data_half             (fwd_l1_data_half),
      .l1_fwd_data_grant            (l1_fwd_data_grant),
      .l1_fwd_data                  (l1_fwd_data),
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
      .l1_mshr_walk_claim           (l1_mshr_walk_claim),
      .mshr_l1_walk_spare_valid     (mshr_l1_walk_spare_valid),
      .mshr_l1_walk_spare_index     (mshr_l1_walk_spare_index),
      .l1_mshr_walk_take            (l1_mshr_walk_take),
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
      .grp_l1_head_valid            (grp_l1_head_valid),
      .grp_l1_head_line             (grp_l1_head_line),
      .grp_l1_next_valid            (grp_l1_next_valid),
      .grp_l1_next_line             (grp_l1_next_line),
      .grp_l1_bw_valid              (grp_l1_bw_valid),
      .grp_l1_bw_set                (grp_l1_bw_set),
      .grp_l1_bw_way                (grp_l1_bw_way),
      .grp_l1_bw_data               (grp_l1_bw_data),
      .l1_grp_bw_grant              (l1_grp_bw_grant),
      .grp_l1_unlock                (grp_l1_unlock),
      .l1_rdata_valid               (l1_rdata_valid),
      .l1_rdata_dest                (l1_rdata_dest),
      .l1_rdata_tag                 (l1_rdata_tag),
      .l1_rdata                     (l1_rdata),
      .l1_notice_valid              (l1_notice_valid),
      .l1_notice_line               (l1_notice_line),
      .l1_ev_write                  (l1_ev_write),
      .l1_ev_lock                   (l1_ev_lock)
  );

  hsb_mshr #(
      .LOAD_PORTS   (LOAD_PORTS),
      .L1_WAYS      (L1_WAYS),
      .MSHRS        (MSHRS),
      .GROUP_LINES  (GROUP_LINES),
      .WB_BUFFERS   (WB_BUFFERS),
      .LOAD_ID_BITS (LOAD_ID_BITS),
      .SNOOP_ID_BITS(SNOOP_ID_BITS),
      .TXN_ID_BITS  (TXN_ID_BITS)
  ) u_mshr (
      .clk                          (clk),
      .rst                          (rst),
      .fwd_mshr_valid               (fwd_mshr_valid),
      .fwd_mshr_line                (fwd_mshr_line),
      .fwd_mshr_id                  (fwd_mshr_id),
      .fwd_mshr_offset              (fwd_mshr_offset),
      .fwd_mshr_size                (fwd_mshr_size),
      .mshr_fwd_accept              (mshr_fwd_accept),
      .s_mret_valid                 (mshr_mret_valid),
      .s_mret_id                    (s_mret_id),
      .s_mret_reason                (s_mret_reason),
      .s_mret_data                  (s_mret_data),
      .grp_mshr_pf_valid            (grp_mshr_pf_valid),
      .grp_mshr_pf_line             (grp_mshr_pf_line),
      .mshr_grp_pf_ready            (mshr_grp_pf_ready),
      .mshr_grp_pf_fill_valid       (mshr_grp_pf_fill_valid),
      .mshr_grp_pf_fill_line        (mshr_grp_pf_fill_line),
      .mshr_grp_pf_nack_valid       (mshr_grp_pf_nack_valid),
      .mshr_grp_pf_nack_line        (mshr_grp_pf_nack_line),
      .grp_mshr_ord_valid           (grp_mshr_ord_valid),
      .grp_mshr_ord_line            (grp_mshr_ord_line),
      .grp_mshr_ord_upgrade         (grp_mshr_ord_upgrade),
      .grp_mshr_ord_way             (grp_mshr_ord_way),
      .grp_mshr_ord_slot            (grp_mshr_ord_slot),
      .mshr_grp_ord_ready           (mshr_grp_ord_ready),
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
      .l1_mshr_walk_claim           (l1_mshr_walk_claim),
      .mshr_l1_walk_spare_valid     (mshr_l1_walk_spare_valid),
      .mshr_l1_walk_spare_index     (mshr_l1_walk_spare_index),
      .l1_mshr_walk_take            (l1_mshr_walk_take),
      .l1_mshr_walk_res_valid       (l1_mshr_walk_res_valid),
      .l1_mshr_walk_res_index       (l1_mshr_walk_res_index),
      .l1_mshr_walk_res_victim      (l1_mshr_walk_res_victim),
      .l1_mshr_walk_res_line        (l1_mshr_walk_res_line),
      .l1_rdata_valid               (l1_rdata_valid),
      .l1_rdata_dest                (l1_rdata_dest),
      .l1_rdata_tag                 (l1_rdata_tag),
      .l1_rdata                     (l1_rdata),
      .mshr_snp_ack_valid           (mshr_snp_ack_valid),
      .mshr_snp_ack_id              (mshr_snp_ack_id),
      .snp_mshr_ack_ready           (snp_mshr_ack_ready),
      .mshr_snp_obq_high            (mshr_snp_obq_high),
      .mshr_snp_beat                (mshr_snp_beat),
      .mshr_snp_wdat_stall          (mshr_snp_wdat_stall),
      .mshr_snp_wb_busy             (mshr_snp_wb_busy),
      .snp_mshr_wb_hold             (snp_mshr_wb_hold),
      .m_req_valid                  (mshr_req_valid),
      .m_req_ready                  (m_req_ready),
      .m_req_opcode                 (m_req_opcode),
      .m_req_id                     (m_req_id),
      .m_req_line                   (m_req_line),
      .m_rsp_valid                  (m_rsp_valid),
      .m_rsp_ready                  (mshr_rsp_ready),
      .m_rsp_opcode                 (m_rsp_opcode),
      .m_rsp_id                     (m_rsp_id),
      .m_rdat_valid                 (m_rdat_valid),
      .m_rdat_ready                 (mshr_rdat_ready),
      .m_rdat_id                    (m_rdat_id),
      .m_rdat_state                 (m_rdat_state),
      .m_rdat_last                  (m_rdat_last),
      .m_rdat_data                  (m_rdat_data),
      .m_wdat_valid                 (mshr_wdat_valid),
      .m_wdat_ready                 (m_wdat_ready),
      .m_wdat_kind                  (m_wdat_kind),
      .m_wdat_id                    (m_wdat_id),
      .m_wdat_cancel                (m_wdat_cancel),
      .m_wdat_last                  (m_wdat_last),
      .m_wdat_data                  (m_wdat_data),
      .mshr_err                     (mshr_err)
  );

  hsb_snp #(
      .GROUP_LINES  (GROUP_LINES),
      .SNOOP_ID_BITS(SNOOP_ID_BITS),
      .TXN_ID_BITS  (TXN_ID_BITS)
  ) u_snp (
      .clk                (clk),
      .rst                (rst),
      .m_snp_valid        (m_snp_valid),
      .m_snp_ready        (snp_snoop_ready),
      .m_snp_opcode       (m_snp_opcode),
      .m_snp_id           (m_snp_id),
      .m_snp_line         (m_snp_line),
      .m_srsp_valid       (snp_srsp_valid),
      .m_srsp_ready       (m_srsp_ready),
      .m_srsp_opcode      (m_srsp_opcode),
      .m_srsp_id          (m_srsp_id),
      .m_srsp_state       (m_srsp_state),
      .snp_l1_valid       (snp_l1_valid),
      .snp_l1_replay      (snp_l1_replay),
      .snp_l1_opcode      (snp_l1_opcode),
      .snp_l1_line        (snp_l1_line),
      .snp_l1_id          (snp_l1_id),
      .snp_l1_slot        (snp_l1_slot),
      .l1_snp_ready       (l1_snp_ready),
      .l1_snp_res_valid   (l1_snp_res_valid),
      .l1_snp_res_action  (l1_snp_res_action),
      .l1_snp_res_state   (l1_snp_res_state),
      .l1_snp_res_replay  (l1_snp_res_replay),
      .l1_snp_res_id      (l1_snp_res_id),
      .l1_snp_res_opcode  (l1_snp_res_opcode),
      .l1_snp_res_line    (l1_snp_res_line),
      .l1_snp_res_slot    (l1_snp_res_slot),
      .grp_l1_unlock      (grp_l1_unlock),
      .snp_park_empty     (snp_park_empty),
      .mshr_snp_ack_valid (mshr_snp_ack_valid),
      .mshr_snp_ack_id    (mshr_snp_ack_id),
      .snp_mshr_ack_ready (snp_mshr_ack_ready),
      .mshr_snp_obq_high  (mshr_snp_obq_high),
      .mshr_snp_beat      (mshr_snp_beat),
      .mshr_snp_wdat_stall(mshr_snp_wdat_stall),
      .mshr_snp_wb_busy   (mshr_snp_wb_busy),
      .snp_mshr_wb_hold   (snp_mshr_wb_hold),
      .l1_notice_valid    (l1_notice_valid),
      .l1_notice_line     (l1_notice_line),
      .s_notice_valid     (snp_notice_valid),
      .s_notice_line      (s_notice_line),
      .snp_ev_park        (snp_ev_park),
      .snp_ev_nack        (snp_ev_nack),
      .snp_err            (snp_err)
  );

endmodule
