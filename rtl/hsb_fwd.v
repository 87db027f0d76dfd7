`include "hsb_defs.vh"

module hsb_fwd #(
    parameter SQ_ENTRIES   = 64,
    parameter LOAD_PORTS   = 2,
    parameter L1_SETS      = 128,
    parameter L1_WAYS      = 8,
    parameter LOAD_ID_BITS = 8
) (
    input wire clk,
    input wire rst,

    // load ports
    input wire [LOAD_PORTS-1:0] s_load_valid,
    output wire [LOAD_PORTS-1:0] s_load_ready,
    input wire [LOAD_PORTS*LOAD_ID_BITS-1:0] s_load_id,
    input wire [48*LOAD_PORTS-1:0] s_load_addr,
    input wire [2*LOAD_PORTS-1:0] s_load_size,
    input wire [LOAD_PORTS*($clog2(SQ_ENTRIES)+1)-1:0] s_load_sq_bound,
    output wire [LOAD_PORTS-1:0] s_load_resp_valid,
    output wire [LOAD_PORTS*LOAD_ID_BITS-1:0] s_load_resp_id,
    output wire [3*LOAD_PORTS-1:0] s_load_resp_reason,
    output wire [64*LOAD_PORTS-1:0] s_load_resp_data,

    // sq search
    output wire [LOAD_PORTS-1:0] fwd_sq_valid,
    output wire [48*LOAD_PORTS-1:0] fwd_sq_addr,
    output wire [2*LOAD_PORTS-1:0] fwd_sq_size,
    output wire [LOAD_PORTS*($clog2(SQ_ENTRIES)+1)-1:0] fwd_sq_bound,
    input wire [8*LOAD_PORTS-1:0] sq_fwd_mask,
    input wire [64*LOAD_PORTS-1:0] sq_fwd_data,
    input wire [LOAD_PORTS-1:0] sq_fwd_data_pending,
    input wire [LOAD_PORTS-1:0] sq_fwd_addr_unknown,
    input wire [LOAD_PORTS-1:0] sq_fwd_amo_older,

    // sb search
    output wire [LOAD_PORTS-1:0] fwd_sb_valid,
    output wire [48*LOAD_PORTS-1:0] fwd_sb_addr,
    output wire [2*LOAD_PORTS-1:0] fwd_sb_size,
    input wire [8*LOAD_PORTS-1:0] sb_fwd_mask,
    input wire [64*LOAD_PORTS-1:0] sb_fwd_data,
    input wire sb_fwd_amo_pending,
    output wire fwd_sb_seal,
    input wire grp_amo_busy,

    // l1 tags and data
    output wire [LOAD_PORTS-1:0] fwd_l1_tag_valid,
    output wire [`HSB_LINE_ADDR_BITS*LOAD_PORTS-1:0] fwd_l1_tag_line,
    input wire [LOAD_PORTS-1:0] l1_fwd_tag_grant,
    input wire [LOAD_PORTS-1:0] l1_fwd_hit,
    input wire [LOAD_PORTS*$clog2(L1_WAYS)-1:0] l1_fwd_way,
    output wire [LOAD_PORTS-1:0] fwd_l1_data_valid,
    output wire [LOAD_PORTS*$clog2(L1_SETS)-1:0] fwd_l1_data_set,
    output wire [LOAD_PORTS*$clog2(L1_WAYS)-1:0] fwd_l1_data_way,
    output wire [LOAD_PORTS-1:0] fwd_l1_data_half,
    input wire [LOAD_PORTS-1:0] l1_fwd_data_grant,
    input wire [`HSB_BEAT_BITS*LOAD_PORTS-1:0] l1_fwd_data,

    // misses
    output wire [LOAD_PORTS-1:0] fwd_mshr_valid,
    output wire [`HSB_LINE_ADDR_BITS*LOAD_PORTS-1:0] fwd_mshr_line,
    output wire [LOAD_PORTS*LOAD_ID_BITS-1:0] fwd_mshr_id,
    output wire [6*LOAD_PORTS-1:0] fwd_mshr_offset,
    output wire [2*LOAD_PORTS-1:0] fwd_mshr_size,
    input wire [LOAD_PORTS-1:0] mshr_fwd_accept,

    // notices
    input wire l1_notice_valid,
    input wire [`HSB_LINE_ADDR_BITS-1:0] l1_notice_line
);

  localparam P = LOAD_PORTS;
  localparam Q = $clog2(SQ_ENTRIES) + 1;
  localparam ID_BITS = LOAD_ID_BITS;
  localparam SET_BITS = $clog2(L1_SETS);
  localparam WAY_BITS = $clog2(L1_WAYS);
  localparam ADDR_BITS = 48;
  localparam LINE_BITS = `HSB_LINE_ADDR_BITS;
  localparam REASON_BITS = 3;

  function [7:0] byte_mask;
    input [2:0] offset;
    input [1:0] size;
    begin
      case (size)
        2'd0: byte_mask = 8'h01 << offset;
        2'd1: byte_mask = 8'h03 << {offset[2:1], 1'b0};
        2'd2: byte_mask = 8'h0f << {offset[2], 2'b00};
        default: byte_mask = 8'hff;
      endcase
    end
  endfunction

  function [63:0] size_mask;
    input [1:0] size;
    begin
      case (size)
        2'd0: size_mask = 64'h0000_0000_0000_00ff;
        2'd1: size_mask = 64'h0000_0000_0000_ffff;
        2'd2: size_mask = 64'h0000_0000_ffff_ffff;
        default: size_mask = {64{1'b1}};
      endcase
    end
  endfunction

  // loads are never stalled; conflicts replay instead
  assign s_load_ready = {P{1'b1}};

  wire amo_elsewhere = sb_fwd_amo_pending | grp_amo_busy;
  wire [P-1:0] seal_request;

  genvar port;
  generate
    for (port = 0; port < P; port = port + 1) begin : g_port
      // s0: accept and start the searches
      wire s0_valid = s_load_valid[port] & ~rst;
      wire [ADDR_BITS-1:0] s0_addr = s_load_addr[ADDR_BITS*port+:ADDR_BITS];
      wire [LINE_BITS-1:0] s0_line = s0_addr[ADDR_BITS-1:6];
      wire s0_notice = l1_notice_valid & (l1_notice_line == s0_line);

      assign fwd_sq_valid[port] = s0_valid;
      assign fwd_sq_addr[ADDR_BITS*port+:ADDR_BITS] = s0_addr;
      assign fwd_sq_size[2*port+:2] = s_load_size[2*port+:2];
      assign fwd_sq_bound[Q*port+:Q] = s_load_sq_bound[Q*port+:Q];
      assign fwd_sb_valid[port] = s0_valid;
      assign fwd_sb_addr[ADDR_BITS*port+:ADDR_BITS] = s0_addr;
      assign fwd_sb_size[2*port+:2] = s_load_size[2*port+:2];
      assign fwd_l1_tag_valid[port] = s0_valid;
      assign fwd_l1_tag_line[LINE_BITS*port+:LINE_BITS] = s0_line;

      reg s1_valid_reg;
      reg [ID_BITS-1:0] s1_id_reg;
      reg [ADDR_BITS-1:0] s1_addr_reg;
      reg [1:0] s1_size_reg;
      reg s1_tag_grant_reg;
      reg s1_notice_reg;

      always @(posedge clk) begin
        if (rst) s1_valid_reg <= 1'b0;
        else s1_valid_reg <= s0_valid;
        s1_id_reg <= s_load_id[ID_BITS*port+:ID_BITS];
        s1_addr_reg <= s0_addr;
        s1_size_reg <= s_load_size[2*port+:2];
        s1_tag_grant_reg <= l1_fwd_tag_grant[port];
        s1_notice_reg <= s0_notice;
      end

      // s1: combine the searches and decide
      wire [LINE_BITS-1:0] s1_line = s1_addr_reg[ADDR_BITS-1:6];
      wire s1_notice = s1_notice_reg | (l1_notice_valid & (l1_notice_line == s1_line));
      wire [7:0] load_bytes = byte_mask(s1_addr_reg[2:0], s1_size_reg);
      wire [7:0] sq_bytes = sq_fwd_mask[8*port+:8];
      wire [7:0] sb_bytes = sb_fwd_mask[8*port+:8];
      wire [7:0] covered = sq_bytes | sb_bytes;
      wire [7:0] sb_only = sb_bytes & ~sq_bytes;

      reg [63:0] forwarded;
      integer b;

      always @* begin
        for (b = 0; b < 8; b = b + 1) begin
          forwarded[8*b+:8] = sq_bytes[b] ? sq_fwd_data[64*port+8*b+:8] : sb_fwd_data[64*port+8*b+:8];
        end
      end

      wire addr_unknown = sq_fwd_addr_unknown[port];
      wire amo_pending = sq_fwd_amo_older[port] | amo_elsewhere;
      wire data_pending = sq_fwd_data_pending[port];
      wire none_covered = covered == 8'h00;
      wire all_covered = covered == load_bytes;
      wire store_blocked = addr_unknown | amo_pending | data_pending | ~(none_covered | all_covered);
      wire cache_path = s1_valid_reg & ~store_blocked & none_covered & ~s1_notice_reg & s1_tag_grant_reg;
      // a notice in this cycle does not withdraw the bank request, which keeps
      // the notice compare off the bank arbitration path; the load replays in s2
      wire data_request = cache_path & l1_fwd_hit[port];
      wire miss_request = cache_path & ~l1_fwd_hit[port] & ~s1_notice;

      assign fwd_l1_data_valid[port] = data_request;
      assign fwd_l1_data_set[SET_BITS*port+:SET_BITS] = s1_addr_reg[6+:SET_BITS];
      assign fwd_l1_data_way[WAY_BITS*port+:WAY_BITS] = l1_fwd_way[WAY_BITS*port+:WAY_BITS];
      assign fwd_l1_data_half[port] = s1_addr_reg[5];

      assign fwd_mshr_valid[port] = miss_request;
      assign fwd_mshr_line[LINE_BITS*port+:LINE_BITS] = s1_line;
      assign fwd_mshr_id[ID_BITS*port+:ID_BITS] = s1_id_reg;
      assign fwd_mshr_offset[6*port+:6] = s1_addr_reg[5:0];
      assign fwd_mshr_size[2*port+:2] = s1_size_reg;

      assign seal_request[port] = s1_valid_reg & ~addr_unknown & ~amo_pending & ~data_pending &
          ~none_covered & ~all_covered & (|sb_only);

      reg [REASON_BITS-1:0] s1_reason;
      reg s1_respond;
      reg s1_use_cache;

      always @* begin
        s1_respond   = s1_valid_reg;
        s1_use_cache = 1'b0;
        if (addr_unknown) s1_reason = `HSB_LD_ADDR_UNKNOWN;
        else if (amo_pending) s1_reason = `HSB_LD_AMO_PENDING;
        else if (data_pending) s1_reason = `HSB_LD_DATA_PENDING;
        else if (!none_covered && !all_covered) s1_reason = `HSB_LD_PARTIAL;
        else if (s1_notice) s1_reason = `HSB_LD_RETRY;
        else if (all_covered) s1_reason = `HSB_LD_OK;
        else if (!s1_tag_grant_reg) s1_reason = `HSB_LD_BANK;
        else if (l1_fwd_hit[port]) begin
          s1_use_cache = l1_fwd_data_grant[port];
          s1_reason = l1_fwd_data_grant[port] ? `HSB_LD_OK : `HSB_LD_BANK;
        end else begin
          s1_respond = s1_valid_reg & ~mshr_fwd_accept[port];
          s1_reason  = `HSB_LD_NO_MSHR;
        end
      end

      reg s2_valid_reg;
      reg [ID_BITS-1:0] s2_id_reg;
      reg [REASON_BITS-1:0] s2_reason_reg;
      reg s2_use_cache_reg;
      reg [63:0] s2_forwarded_reg;
      reg [LINE_BITS-1:0] s2_line_reg;
      reg [4:0] s2_offset_reg;
      reg [1:0] s2_size_reg;

      always @(posedge clk) begin
        if (rst) s2_valid_reg <= 1'b0;
        else s2_valid_reg <= s1_respond;
        s2_id_reg <= s1_id_reg;
        s2_reason_reg <= s1_reason;
        s2_use_cache_reg <= s1_use_cache;
        s2_forwarded_reg <= forwarded;
        s2_line_reg <= s1_line;
        s2_offset_reg <= s1_addr_reg[4:0];
        s2_size_reg <= s1_size_reg;
      end

      // s2: pick the doubleword, align it and apply late notices
      // Notices are checked up to s2 only. A load in s3 may have read the line before the L1
      // dropped it, but its response reaches the core first, because the notice comes a cycle
      // after the change and hsb_snp registers it again.
      wire s2_notice = l1_notice_valid & (l1_notice_line == s2_line_reg);
      wire [`HSB_BEAT_BITS-1:0] half_line = l1_fwd_data[`HSB_BEAT_BITS*port+:`HSB_BEAT_BITS];
      wire [63:0] cache_doubleword = half_line[64*s2_offset_reg[4:3]+:64];
      wire [63:0] doubleword = s2_use_cache_reg ? cache_doubleword : s2_forwarded_reg;
      wire [63:0] aligned = (doubleword >> {s2_offset_reg[2:0], 3'b000}) & size_mask(s2_size_reg);
      wire s2_retry = (s2_reason_reg == `HSB_LD_OK) & s2_notice;
      wire [REASON_BITS-1:0] s2_reason = s2_retry ? `HSB_LD_RETRY : s2_reason_reg;

      reg s3_valid_reg;
      reg [ID_BITS-1:0] s3_id_reg;
      reg [REASON_BITS-1:0] s3_reason_reg;
      reg [63:0] s3_data_reg;

      always @(posedge clk) begin
        if (rst) s3_valid_reg <= 1'b0;
        else s3_valid_reg <= s2_valid_reg;
        s3_id_reg <= s2_id_reg;
        s3_reason_reg <= s2_reason;
        s3_data_reg <= (s2_reason == `HSB_LD_OK) ? aligned : 64'h0;
      end

      assign s_load_resp_valid[port] = s3_valid_reg;
      assign s_load_resp_id[ID_BITS*port+:ID_BITS] = s3_id_reg;
      assign s_load_resp_reason[REASON_BITS*port+:REASON_BITS] = s3_reason_reg;
      assign s_load_resp_data[64*port+:64] = s3_data_reg;
    end
  endgenerate

  // seal on partial cover by the sb
  reg seal_reg;

  always @(posedge clk) begin
    if (rst) seal_reg <= 1'b0;
    else seal_reg <= |seal_request;
  end

  assign fwd_sb_seal = seal_reg;

endmodule
