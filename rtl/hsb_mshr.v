`include "hsb_defs.vh"

module hsb_mshr #(
    parameter LOAD_PORTS    = 2,
    parameter L1_WAYS       = 8,
    parameter MSHRS         = 16,
    parameter GROUP_LINES   = 16,
    parameter WB_BUFFERS    = 8,
    parameter LOAD_ID_BITS  = 8,
    parameter SNOOP_ID_BITS = 8,
    parameter TXN_ID_BITS   = 6,
    parameter OBQ_LINES     = 6
) (
    input wire clk,
    input wire rst,

    // load misses
    input  wire [                    LOAD_PORTS-1:0] fwd_mshr_valid,
    input  wire [`HSB_LINE_ADDR_BITS*LOAD_PORTS-1:0] fwd_mshr_line,
    input  wire [       LOAD_ID_BITS*LOAD_PORTS-1:0] fwd_mshr_id,
    input  wire [                  6*LOAD_PORTS-1:0] fwd_mshr_offset,
    input  wire [                  2*LOAD_PORTS-1:0] fwd_mshr_size,
    output wire [                    LOAD_PORTS-1:0] mshr_fwd_accept,

    // miss returns
    output wire                    s_mret_valid,
    output wire [LOAD_ID_BITS-1:0] s_mret_id,
    output wire [             2:0] s_mret_reason,
    output wire [            63:0] s_mret_data,

    // ownership requests
    input  wire                           grp_mshr_pf_valid,
    input  wire [`HSB_LINE_ADDR_BITS-1:0] grp_mshr_pf_line,
    output wire                           mshr_grp_pf_ready,
    output wire                           mshr_grp_pf_fill_valid,
    output wire [`HSB_LINE_ADDR_BITS-1:0] mshr_grp_pf_fill_line,
    output wire                           mshr_grp_pf_nack_valid,
    output wire [`HSB_LINE_ADDR_BITS-1:0] mshr_grp_pf_nack_line,
    input  wire                           grp_mshr_ord_valid,
    input  wire [`HSB_LINE_ADDR_BITS-1:0] grp_mshr_ord_line,
    input  wire                           grp_mshr_ord_upgrade,
    input  wire [    $clog2(L1_WAYS)-1:0] grp_mshr_ord_way,
    input  wire [$clog2(GROUP_LINES)-1:0] grp_mshr_ord_slot,
    output wire                           mshr_grp_ord_ready,

    // fills
    output wire                           mshr_l1_fill_valid,
    output wire [      $clog2(MSHRS)-1:0] mshr_l1_fill_id,
    output wire [`HSB_LINE_ADDR_BITS-1:0] mshr_l1_fill_line,
    output wire                           mshr_l1_fill_state,
    output wire                           mshr_l1_fill_lock,
    output wire                           mshr_l1_fill_dataless,
    output wire                           mshr_l1_fill_pinned,
    output wire                           mshr_l1_fill_prefetch,
    output wire [    $clog2(L1_WAYS)-1:0] mshr_l1_fill_way,
    output wire [$clog2(GROUP_LINES)-1:0] mshr_l1_fill_slot,
    output wire                           mshr_l1_fill_wb_valid,
    output wire [ $clog2(WB_BUFFERS)-1:0] mshr_l1_fill_wb_index,
    output wire [`HSB_LINE_DATA_BITS-1:0] mshr_l1_fill_data,
    input  wire                           l1_mshr_fill_ready,
    input  wire                           l1_mshr_fill_done_valid,
    input  wire [      $clog2(MSHRS)-1:0] l1_mshr_fill_done_id,
    input  wire                           l1_mshr_fill_done_alloc,
    input  wire                           l1_mshr_fill_done_victim,
    input  wire [`HSB_LINE_ADDR_BITS-1:0] l1_mshr_fill_done_victim_line,

    // write-back buffers seen by the pipeline
    output wire [                    WB_BUFFERS-1:0] mshr_wb_valid,
    output wire [WB_BUFFERS*`HSB_LINE_ADDR_BITS-1:0] mshr_wb_line,
    input  wire                                      l1_mshr_wb_take_valid,
    input  wire [            $clog2(WB_BUFFERS)-1:0] l1_mshr_wb_take_index,
    input  wire [                 SNOOP_ID_BITS-1:0] l1_mshr_wb_take_id,

    // walk write-back buffers
    input  wire                           l1_mshr_walk_claim,
    output wire                           mshr_l1_walk_spare_valid,
    output wire [ $clog2(WB_BUFFERS)-1:0] mshr_l1_walk_spare_index,
    input  wire                           l1_mshr_walk_take,
    input  wire                           l1_mshr_walk_res_valid,
    input  wire [ $clog2(WB_BUFFERS)-1:0] l1_mshr_walk_res_index,
    input  wire                           l1_mshr_walk_res_victim,
    input  wire [`HSB_LINE_ADDR_BITS-1:0] l1_mshr_walk_res_line,

    // read data from the pipeline
    input wire                           l1_rdata_valid,
    input wire [                    1:0] l1_rdata_dest,
    input wire [                    7:0] l1_rdata_tag,
    input wire [`HSB_LINE_DATA_BITS-1:0] l1_rdata,

    // completion acknowledgements, outbound queue level
    output wire                   mshr_snp_ack_valid,
    output wire [TXN_ID_BITS-1:0] mshr_snp_ack_id,
    input  wire                   snp_mshr_ack_ready,
    output wire                   mshr_snp_obq_high,
    output wire                   mshr_snp_beat,
    output wire                   mshr_snp_wdat_stall,
    output wire                   mshr_snp_wb_busy,
    input  wire                   snp_mshr_wb_hold,

    // l2 requests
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

    // l2 outbound data
    output wire                      m_wdat_valid,
    input  wire                      m_wdat_ready,
    output wire                      m_wdat_kind,
    output wire [ SNOOP_ID_BITS-1:0] m_wdat_id,
    output wire                      m_wdat_cancel,
    output wire                      m_wdat_last,
    output wire [`HSB_BEAT_BITS-1:0] m_wdat_data,

    output wire mshr_err
);

  localparam LINE_BITS = `HSB_LINE_ADDR_BITS;
  localparam WAY_BITS = $clog2(L1_WAYS);
  localparam SLOT_BITS = $clog2(GROUP_LINES);
  localparam MSHR_ID_BITS = $clog2(MSHRS);
  localparam WB_IDX_BITS = $clog2(WB_BUFFERS);
  localparam WAITERS = 4;
  localparam WAITER_BITS = 2;
  localparam KIND_BITS = 3;
  localparam CANDIDATES = MSHRS + WB_BUFFERS;
  localparam CANDIDATE_BITS = $clog2(CANDIDATES);
  localparam OBQ_THRESHOLD = 8;
  localparam [MSHR_ID_BITS-1:0] ORDERED = {MSHR_ID_BITS{1'b1}};
  localparam [WB_IDX_BITS-1:0] WB_RESERVED = {WB_IDX_BITS{1'b1}};
  localparam [TXN_ID_BITS-1:0] TXN_MSHRS = MSHRS[TXN_ID_BITS-1:0];
  localparam TXN_COUNT = MSHRS + WB_BUFFERS;
  localparam [TXN_ID_BITS-1:0] TXN_END = TXN_COUNT[TXN_ID_BITS-1:0];

  // mshr entries
  wire [                   MSHRS*3-1:0] entry_kind;
  wire [           MSHRS*LINE_BITS-1:0] entry_line;
  wire [                     MSHRS-1:0] entry_beat;
  wire [                     MSHRS-1:0] entry_grant_e;
  wire [                     MSHRS-1:0] entry_dataless;
  wire [         MSHRS*WB_IDX_BITS-1:0] entry_wb_index;
  wire [                     MSHRS-1:0] entry_wb_held;
  wire [             MSHRS*WAITERS-1:0] entry_waiters;
  wire [MSHRS*WAITERS*LOAD_ID_BITS-1:0] entry_waiter_id;
  wire [           MSHRS*WAITERS*6-1:0] entry_waiter_offset;
  wire [           MSHRS*WAITERS*2-1:0] entry_waiter_size;
  wire [ MSHRS*`HSB_LINE_DATA_BITS-1:0] entry_data;
  reg  [                  WAY_BITS-1:0] ord_way_reg;
  reg  [                 SLOT_BITS-1:0] ord_slot_reg;

  // decoded entry state
  wire [                     MSHRS-1:0] entry_free;
  wire [                     MSHRS-1:0] entry_active;
  wire [                     MSHRS-1:0] entry_open;
  wire [                     MSHRS-1:0] entry_joinable;
  wire [                     MSHRS-1:0] entry_return;
  wire [                     MSHRS-1:0] entry_data_ok;
  wire [                     MSHRS-1:0] entry_fill;
  wire [                     MSHRS-1:0] entry_grant;
  wire [                     MSHRS-1:0] entry_ack;
  wire [                     MSHRS-1:0] entry_send;

  // write-back buffers
  wire [                WB_BUFFERS-1:0] wb_free;
  wire [                WB_BUFFERS-1:0] wb_active;
  wire [                WB_BUFFERS-1:0] wb_request;
  wire [                WB_BUFFERS-1:0] wb_wait_go;
  wire [      WB_BUFFERS*LINE_BITS-1:0] wb_line;
  wire [                WB_BUFFERS-1:0] wb_taken;

  // load ports padded to two lanes
  wire [                           1:0] port_valid;
  wire [                          83:0] port_line;
  wire [            2*LOAD_ID_BITS-1:0] port_id;
  wire [                          11:0] port_offset;
  wire [                           3:0] port_size;
  wire [                 LINE_BITS-1:0] line0;
  wire [                 LINE_BITS-1:0] line1;

  generate
    if (LOAD_PORTS > 1) begin : g_two_ports
      assign port_valid  = fwd_mshr_valid[1:0] & {2{!rst}};
      assign port_line   = fwd_mshr_line[83:0];
      assign port_id     = fwd_mshr_id[2*LOAD_ID_BITS-1:0];
      assign port_offset = fwd_mshr_offset[11:0];
      assign port_size   = fwd_mshr_size[3:0];
    end else begin : g_one_port
      assign port_valid  = {1'b0, fwd_mshr_valid[0] && !rst};
      assign port_line   = {{LINE_BITS{1'b0}}, fwd_mshr_line};
      assign port_id     = {{LOAD_ID_BITS{1'b0}}, fwd_mshr_id};
      assign port_offset = {6'd0, fwd_mshr_offset};
      assign port_size   = {2'd0, fwd_mshr_size};
    end
  endgenerate

  assign line0 = port_line[LINE_BITS-1:0];
  assign line1 = port_line[2*LINE_BITS-1:LINE_BITS];

  // victim of a fill or a walk step reported this cycle, not yet in its buffer
  wire                   fill_victim_now;
  wire                   walk_victim_now;
  wire                   victim_now;
  wire [WB_IDX_BITS-1:0] victim_wb;
  wire [WB_IDX_BITS-1:0] victim_index;
  wire [  LINE_BITS-1:0] victim_line;
  wire [ WB_BUFFERS-1:0] victim_onehot;
  assign fill_victim_now = l1_mshr_fill_done_valid && l1_mshr_fill_done_alloc
      && l1_mshr_fill_done_victim;
  assign walk_victim_now = l1_mshr_walk_res_valid && l1_mshr_walk_res_victim;
  assign victim_now = fill_victim_now || walk_victim_now;
  assign victim_wb = entry_wb_index[l1_mshr_fill_done_id*WB_IDX_BITS+:WB_IDX_BITS];
  assign victim_index = walk_victim_now ? l1_mshr_walk_res_index : victim_wb;
  assign victim_line = walk_victim_now ? l1_mshr_walk_res_line : l1_mshr_fill_done_victim_line;
  assign victim_onehot = {{(WB_BUFFERS - 1) {1'b0}}, victim_now} << victim_index;


  // load miss allocation and joins
  wire [  WB_BUFFERS-1:0] port0_wb_dep;
  wire [  WB_BUFFERS-1:0] port1_wb_dep;
  wire                    join0;
  wire [MSHR_ID_BITS-1:0] join0_index;
  wire [ WAITER_BITS-1:0] join0_slot;
  wire                    new0;
  wire [MSHR_ID_BITS-1:0] new0_index;
  wire                    share;
  wire                    join1;
  wire [MSHR_ID_BITS-1:0] join1_index;
  wire [ WAITER_BITS-1:0] join1_slot;
  wire                    new1;
  wire [MSHR_ID_BITS-1:0] new1_index;
  wire                    pf_ready;
  wire                    pf_alloc;
  wire [MSHR_ID_BITS-1:0] pf_index;
  wire                    ord_ready;
  wire                    ord_alloc;

  hsb_mshr_alloc #(
      .MSHRS     (MSHRS),
      .WB_BUFFERS(WB_BUFFERS)
  ) u_alloc (
      .rst             (rst),
      .port_valid      (port_valid),
      .line0           (line0),
      .line1           (line1),
      .entry_line      (entry_line),
      .entry_active    (entry_active),
      .entry_free      (entry_free),
      .entry_joinable  (entry_joinable),
      .entry_waiters   (entry_waiters),
      .wb_line         (wb_line),
      .wb_active       (wb_active),
      .wb_reserved_free(wb_free[WB_RESERVED]),
      .victim_valid    (victim_now),
      .victim_line     (victim_line),
      .victim_onehot   (victim_onehot),
      .pf_valid        (grp_mshr_pf_valid),
      .pf_line         (grp_mshr_pf_line),
      .ord_valid       (grp_mshr_ord_valid),
      .ord_line        (grp_mshr_ord_line),
      .port0_wb_dep    (port0_wb_dep),
      .port1_wb_dep    (port1_wb_dep),
      .join0           (join0),
      .join0_index     (join0_index),
      .join0_slot      (join0_slot),
      .new0            (new0),
      .new0_index      (new0_index),
      .share           (share),
      .join1           (join1),
      .join1_index     (join1_index),
      .join1_slot      (join1_slot),
      .new1            (new1),
      .new1_index      (new1_index),
      .pf_ready        (pf_ready),
      .pf_alloc        (pf_alloc),
      .pf_index        (pf_index),
      .ord_ready       (ord_ready)
  );

  generate
    if (LOAD_PORTS > 1) begin : g_two_accept
      assign mshr_fwd_accept = {share || join1 || new1, join0 || new0};
    end else begin : g_one_accept
      assign mshr_fwd_accept = join0 || new0;
    end
  endgenerate

  assign mshr_grp_pf_ready = pf_ready;
  assign ord_alloc = grp_mshr_ord_valid && ord_ready;
  assign mshr_grp_ord_ready = ord_ready;

  always @(posedge clk) begin
    if (ord_alloc) begin
      ord_way_reg  <= grp_mshr_ord_way;
      ord_slot_reg <= grp_mshr_ord_slot;
    end
  end

  // l2 request selection
  // A buffer's index is taken from the low id bits, which holds because MSHRS is a multiple
  // of WB_BUFFERS.
  wire                            req_load;
  wire                            req_pick_valid;
  wire [      CANDIDATE_BITS-1:0] req_pick_index;
  wire [CANDIDATES*LINE_BITS-1:0] req_lines = {wb_line, entry_line};
  wire                            req_pick_wb = req_pick_index >= MSHRS[CANDIDATE_BITS-1:0];
  reg                             req_valid_reg;
  reg  [           KIND_BITS-1:0] req_opcode_reg;
  reg  [         TXN_ID_BITS-1:0] req_id_reg;
  reg  [           LINE_BITS-1:0] req_line_reg;

  assign req_load = !req_valid_reg || m_req_ready;

  hsb_mshr_arb #(
      .COUNT     (CANDIDATES),
      .INDEX_BITS(CANDIDATE_BITS)
  ) u_req_arb (
      .clk        (clk),
      .rst        (rst),
      .request    ({wb_request, entry_send}),
      .advance    (req_load),
      .grant_valid(req_pick_valid),
      .grant_index(req_pick_index)
  );

  always @(posedge clk) begin
    if (rst) begin
      req_valid_reg  <= 1'b0;
      req_opcode_reg <= `HSB_REQ_READ_SHARED;
      req_id_reg     <= {TXN_ID_BITS{1'b0}};
      req_line_reg   <= {LINE_BITS{1'b0}};
    end else if (req_load) begin
      req_valid_reg <= req_pick_valid;
      req_opcode_reg <= req_pick_wb ? `HSB_REQ_WRITE_BACK :
          entry_kind[req_pick_index[MSHR_ID_BITS-1:0]*KIND_BITS+:KIND_BITS];
      req_id_reg <= {{(TXN_ID_BITS - CANDIDATE_BITS) {1'b0}}, req_pick_index};
      req_line_reg <= req_lines[req_pick_index*LINE_BITS+:LINE_BITS];
    end
  end

  // open transactions on the victim line
  reg     [MSHRS-1:0] victim_open;
  integer             open_index;

  always @* begin
    for (open_index = 0; open_index < MSHRS; open_index = open_index + 1) begin
      victim_open[open_index] = (entry_open[open_index] || (req_load && req_pick_valid
          && !req_pick_wb && (req_pick_index == open_index[CANDIDATE_BITS-1:0])))
          && (entry_line[open_index*LINE_BITS+:LINE_BITS] == victim_line);
    end
  end

  assign m_req_valid  = req_valid_reg;
  assign m_req_opcode = req_opcode_reg;
  assign m_req_id     = req_id_reg;
  assign m_req_line   = req_line_reg;

  // responses
  wire rsp_fire = m_rsp_valid && !rst;
  wire rdat_fire = m_rdat_valid && !rst;
  wire rsp_is_mshr = m_rsp_id < TXN_MSHRS;
  wire rsp_is_wb = !rsp_is_mshr && (m_rsp_id < TXN_END);
  wire [MSHR_ID_BITS-1:0] rsp_mshr = m_rsp_id[MSHR_ID_BITS-1:0];
  wire [WB_IDX_BITS-1:0] rsp_wb = m_rsp_id[WB_IDX_BITS-1:0];
  wire [KIND_BITS-1:0] rsp_kind = entry_kind[rsp_mshr*KIND_BITS+:KIND_BITS];
  wire rsp_open = rsp_is_mshr && entry_grant[rsp_mshr] && !entry_beat[rsp_mshr]
      && !(rdat_fire && (m_rdat_id == m_rsp_id));
  wire rsp_grant = rsp_fire && rsp_open && (m_rsp_opcode == `HSB_RSP_GRANT_UPGRADE)
      && (rsp_kind == `HSB_REQ_UPGRADE);
  wire rsp_nack = rsp_fire && rsp_open && (m_rsp_opcode == `HSB_RSP_NACK)
      && (rsp_kind == `HSB_REQ_READ_UNIQUE_PREFETCH);
  wire rsp_go = rsp_fire && rsp_is_wb && (m_rsp_opcode == `HSB_RSP_WB_GO) && wb_wait_go[rsp_wb];

  wire rdat_is_mshr = m_rdat_id < TXN_MSHRS;
  wire [MSHR_ID_BITS-1:0] rdat_mshr = m_rdat_id[MSHR_ID_BITS-1:0];
  wire rdat_hit = rdat_fire && rdat_is_mshr
      && entry_grant[rdat_mshr]
      && (m_rdat_last == entry_beat[rdat_mshr]);
  wire [KIND_BITS-1:0] rdat_kind = entry_kind[rdat_mshr*KIND_BITS+:KIND_BITS];

  // Only a ReadShared may be granted S. Any other grant in S sets the error and is still
  // installed, an ordered one in E and a prefetch in S, so that its MSHR closes.
  wire rdat_state_error = rdat_hit && m_rdat_last && (m_rdat_state != `HSB_GRANT_E)
      && (rdat_kind != `HSB_REQ_READ_SHARED);

  reg err_reg;
  always @(posedge clk) begin
    if (rst) begin
      err_reg <= 1'b0;
    end else begin
      err_reg <= (rsp_fire && !rsp_grant && !rsp_nack && !rsp_go) || (rdat_fire && !rdat_hit)
          || rdat_state_error;
    end
  end

  assign m_rsp_ready  = 1'b1;
  assign m_rdat_ready = 1'b1;
  assign mshr_err     = err_reg;

  // miss returns, one waiter a cycle
  wire [MSHRS*WAITERS-1:0] ret_pick_mask;

  hsb_mshr_ret #(
      .MSHRS       (MSHRS),
      .LOAD_ID_BITS(LOAD_ID_BITS)
  ) u_ret (
      .clk          (clk),
      .rst          (rst),
      .entry_return (entry_return),
      .entry_data_ok(entry_data_ok),
      .waiter_valid (entry_waiters),
      .waiter_id    (entry_waiter_id),
      .waiter_offset(entry_waiter_offset),
      .waiter_size  (entry_waiter_size),
      .line_data    (entry_data),
      .pick_mask    (ret_pick_mask),
      .s_mret_valid (s_mret_valid),
      .s_mret_id    (s_mret_id),
      .s_mret_reason(s_mret_reason),
      .s_mret_data  (s_mret_data)
  );

  // Fill issue. An ordinary fill takes a free write-back buffer of its share if there is one,
  // and goes without one otherwise, in which case it cannot evict a dirty line.
  wire fill_load;
  wire fill_pick_valid;
  wire [MSHR_ID_BITS-1:0] fill_pick_index;
  wire [WB_IDX_BITS-1:0] wb_pick;
  wire wb_any;
  wire fill_pick_ordered = fill_pick_index == ORDERED;
  wire fill_buffer = wb_any;
  wire fill_reserve = fill_load && fill_pick_valid && !fill_pick_ordered && fill_buffer;
  reg fill_valid_reg;
  reg [MSHR_ID_BITS-1:0] fill_id_reg;

  assign fill_load = !fill_valid_reg || l1_mshr_fill_ready;

  hsb_mshr_arb #(
      .COUNT     (MSHRS),
      .INDEX_BITS(MSHR_ID_BITS)
  ) u_fill_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (entry_fill),
      .advance    (fill_load),
      .grant_valid(fill_pick_valid),
      .grant_index(fill_pick_index)
  );

  always @(posedge clk) begin
    if (rst) begin
      fill_valid_reg <= 1'b0;
      fill_id_reg    <= {MSHR_ID_BITS{1'b0}};
    end else if (fill_load) begin
      fill_valid_reg <= fill_pick_valid;
      fill_id_reg    <= fill_pick_index;
    end
  end

  wire fill_ordered = fill_id_reg == ORDERED;
  assign mshr_l1_fill_valid = fill_valid_reg;
  assign mshr_l1_fill_id = fill_id_reg;
  assign mshr_l1_fill_line = entry_line[fill_id_reg*LINE_BITS+:LINE_BITS];
  assign mshr_l1_fill_state = entry_grant_e[fill_id_reg] || fill_ordered;
  assign mshr_l1_fill_lock = fill_ordered;
  assign mshr_l1_fill_dataless = entry_dataless[fill_id_reg];
  assign mshr_l1_fill_pinned = fill_ordered
      && (entry_kind[fill_id_reg*KIND_BITS+:KIND_BITS] == `HSB_REQ_UPGRADE);
  assign mshr_l1_fill_prefetch =
      entry_kind[fill_id_reg*KIND_BITS+:KIND_BITS] == `HSB_REQ_READ_UNIQUE_PREFETCH;
  // way and slot belong to the reserved mshr only, and an ordered request may
  // overwrite them while an ordinary fill waits for the pipeline
  assign mshr_l1_fill_way = fill_ordered ? ord_way_reg : {WAY_BITS{1'b0}};
  assign mshr_l1_fill_slot = fill_ordered ? ord_slot_reg : {SLOT_BITS{1'b0}};
  assign mshr_l1_fill_wb_valid = entry_wb_held[fill_id_reg];
  assign mshr_l1_fill_wb_index = entry_wb_index[fill_id_reg*WB_IDX_BITS+:WB_IDX_BITS];
  assign mshr_l1_fill_data = entry_data[fill_id_reg*`HSB_LINE_DATA_BITS+:`HSB_LINE_DATA_BITS];

  // end of each prefetch, with data at the fill handshake or without it at the nack
  assign mshr_grp_pf_fill_valid = fill_valid_reg && l1_mshr_fill_ready
      && (entry_kind[fill_id_reg*KIND_BITS+:KIND_BITS] == `HSB_REQ_READ_UNIQUE_PREFETCH);
  assign mshr_grp_pf_fill_line = mshr_l1_fill_line;
  assign mshr_grp_pf_nack_valid = rsp_nack;
  assign mshr_grp_pf_nack_line = entry_line[rsp_mshr*LINE_BITS+:LINE_BITS];

  // completion acknowledgements
  reg                     ack_valid_reg;
  reg  [MSHR_ID_BITS-1:0] ack_id_reg;
  wire                    ack_load = !ack_valid_reg || snp_mshr_ack_ready;
  wire                    ack_pick_valid;
  wire [MSHR_ID_BITS-1:0] ack_pick_index;

  hsb_mshr_arb #(
      .COUNT     (MSHRS),
      .INDEX_BITS(MSHR_ID_BITS)
  ) u_ack_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (entry_ack),
      .advance    (ack_load),
      .grant_valid(ack_pick_valid),
      .grant_index(ack_pick_index)
  );

  always @(posedge clk) begin
    if (rst) begin
      ack_valid_reg <= 1'b0;
      ack_id_reg    <= {MSHR_ID_BITS{1'b0}};
    end else if (ack_load) begin
      ack_valid_reg <= ack_pick_valid;
      ack_id_reg    <= ack_pick_index;
    end
  end

  assign mshr_snp_ack_valid = ack_valid_reg;
  assign mshr_snp_ack_id = {{(TXN_ID_BITS - MSHR_ID_BITS) {1'b0}}, ack_id_reg};

  // mshr entries
  hsb_mshr_entries #(
      .MSHRS       (MSHRS),
      .WB_BUFFERS  (WB_BUFFERS),
      .LOAD_ID_BITS(LOAD_ID_BITS)
  ) u_entries (
      .clk                    (clk),
      .rst                    (rst),
      .port_id                (port_id),
      .port_offset            (port_offset),
      .port_size              (port_size),
      .line0                  (line0),
      .line1                  (line1),
      .grp_mshr_pf_line       (grp_mshr_pf_line),
      .grp_mshr_ord_line      (grp_mshr_ord_line),
      .grp_mshr_ord_upgrade   (grp_mshr_ord_upgrade),
      .new0                   (new0),
      .new0_index             (new0_index),
      .new1                   (new1),
      .new1_index             (new1_index),
      .share                  (share),
      .join0                  (join0),
      .join0_index            (join0_index),
      .join0_slot             (join0_slot),
      .join1                  (join1),
      .join1_index            (join1_index),
      .join1_slot             (join1_slot),
      .pf_alloc               (pf_alloc),
      .pf_index               (pf_index),
      .ord_alloc              (ord_alloc),
      .port0_wb_dep           (port0_wb_dep),
      .port1_wb_dep           (port1_wb_dep),
      .req_load               (req_load),
      .req_pick_valid         (req_pick_valid),
      .req_pick_wb            (req_pick_wb),
      .req_pick_index         (req_pick_index[MSHR_ID_BITS-1:0]),
      .rdat_hit               (rdat_hit),
      .rdat_mshr              (rdat_mshr),
      .m_rdat_last            (m_rdat_last),
      .m_rdat_state           (m_rdat_state),
      .m_rdat_data            (m_rdat_data),
      .rsp_grant              (rsp_grant),
      .rsp_nack               (rsp_nack),
      .rsp_mshr               (rsp_mshr),
      .fill_load              (fill_load),
      .fill_pick_valid        (fill_pick_valid),
      .fill_pick_index        (fill_pick_index),
      .fill_pick_ordered      (fill_pick_ordered),
      .fill_buffer            (fill_buffer),
      .wb_pick                (wb_pick),
      .l1_mshr_fill_done_valid(l1_mshr_fill_done_valid),
      .l1_mshr_fill_done_id   (l1_mshr_fill_done_id),
      .ack_load               (ack_load),
      .ack_pick_valid         (ack_pick_valid),
      .ack_pick_index         (ack_pick_index),
      .ack_done_valid         (ack_valid_reg && snp_mshr_ack_ready),
      .ack_done_id            (ack_id_reg),
      .victim_now             (victim_now),
      .victim_line            (victim_line),
      .victim_onehot          (victim_onehot),
      .wb_active              (wb_active),
      .ret_pick_mask          (ret_pick_mask),
      .entry_kind             (entry_kind),
      .entry_line             (entry_line),
      .entry_beat             (entry_beat),
      .entry_grant_e          (entry_grant_e),
      .entry_dataless         (entry_dataless),
      .entry_wb_index         (entry_wb_index),
      .entry_wb_held          (entry_wb_held),
      .entry_waiters          (entry_waiters),
      .entry_waiter_id        (entry_waiter_id),
      .entry_waiter_offset    (entry_waiter_offset),
      .entry_waiter_size      (entry_waiter_size),
      .entry_data             (entry_data),
      .entry_free             (entry_free),
      .entry_active           (entry_active),
      .entry_open             (entry_open),
      .entry_joinable         (entry_joinable),
      .entry_return           (entry_return),
      .entry_data_ok          (entry_data_ok),
      .entry_fill             (entry_fill),
      .entry_grant            (entry_grant),
      .entry_ack              (entry_ack),
      .entry_send             (entry_send)
  );

  // write-back buffers
  wire                           take_late_valid;
  wire [      SNOOP_ID_BITS-1:0] take_late_id;
  wire                           take_push_valid;
  wire [      SNOOP_ID_BITS-1:0] take_push_id;
  wire [`HSB_LINE_DATA_BITS-1:0] take_push_data;
  wire                           send_valid;
  wire [      SNOOP_ID_BITS-1:0] send_id;
  wire                           send_cancel;
  wire [`HSB_LINE_DATA_BITS-1:0] send_data;
  wire                           send_done;
  wire                           wb_end;
  wire [      SNOOP_ID_BITS-1:0] wb_end_id;

  hsb_mshr_wb #(
      .MSHRS        (MSHRS),
      .WB_BUFFERS   (WB_BUFFERS),
      .SNOOP_ID_BITS(SNOOP_ID_BITS)
  ) u_wb (
      .clk              (clk),
      .rst              (rst),
      .reserve_valid    (fill_reserve),
      .reserve_index    (wb_pick),
      .walk_claim       (l1_mshr_walk_claim),
      .walk_hold_valid  (l1_mshr_walk_take),
      .walk_hold_index  (mshr_l1_walk_spare_index),
      .ord_reserve      (ord_alloc),
      .fill_done_valid  (l1_mshr_fill_done_valid && entry_wb_held[l1_mshr_fill_done_id]),
      .fill_done_index  (victim_wb),
      .fill_done_victim (l1_mshr_fill_done_alloc && l1_mshr_fill_done_victim),
      .fill_done_line   (l1_mshr_fill_done_victim_line),
      .walk_done_valid  (l1_mshr_walk_res_valid),
      .walk_done_index  (l1_mshr_walk_res_index),
      .walk_done_victim (l1_mshr_walk_res_victim),
      .walk_done_line   (l1_mshr_walk_res_line),
      .victim_open      (victim_open),
      .entry_open       (entry_open),
      .req_take_valid   (req_load && req_pick_valid && req_pick_wb),
      .req_take_index   (req_pick_index[WB_IDX_BITS-1:0]),
      .go_valid         (rsp_go),
      .go_index         (rsp_wb),
      .victim_data_valid(l1_rdata_valid && (l1_rdata_dest == `HSB_RDST_VICTIM)),
      .victim_data_index(l1_rdata_tag[WB_IDX_BITS-1:0]),
      .victim_data      (l1_rdata),
      .take_valid       (l1_mshr_wb_take_valid),
      .take_index       (l1_mshr_wb_take_index),
      .take_id          (l1_mshr_wb_take_id),
      .buffer_free      (wb_free),
      .buffer_active    (wb_active),
      .buffer_request   (wb_request),
      .buffer_wait_go   (wb_wait_go),
      .buffer_line      (wb_line),
      .buffer_taken     (wb_taken),
      .spare_valid      (wb_any),
      .spare_index      (wb_pick),
      .walk_spare_valid (mshr_l1_walk_spare_valid),
      .walk_spare_index (mshr_l1_walk_spare_index),
      .take_late_valid  (take_late_valid),
      .take_late_id     (take_late_id),
      .take_push_valid  (take_push_valid),
      .take_push_id     (take_push_id),
      .take_push_data   (take_push_data),
      .send_valid       (send_valid),
      .send_id          (send_id),
      .send_cancel      (send_cancel),
      .send_data        (send_data),
      .send_done        (send_done),
      .end_valid        (wb_end),
      .end_id           (wb_end_id)
  );

  // Once a snoop has taken a buffer's data the line belongs to another hart, so a later snoop
  // must find it absent here and not get the stale data again.
  assign mshr_wb_valid = wb_active & ~wb_taken;
  assign mshr_wb_line  = wb_line;

  // outbound data
  wire obq_wb_busy;
  wire snoop_data = l1_rdata_valid && (l1_rdata_dest == `HSB_RDST_SNOOP);

  hsb_mshr_obq #(
      .SNOOP_ID_BITS(SNOOP_ID_BITS),
      .LINES        (OBQ_LINES),
      .THRESHOLD    (OBQ_THRESHOLD)
  ) u_obq (
      .clk          (clk),
      .rst          (rst),
      .push_a_valid (snoop_data || take_late_valid),
      .push_a_id    (snoop_data ? l1_rdata_tag[SNOOP_ID_BITS-1:0] : take_late_id),
      .push_a_data  (l1_rdata),
      .push_b_valid (take_push_valid),
      .push_b_id    (take_push_id),
      .push_b_data  (take_push_data),
      .wb_valid     (send_valid),
      .wb_id        (send_id),
      .wb_cancel    (send_cancel),
      .wb_data      (send_data),
      .wb_done      (send_done),
      .wb_end       (wb_end),
      .wb_end_id    (wb_end_id),
      .high         (mshr_snp_obq_high),
      .wb_hold      (snp_mshr_wb_hold),
      .wb_busy      (obq_wb_busy),
      .m_wdat_valid (m_wdat_valid),
      .m_wdat_ready (m_wdat_ready),
      .m_wdat_kind  (m_wdat_kind),
      .m_wdat_id    (m_wdat_id),
      .m_wdat_cancel(m_wdat_cancel),
      .m_wdat_last  (m_wdat_last),
      .m_wdat_data  (m_wdat_data)
  );

  assign mshr_snp_beat = m_wdat_valid && m_wdat_ready && (m_wdat_kind == `HSB_WDAT_SNOOP);
  assign mshr_snp_wdat_stall = m_wdat_valid && !m_wdat_ready;
  assign mshr_snp_wb_busy = |wb_active || obq_wb_busy;

endmodule
