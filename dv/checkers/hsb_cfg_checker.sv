`include "hsb_defs.vh"

module hsb_cfg_checker #(
    parameter SB_ENTRIES = 32,
    parameter L1_WAYS    = 8,
    parameter EPOCH_BITS = 2
) (
    input logic clk,
    input logic rst,

    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic        s_apb_pready,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pslverr,

    input logic [                 1:0] cfg_mode,
    input logic                        cfg_narrow,
    input logic [                15:0] cfg_drain_timer,
    input logic [$clog2(SB_ENTRIES):0] cfg_watermark,
    input logic [         L1_WAYS-1:0] cfg_way_enable,
    input logic [                 3:0] cfg_rank_bits,
    input logic [      EPOCH_BITS-1:0] cfg_epoch,
    input logic                        cfg_seal_req
);

  logic setup;
  logic access;
  logic write_done;
  logic write_refused;

  assign setup = s_apb_psel && !s_apb_penable;
  assign access = s_apb_psel && s_apb_penable;
  assign write_done = access && s_apb_pready && s_apb_pwrite && !s_apb_pslverr;
  assign write_refused = access && s_apb_pready && s_apb_pwrite && s_apb_pslverr;

  // apb protocol
  assert property (@(posedge clk) disable iff (rst) access |-> $past(
      setup
  ) || $past(
      access && !s_apb_pready
  ))
  else $error("hsb_cfg: access phase without a setup phase");

  assert property (@(posedge clk) disable iff (rst) setup |=> access)
  else $error("hsb_cfg: setup phase not followed by an access phase");

  assert property (@(posedge clk) disable iff (rst) access |-> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && (!s_apb_pwrite || $stable(
      s_apb_pwdata
  )))
  else $error("hsb_cfg: address or write data changed during the access");

  assert property (@(posedge clk) disable iff (rst) access |-> s_apb_pready)
  else $error("hsb_cfg: access not completed in its first access cycle");

  assert property (@(posedge clk) s_apb_pslverr |-> access && s_apb_pready)
  else $error("hsb_cfg: pslverr outside a completing access");

  assert property (@(posedge clk) disable iff (rst)
      access && !s_apb_pwrite && s_apb_pslverr |-> s_apb_prdata == 32'd0)
  else $error("hsb_cfg: failed read returned data");

  // refused writes change nothing
  assert property (@(posedge clk) disable iff (rst) write_refused |=> $stable(
      cfg_mode
  ) && $stable(
      cfg_narrow
  ) && $stable(
      cfg_drain_timer
  ) && $stable(
      cfg_watermark
  ) && $stable(
      cfg_way_enable
  ) && $stable(
      cfg_rank_bits
  ) && !cfg_seal_req)
  else $error("hsb_cfg: refused write changed the configuration");

  assert property (@(posedge clk) disable iff (rst)
      write_refused && s_apb_paddr == `HSB_REG_MODE |=> $stable(
      cfg_mode
  ))
  else $error("hsb_cfg: refused mode write changed the mode");

  assert property (@(posedge clk) disable iff (rst) cfg_mode != 2'd3)
  else $error("hsb_cfg: reserved mode");

  // configuration outputs
  assert property (@(posedge clk) disable iff (rst) !write_done |=> !cfg_seal_req)
  else $error("hsb_cfg: seal request without a write");

  assert property (@(posedge clk) disable iff (rst) !cfg_narrow |=> !cfg_narrow)
  else $error("hsb_cfg: narrow mode entered outside reset");

  assert property (@(posedge clk) disable iff (rst)
      !(write_done && s_apb_paddr == `HSB_REG_WAY_ENABLE))
  else $error("hsb_cfg: way enable write accepted");

  assert property (@(posedge clk) disable iff (rst) cfg_epoch == '0)
  else $error("hsb_cfg: epoch moved");

  cover property (@(posedge clk) disable iff (rst) write_refused);
  cover property (@(posedge clk) disable iff (rst) write_done ##1 cfg_seal_req);

endmodule

bind hsb_cfg hsb_cfg_checker #(
    .SB_ENTRIES(SB_ENTRIES),
    .L1_WAYS   (L1_WAYS),
    .EPOCH_BITS(EPOCH_BITS)
) u_cfg_checker (
    .clk            (clk),
    .rst            (rst),
    .s_apb_psel     (s_apb_psel),
    .s_apb_penable  (s_apb_penable),
    .s_apb_pwrite   (s_apb_pwrite),
    .s_apb_paddr    (s_apb_paddr),
    .s_apb_pwdata   (s_apb_pwdata),
    .s_apb_pready   (s_apb_pready),
    .s_apb_prdata   (s_apb_prdata),
    .s_apb_pslverr  (s_apb_pslverr),
    .cfg_mode       (cfg_mode),
    .cfg_narrow     (cfg_narrow),
    .cfg_drain_timer(cfg_drain_timer),
    .cfg_watermark  (cfg_watermark),
    .cfg_way_enable (cfg_way_enable),
    .cfg_rank_bits  (cfg_rank_bits),
    .cfg_epoch      (cfg_epoch),
    .cfg_seal_req   (cfg_seal_req)
);
