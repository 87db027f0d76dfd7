`timescale 1ns / 1ps
`include "hsb_defs.vh"

module hsb_reset_tb;

  // small build, whose netlist keeps no parameters
  localparam SQ_INDEX_BITS = 6;
  localparam LOAD_ID_BITS = 8;
  localparam SNOOP_ID_BITS = 8;
  localparam TXN_ID_BITS = 6;
  localparam RESET_CYCLES = 5;
  localparam IDLE_CYCLES = 200;

  reg                            clk;
  reg                            rst;

  reg                            s_alloc_valid;
  reg  [                    1:0] s_alloc_kind;
  reg  [                    3:0] s_alloc_amo_op;
  wire                           s_alloc_ready;
  wire [      SQ_INDEX_BITS-1:0] s_alloc_index;
  reg                            s_sta_valid;
  reg  [      SQ_INDEX_BITS-1:0] s_sta_index;
  reg  [                   47:0] s_sta_addr;
  reg  [                    1:0] s_sta_size;
  reg                            s_std_valid;
  reg  [      SQ_INDEX_BITS-1:0] s_std_index;
  reg  [                   63:0] s_std_data;
  reg                            s_commit_valid;
  reg                            s_flush_valid;
  reg  [      SQ_INDEX_BITS-1:0] s_flush_index;
  wire                           s_fence_done;
  wire                           s_amo_resp_valid;
  wire [                   63:0] s_amo_resp_data;

  reg                            s_load_valid;
  wire                           s_load_ready;
  reg  [       LOAD_ID_BITS-1:0] s_load_id;
  reg  [                   47:0] s_load_addr;
  reg  [                    1:0] s_load_size;
  reg  [      SQ_INDEX_BITS-1:0] s_load_sq_bound;
  wire                           s_load_resp_valid;
  wire [       LOAD_ID_BITS-1:0] s_load_resp_id;
  wire [                    2:0] s_load_resp_reason;
  wire [                   63:0] s_load_resp_data;
  wire                           s_mret_valid;
  wire [       LOAD_ID_BITS-1:0] s_mret_id;
  wire [                    2:0] s_mret_reason;
  wire [                   63:0] s_mret_data;
  wire                           s_notice_valid;
  wire [`HSB_LINE_ADDR_BITS-1:0] s_notice_line;

  reg                            s_apb_psel;
  reg                            s_apb_penable;
  reg                            s_apb_pwrite;
  reg  [                   11:0] s_apb_paddr;
  reg  [                   31:0] s_apb_pwdata;
  reg  [                    3:0] s_apb_pstrb;
  reg  [                    2:0] s_apb_pprot;
  wire                           s_apb_pready;
  wire [                   31:0] s_apb_prdata;
  wire                           s_apb_pslverr;

  wire                           m_req_valid;
  reg                            m_req_ready;
  wire [                    2:0] m_req_opcode;
  wire [        TXN_ID_BITS-1:0] m_req_id;
  wire [`HSB_LINE_ADDR_BITS-1:0] m_req_line;
  reg                            m_rsp_valid;
  wire                           m_rsp_ready;
  reg  [                    1:0] m_rsp_opcode;
  reg  [        TXN_ID_BITS-1:0] m_rsp_id;
  reg                            m_rdat_valid;
  wire                           m_rdat_ready;
  reg  [        TXN_ID_BITS-1:0] m_rdat_id;
  reg                            m_rdat_state;
  reg                            m_rdat_last;
  reg  [     `HSB_BEAT_BITS-1:0] m_rdat_data;
  reg                            m_snp_valid;
  wire                           m_snp_ready;
  reg  [                    1:0] m_snp_opcode;
  reg  [      SNOOP_ID_BITS-1:0] m_snp_id;
  reg  [`HSB_LINE_ADDR_BITS-1:0] m_snp_line;
  wire                           m_srsp_valid;
  reg                            m_srsp_ready;
  wire [                    1:0] m_srsp_opcode;
  wire [      SNOOP_ID_BITS-1:0] m_srsp_id;
  wire                           m_srsp_state;
  wire                           m_wdat_valid;
  reg                            m_wdat_ready;
  wire                           m_wdat_kind;
  wire [      SNOOP_ID_BITS-1:0] m_wdat_id;
  wire                           m_wdat_cancel;
  wire                           m_wdat_last;
  wire [     `HSB_BEAT_BITS-1:0] m_wdat_data;

  hsb_top u_dut (
      .clk               (clk),
      .rst               (rst),
      .s_alloc_valid     (s_alloc_valid),
      .s_alloc_kind      (s_alloc_kind),
      .s_alloc_amo_op    (s_alloc_amo_op),
      .s_alloc_ready     (s_alloc_ready),
      .s_alloc_index     (s_alloc_index),
      .s_sta_valid       (s_sta_valid),
      .s_sta_index       (s_sta_index),
      .s_sta_addr        (s_sta_addr),
      .s_sta_size        (s_sta_size),
      .s_std_valid       (s_std_valid),
      .s_std_index       (s_std_index),
      .s_std_data        (s_std_data),
      .s_commit_valid    (s_commit_valid),
      .s_flush_valid     (s_flush_valid),
      .s_flush_index     (s_flush_index),
      .s_fence_done      (s_fence_done),
      .s_amo_resp_valid  (s_amo_resp_valid),
      .s_amo_resp_data   (s_amo_resp_data),
      .s_load_valid      (s_load_valid),
      .s_load_ready      (s_load_ready),
      .s_load_id         (s_load_id),
      .s_load_addr       (s_load_addr),
      .s_load_size       (s_load_size),
      .s_load_sq_bound   (s_load_sq_bound),
      .s_load_resp_valid (s_load_resp_valid),
      .s_load_resp_id    (s_load_resp_id),
      .s_load_resp_reason(s_load_resp_reason),
      .s_load_resp_data  (s_load_resp_data),
      .s_mret_valid      (s_mret_valid),
      .s_mret_id         (s_mret_id),
      .s_mret_reason     (s_mret_reason),
      .s_mret_data       (s_mret_data),
      .s_notice_valid    (s_notice_valid),
      .s_notice_line     (s_notice_line),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_pready      (s_apb_pready),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pslverr     (s_apb_pslverr),
      .m_req_valid       (m_req_valid),
      .m_req_ready       (m_req_ready),
      .m_req_opcode      (m_req_opcode),
      .m_req_id          (m_req_id),
      .m_req_line        (m_req_line),
      .m_rsp_valid       (m_rsp_valid),
      .m_rsp_ready       (m_rsp_ready),
      .m_rsp_opcode      (m_rsp_opcode),
      .m_rsp_id          (m_rsp_id),
      .m_rdat_valid      (m_rdat_valid),
      .m_rdat_ready      (m_rdat_ready),
      .m_rdat_id         (m_rdat_id),
      .m_rdat_state      (m_rdat_state),
      .m_rdat_last       (m_rdat_last),
      .m_rdat_data       (m_rdat_data),
      .m_snp_valid       (m_snp_valid),
      .m_snp_ready       (m_snp_ready),
      .m_snp_opcode      (m_snp_opcode),
      .m_snp_id          (m_snp_id),
      .m_snp_line        (m_snp_line),
      .m_srsp_valid      (m_srsp_valid),
      .m_srsp_ready      (m_srsp_ready),
      .m_srsp_opcode     (m_srsp_opcode),
      .m_srsp_id         (m_srsp_id),
      .m_srsp_state      (m_srsp_state),
      .m_wdat_valid      (m_wdat_valid),
      .m_wdat_ready      (m_wdat_ready),
      .m_wdat_kind       (m_wdat_kind),
      .m_wdat_id         (m_wdat_id),
      .m_wdat_cancel     (m_wdat_cancel),
      .m_wdat_last       (m_wdat_last),
      .m_wdat_data       (m_wdat_data)
  );

  wire [14:0] control = {
    s_alloc_ready,
    s_fence_done,
    s_amo_resp_valid,
    s_load_ready,
    s_load_resp_valid,
    s_mret_valid,
    s_notice_valid,
    s_apb_pready,
    s_apb_pslverr,
    m_req_valid,
    m_rsp_ready,
    m_rdat_ready,
    m_snp_ready,
    m_srsp_valid,
    m_wdat_valid
  };

  integer cycle;
  integer errors;

  always #1.25 clk = !clk;

  // control outputs after the last reset edge and after every later edge
  task check_control;
    begin
      if (^control === 1'bx) begin
        errors = errors + 1;
        $display("cycle %0d rst %b: control output unknown %b", cycle, rst, control);
        $display("  s_alloc_ready %b s_fence_done %b s_amo_resp_valid %b s_load_ready %b",
                 s_alloc_ready, s_fence_done, s_amo_resp_valid, s_load_ready);
        $display("  s_load_resp_valid %b s_mret_valid %b s_notice_valid %b", s_load_resp_valid,
                 s_mret_valid, s_notice_valid);
        $display("  s_apb_pready %b s_apb_pslverr %b", s_apb_pready, s_apb_pslverr);
        $display("  m_req_valid %b m_rsp_ready %b m_rdat_ready %b m_snp_ready %b", m_req_valid,
                 m_rsp_ready, m_rdat_ready, m_snp_ready);
        $display("  m_srsp_valid %b m_wdat_valid %b", m_srsp_valid, m_wdat_valid);
      end
    end
  endtask

  // inputs idle and known, data and addresses left unknown
  initial begin
    clk = 1'b0;
    rst = 1'b1;
    errors = 0;
    s_alloc_valid = 1'b0;
    s_sta_valid = 1'b0;
    s_std_valid = 1'b0;
    s_commit_valid = 1'b0;
    s_flush_valid = 1'b0;
    s_load_valid = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    m_req_ready = 1'b1;
    m_rsp_valid = 1'b0;
    m_rdat_valid = 1'b0;
    m_snp_valid = 1'b0;
    m_srsp_ready = 1'b1;
    m_wdat_ready = 1'b1;

    for (cycle = 0; cycle < RESET_CYCLES + IDLE_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #0.5;
      if (cycle >= RESET_CYCLES - 1) begin
        check_control;
      end
      if (cycle == RESET_CYCLES - 1) begin
        rst = 1'b0;
        #0.25;
        check_control;
      end
    end

    if (errors == 0) begin
      $display("PASS every control output known from the last reset cycle over %0d cycles",
               IDLE_CYCLES);
    end else begin
      $display("FAIL %0d cycles with an unknown control output", errors);
    end
    $finish;
  end

endmodule
