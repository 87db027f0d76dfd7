module hsb_top_checker #(
    parameter LOAD_PORTS = 2,
    parameter SB_ENTRIES = 32,
    parameter EPOCH_BITS = 2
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
    input logic                  m_wdat_valid,

    // sb entries and the current epoch
    input logic [           SB_ENTRIES-1:0] sb_valid,
    input logic [SB_ENTRIES*EPOCH_BITS-1:0] sb_epoch,
    input logic [           EPOCH_BITS-1:0] cfg_epoch
);

  // every live entry is of the current epoch or the one before it
  logic [SB_ENTRIES-1:0] sb_stale;
  logic [EPOCH_BITS-1:0] previous_epoch;
  assign previous_epoch = cfg_epoch - 1'b1;
  always_comb begin
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      sb_stale[entry] = sb_valid[entry] && sb_epoch[entry*EPOCH_BITS+:EPOCH_BITS] != cfg_epoch &&
          sb_epoch[entry*EPOCH_BITS+:EPOCH_BITS] != previous_epoch;
    end
  end

  a_two_epochs :
  assert property (@(posedge clk) disable iff (rst) sb_stale == '0)
  else $error("hsb_top: more than two epochs live among the sb entries");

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

bind hsb_top hsb_top_checker #(
    .LOAD_PORTS(LOAD_PORTS),
    .SB_ENTRIES(SB_ENTRIES),
    .EPOCH_BITS(EPOCH_BITS)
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
    .m_wdat_valid     (m_wdat_valid),
    .sb_valid         (u_sb.valid_reg),
    .sb_epoch         (u_sb.epoch_reg),
    .cfg_epoch        (cfg_epoch)
);
