`include "hsb_defs.vh"

module hsb_mshr_formal #(
    parameter LOAD_PORTS    = 1,
    parameter L1_WAYS       = 2,
    parameter MSHRS         = 4,
    parameter GROUP_LINES   = 2,
    parameter WB_BUFFERS    = 4,
    parameter LOAD_ID_BITS  = 1,
    parameter SNOOP_ID_BITS = 3,
    parameter TXN_ID_BITS   = 4,
    parameter LINE_KEEP     = 1
) (
    input wire clk,
    input wire rst,

    input wire [                    LOAD_PORTS-1:0] fwd_mshr_valid,
    input wire [`HSB_LINE_ADDR_BITS*LOAD_PORTS-1:0] fwd_mshr_line,
    input wire [       LOAD_ID_BITS*LOAD_PORTS-1:0] fwd_mshr_id,
    input wire [                  6*LOAD_PORTS-1:0] fwd_mshr_offset,
    input wire [                  2*LOAD_PORTS-1:0] fwd_mshr_size,

    input wire                           grp_mshr_pf_valid,
    input wire [`HSB_LINE_ADDR_BITS-1:0] grp_mshr_pf_line,
    input wire                           grp_mshr_ord_valid,
    input wire [`HSB_LINE_ADDR_BITS-1:0] grp_mshr_ord_line,
    input wire                           grp_mshr_ord_upgrade,
    input wire [    $clog2(L1_WAYS)-1:0] grp_mshr_ord_way,
    input wire [$clog2(GROUP_LINES)-1:0] grp_mshr_ord_slot,

    input wire                           l1_mshr_fill_ready,
    input wire                           fill_alloc,
    input wire                           fill_victim,
    input wire [`HSB_LINE_ADDR_BITS-1:0] fill_victim_line,

    input wire                           l1_mshr_wb_take_valid,
    input wire [ $clog2(WB_BUFFERS)-1:0] l1_mshr_wb_take_index,
    input wire [      SNOOP_ID_BITS-1:0] l1_mshr_wb_take_id,
    input wire                           walk_claim,
    input wire                           walk_take,
    input wire                           walk_victim,
    input wire [`HSB_LINE_ADDR_BITS-1:0] walk_victim_line,
    input wire                           l1_rdata_valid,
    input wire [                    1:0] l1_rdata_dest,
    input wire [                    7:0] l1_rdata_tag,

    input wire                   snp_mshr_ack_ready,
    input wire                   m_req_ready,
    input wire                   m_rsp_valid,
    input wire [            1:0] m_rsp_opcode,
    input wire [TXN_ID_BITS-1:0] m_rsp_id,
    input wire                   m_rdat_valid,
    input wire [TXN_ID_BITS-1:0] m_rdat_id,
    input wire                   m_rdat_state,
    input wire                   m_rdat_last,
    input wire                   m_wdat_ready
);

  localparam LINE_BITS = `HSB_LINE_ADDR_BITS;
  localparam MSHR_ID_BITS = $clog2(MSHRS);
  localparam WB_IDX_BITS = $clog2(WB_BUFFERS);
  localparam [3:0] ST_FREE = 4'd0;
  localparam [3:0] ST_REQ = 4'd1;
  localparam [3:0] ST_FILLING = 4'd5;
  localparam [3:0] ST_DROP = 4'd8;
  localparam [2:0] WB_VICTIM = 3'd2;

  wire                      mshr_l1_fill_valid;
  wire [  MSHR_ID_BITS-1:0] mshr_l1_fill_id;
  wire [     LINE_BITS-1:0] mshr_l1_fill_line;
  wire                      mshr_l1_fill_wb_valid;
  wire [   WB_IDX_BITS-1:0] mshr_l1_fill_wb_index;
  wire                      mshr_l1_walk_spare_valid;
  wire [   WB_IDX_BITS-1:0] mshr_l1_walk_spare_index;

  // the maintenance pipeline reports a fill or a walk step two cycles after taking it
  reg  [               1:0] fill_stage_reg;
  reg  [2*MSHR_ID_BITS-1:0] fill_id_reg;
  reg  [   2*LINE_BITS-1:0] fill_line_reg;
  reg  [               1:0] fill_buffer_reg;
  reg  [               1:0] walk_stage_reg;
  reg  [ 2*WB_IDX_BITS-1:0] walk_index_reg;
  reg                       started_reg = 1'b0;

  wire                      fill_take = mshr_l1_fill_valid && l1_mshr_fill_ready;
  wire                      fill_done = fill_stage_reg[1];
  wire [  MSHR_ID_BITS-1:0] fill_done_id = fill_id_reg[MSHR_ID_BITS+:MSHR_ID_BITS];
  wire                      walk_done = walk_stage_reg[1];
  wire [   WB_IDX_BITS-1:0] walk_done_index = walk_index_reg[WB_IDX_BITS+:WB_IDX_BITS];

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (rst) begin
      fill_stage_reg <= 2'b00;
      walk_stage_reg <= 2'b00;
    end else begin
      fill_stage_reg <= {fill_stage_reg[0], fill_take};
      walk_stage_reg <= {walk_stage_reg[0], walk_take};
    end
    fill_id_reg <= {fill_id_reg[MSHR_ID_BITS-1:0], mshr_l1_fill_id};
    fill_line_reg <= {fill_line_reg[LINE_BITS-1:0], mshr_l1_fill_line};
    fill_buffer_reg <= {fill_buffer_reg[0], mshr_l1_fill_wb_valid};
    walk_index_reg <= {walk_index_reg[WB_IDX_BITS-1:0], mshr_l1_walk_spare_index};
  end

  hsb_mshr #(
      .LOAD_PORTS   (LOAD_PORTS),
      .L1_WAYS      (L1_WAYS),
      .MSHRS        (MSHRS),
      .GROUP_LINES  (GROUP_LINES),
      .WB_BUFFERS   (WB_BUFFERS),
      .LOAD_ID_BITS (LOAD_ID_BITS),
      .SNOOP_ID_BITS(SNOOP_ID_BITS),
      .TXN_ID_BITS  (TXN_ID_BITS)
  ) dut (
      .clk                          (clk),
      .rst                          (rst),
      .fwd_mshr_valid               (fwd_mshr_valid),
      .fwd_mshr_line                (fwd_mshr_line),
      .fwd_mshr_id                  (fwd_mshr_id),
      .fwd_mshr_offset              (fwd_mshr_offset),
      .fwd_mshr_size                (fwd_mshr_size),
      .mshr_fwd_accept              (),
      .s_mret_valid                 (),
      .s_mret_id                    (),
      .s_mret_reason                (),
      .s_mret_data                  (),
      .grp_mshr_pf_valid            (grp_mshr_pf_valid),
      .grp_mshr_pf_line             (grp_mshr_pf_line),
      .mshr_grp_pf_ready            (),
      .mshr_grp_pf_fill_valid       (),
      .mshr_grp_pf_fill_line        (),
      .mshr_grp_pf_nack_valid       (),
      .mshr_grp_pf_nack_line        (),
      .grp_mshr_ord_valid           (grp_mshr_ord_valid),
      .grp_mshr_ord_line            (grp_mshr_ord_line),
      .grp_mshr_ord_upgrade         (grp_mshr_ord_upgrade),
      .grp_mshr_ord_way             (grp_mshr_ord_way),
      .grp_mshr_ord_slot            (grp_mshr_ord_slot),
      .mshr_grp_ord_ready           (),
      .mshr_l1_fill_valid           (mshr_l1_fill_valid),
      .mshr_l1_fill_id              (mshr_l1_fill_id),
      .mshr_l1_fill_line            (mshr_l1_fill_line),
      .mshr_l1_fill_state           (),
      .mshr_l1_fill_lock            (),
      .mshr_l1_fill_dataless        (),
      .mshr_l1_fill_pinned          (),
      .mshr_l1_fill_prefetch        (),
      .mshr_l1_fill_way             (),
      .mshr_l1_fill_slot            (),
      .mshr_l1_fill_wb_valid        (mshr_l1_fill_wb_valid),
      .mshr_l1_fill_wb_index        (mshr_l1_fill_wb_index),
      .mshr_l1_fill_data            (),
      .l1_mshr_fill_ready           (l1_mshr_fill_ready),
      .l1_mshr_fill_done_valid      (fill_done),
      .l1_mshr_fill_done_id         (fill_done_id),
      .l1_mshr_fill_done_alloc      (fill_alloc),
      .l1_mshr_fill_done_victim     (fill_victim),
      .l1_mshr_fill_done_victim_line(fill_victim_line),
      .mshr_wb_valid                (),
      .mshr_wb_line                 (),
      .l1_mshr_wb_take_valid        (l1_mshr_wb_take_valid),
      .l1_mshr_wb_take_index        (l1_mshr_wb_take_index),
      .l1_mshr_wb_take_id           (l1_mshr_wb_take_id),
      .l1_mshr_walk_claim           (walk_claim),
      .mshr_l1_walk_spare_valid     (mshr_l1_walk_spare_valid),
      .mshr_l1_walk_spare_index     (mshr_l1_walk_spare_index),
      .l1_mshr_walk_take            (walk_take),
      .l1_mshr_walk_res_valid       (walk_done),
      .l1_mshr_walk_res_index       (walk_done_index),
      .l1_mshr_walk_res_victim      (walk_victim),
      .l1_mshr_walk_res_line        (walk_victim_line),
      .l1_rdata_valid               (l1_rdata_valid),
      .l1_rdata_dest                (l1_rdata_dest),
      .l1_rdata_tag                 (l1_rdata_tag),
      .l1_rdata                     (512'd0),
      .mshr_snp_ack_valid           (),
      .mshr_snp_ack_id              (),
      .snp_mshr_ack_ready           (snp_mshr_ack_ready),
      .mshr_snp_obq_high            (),
      .m_req_valid                  (),
      .m_req_ready                  (m_req_ready),
      .m_req_opcode                 (),
      .m_req_id                     (),
      .m_req_line                   (),
      .m_rsp_valid                  (m_rsp_valid),
      .m_rsp_ready                  (),
      .m_rsp_opcode                 (m_rsp_opcode),
      .m_rsp_id                     (m_rsp_id),
      .m_rdat_valid                 (m_rdat_valid),
      .m_rdat_ready                 (),
      .m_rdat_id                    (m_rdat_id),
      .m_rdat_state                 (m_rdat_state),
      .m_rdat_last                  (m_rdat_last),
      .m_rdat_data                  (256'd0),
      .m_wdat_valid                 (),
      .m_wdat_ready                 (m_wdat_ready),
      .m_wdat_kind                  (),
      .m_wdat_id                    (),
      .m_wdat_cancel                (),
      .m_wdat_last                  (),
      .m_wdat_data                  (),
      .mshr_err                     ()
  );

  // Lines take one of 2**LINE_KEEP values, so that entries and buffers meet on one line. The L2
  // side, the loads and the sequencer are otherwise free, and the outbound queue and the miss
  // returns are cut points.
  localparam LINES = 1 << LINE_KEEP;
  localparam [LINE_BITS-1:0] LINE_MASK = ~({LINE_BITS{1'b1}} << LINE_KEEP);

  wire [LINE_BITS-1:0] fill_done_line = fill_line_reg[LINE_BITS+:LINE_BITS];
  wire fill_evicts = fill_done && fill_alloc && fill_victim;
  wire walk_evicts = walk_done && walk_victim;

  // lines in the cache, entered by a fill that allocates and left through a dirty victim
  reg [LINES-1:0] held_reg;

  always @(posedge clk) begin
    if (rst) begin
      held_reg <= {LINES{1'b0}};
    end else begin
      if (fill_evicts) held_reg[fill_victim_line[LINE_KEEP-1:0]] <= 1'b0;
      if (walk_evicts) held_reg[walk_victim_line[LINE_KEEP-1:0]] <= 1'b0;
      if (fill_done && fill_alloc) held_reg[fill_done_line[LINE_KEEP-1:0]] <= 1'b1;
    end
  end

  // A line is never dirty in the cache while a request for data on it waits for its fill, because
  // the block locks and writes only lines with no such request. The top-level tests check the
  // consequence with a_grant_not_kept.
  reg [MSHRS-1:0] fill_victim_waits;
  reg [MSHRS-1:0] walk_victim_waits;
  integer entry;

  always @* begin
    for (entry = 0; entry < MSHRS; entry = entry + 1) begin
      fill_victim_waits[entry] = dut.u_entries.state_reg[entry*4+:4] != ST_FREE
          && dut.u_entries.state_reg[entry*4+:4] <= ST_FILLING
          && dut.entry_line[entry*LINE_BITS+:LINE_BITS] == fill_victim_line;
      walk_victim_waits[entry] = dut.u_entries.state_reg[entry*4+:4] != ST_FREE
          && dut.u_entries.state_reg[entry*4+:4] <= ST_FILLING
          && dut.entry_line[entry*LINE_BITS+:LINE_BITS] == walk_victim_line;
    end
  end

  integer port;

  always @* begin
    if (!started_reg) assume (rst);
    for (port = 0; port < LOAD_PORTS; port = port + 1) begin
      assume ((fwd_mshr_line[port*LINE_BITS+:LINE_BITS] & ~LINE_MASK) == 0);
    end
    assume ((grp_mshr_pf_line & ~LINE_MASK) == 0);
    assume ((grp_mshr_ord_line & ~LINE_MASK) == 0);
    assume ((fill_victim_line & ~LINE_MASK) == 0);
    assume ((walk_victim_line & ~LINE_MASK) == 0);

    // one operation enters the pipeline a cycle, a fill evicts a dirty line only into the
    // buffer it brought, and a walk step takes a spare buffer of its share
    assume (!(fill_take && walk_take));
    assume (!fill_evicts || fill_buffer_reg[1]);
    assume (!walk_take || (walk_claim && mshr_l1_walk_spare_valid));

    // a dirty victim is a line of the cache other than the one being filled
    assume (!fill_evicts || (held_reg[fill_victim_line[LINE_KEEP-1:0]]
        && fill_victim_line != fill_done_line && fill_victim_waits == {MSHRS{1'b0}}));
    assume (!walk_evicts || (held_reg[walk_victim_line[LINE_KEEP-1:0]]
        && walk_victim_waits == {MSHRS{1'b0}}));
  end

  // open transactions: an MSHR past its request, a buffer whose WriteBack may leave
  wire [MSHRS*4-1:0] entry_state = dut.u_entries.state_reg;
  wire [WB_BUFFERS*3-1:0] wb_state = dut.u_wb.state_reg;
  wire [MSHRS*LINE_BITS-1:0] entry_line = dut.entry_line;
  wire [WB_BUFFERS*LINE_BITS-1:0] wb_line = dut.wb_line;
  wire [WB_BUFFERS-1:0] wb_active = dut.wb_active;

  localparam TRACKED = MSHRS + WB_BUFFERS;
  reg     [          TRACKED-1:0] busy;
  reg     [            MSHRS-1:0] open;
  reg     [TRACKED*LINE_BITS-1:0] line_of;
  reg                             two_busy;
  reg                             two_open;
  reg                             fill_shared;
  integer                         i;
  integer                         j;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      busy[i] = entry_state[i*4+:4] != ST_FREE && entry_state[i*4+:4] != ST_REQ
          && entry_state[i*4+:4] != ST_DROP;
      open[i] = entry_state[i*4+:4] != ST_FREE && entry_state[i*4+:4] != ST_DROP;
      line_of[i*LINE_BITS+:LINE_BITS] = entry_line[i*LINE_BITS+:LINE_BITS];
    end
    for (i = 0; i < WB_BUFFERS; i = i + 1) begin
      busy[MSHRS+i] = wb_active[i] && wb_state[i*3+:3] != WB_VICTIM;
      line_of[(MSHRS+i)*LINE_BITS+:LINE_BITS] = wb_line[i*LINE_BITS+:LINE_BITS];
    end

    two_busy = 1'b0;
    for (i = 0; i < TRACKED; i = i + 1) begin
      for (j = i + 1; j < TRACKED; j = j + 1) begin
        if (busy[i] && busy[j] && line_of[i*LINE_BITS+:LINE_BITS] == line_of[j*LINE_BITS+:LINE_BITS])
          two_busy = 1'b1;
      end
    end

    two_open = 1'b0;
    for (i = 0; i < MSHRS; i = i + 1) begin
      for (j = i + 1; j < MSHRS; j = j + 1) begin
        if (open[i] && open[j] && entry_line[i*LINE_BITS+:LINE_BITS] == entry_line[j*LINE_BITS+:LINE_BITS])
          two_open = 1'b1;
      end
    end

    fill_shared = 1'b0;
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (i != mshr_l1_fill_id && open[i] && entry_line[i*LINE_BITS+:LINE_BITS] == mshr_l1_fill_line)
        fill_shared = 1'b1;
    end
    for (i = 0; i < WB_BUFFERS; i = i + 1) begin
      if (busy[MSHRS+i] && wb_line[i*LINE_BITS+:LINE_BITS] == mshr_l1_fill_line) fill_shared = 1'b1;
    end
  end

  always @* begin
    if (!rst) begin
      mshr_one_per_line : assert (!two_busy);
      mshr_one_entry_per_line : assert (!two_open);
      mshr_fill_own_line :
      assert (!mshr_l1_fill_valid ||
          (entry_state[mshr_l1_fill_id*4+:4] == ST_FILLING &&
           entry_line[mshr_l1_fill_id*LINE_BITS+:LINE_BITS] == mshr_l1_fill_line && !fill_shared));
    end
  end

endmodule
