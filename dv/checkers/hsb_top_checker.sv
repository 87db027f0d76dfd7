module hsb_top_checker #(
    parameter LOAD_PORTS = 2
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  s_alloc_ready,
    input logic [LOAD_PORTS-1:0] s_load_ready,
    input logic                  m_rsp_ready,
    input logic                  m_rdat_ready,
    input logic                  m_snp_ready,
    input logic [LOAD_PORTS-1:0] s_load_resp_valid,
    input logic                  s_mret_valid,
    input logic                  s_notice_valid,
    input logic                  s_fence_done,
    input logic                  s_amo_resp_valid,
    input logic                  m_req_valid,
    input logic                  m_srsp_valid,
    input logic                  m_wdat_valid
);

  // no port takes or offers a transfer in reset
  a_reset_ready :
  assert property (@(posedge clk)
      rst |-> !s_alloc_ready && s_load_ready == '0 && !m_rsp_ready && !m_rdat_ready &&
      !m_snp_ready)
  else $error("hsb_top: ready output high in reset");

  a_reset_valid :
  assert property (@(posedge clk)
      rst |-> s_load_resp_valid == '0 && !s_mret_valid && !s_notice_valid && !s_fence_done &&
      !s_amo_resp_valid && !m_req_valid && !m_srsp_valid && !m_wdat_valid)
  else $error("hsb_top: valid output high in reset");

endmodule

// the width is taken from the port because a netlist keeps no parameters
bind hsb_top hsb_top_checker #(
    .LOAD_PORTS($bits(s_load_ready))
) u_checker (
    .clk              (clk),
    .rst              (rst),
    .s_alloc_ready    (s_alloc_ready),
    .s_load_ready     (s_load_ready),
    .m_rsp_ready      (m_rsp_ready),
    .m_rdat_ready     (m_rdat_ready),
    .m_snp_ready      (m_snp_ready),
    .s_load_resp_valid(s_load_resp_valid),
    .s_mret_valid     (s_mret_valid),
    .s_notice_valid   (s_notice_valid),
    .s_fence_done     (s_fence_done),
    .s_amo_resp_valid (s_amo_resp_valid),
    .m_req_valid      (m_req_valid),
    .m_srsp_valid     (m_srsp_valid),
    .m_wdat_valid     (m_wdat_valid)
);
