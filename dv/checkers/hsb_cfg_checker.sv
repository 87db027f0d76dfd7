`include "hsb_defs.vh"

module hsb_cfg_checker #(
    parameter SB_ENTRIES      = 32,
    parameter L1_WAYS         = 8,
    parameter EPOCH_BITS      = 2,
    parameter RANK_BITS_RESET = 10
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
    input logic [         L1_WAYS-1:0] cfg_fill_enable,
    input logic [                 3:0] cfg_rank_bits,
    input logic [      EPOCH_BITS-1:0] cfg_epoch,
    input logic                        cfg_seal_req,
    input logic                        cfg_lock_hold,
    input logic                        cfg_walk_valid,
    input logic [ $clog2(L1_WAYS)-1:0] cfg_walk_way,
    input logic                        cfg_old_epoch,
    input logic                        sb_old_epoch,
    input logic                        l1_walk_walked,
    input logic                        l1_walk_done,

    input logic busy,
    input logic change_done_reg,
    input logic change_start,
    input logic [3:0] rank_target_reg,
    input logic ways_dropped_many,
    input logic drained_reg,
    input logic walked_reg,
    input logic cap_written_reg,
    input logic [L1_WAYS+8+$clog2(L1_WAYS)-1:0] change_target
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
      cfg_drain_timer
  ) && $stable(
      cfg_watermark
  ) && $stable(
      cfg_epoch
  ) && !cfg_seal_req)
  else $error("hsb_cfg: refused write changed the configuration");

  // including the recorded target of a change, which a change in progress keeps
  assert property (@(posedge clk) disable iff (rst) write_refused |=> $stable(change_target))
  else $error("hsb_cfg: refused write changed the recorded change");

  assert property (@(posedge clk) disable iff (rst) write_refused && !busy |=> $stable(
      cfg_narrow
  ) && $stable(
      cfg_way_enable
  ) && $stable(
      cfg_rank_bits
  ) && !busy)
  else $error("hsb_cfg: refused write changed the way mask, modulus or narrow mode");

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

  // one change at a time
  assert property (@(posedge clk) disable iff (rst) change_start |-> write_done && !busy)
  else $error("hsb_cfg: change started while one is busy");

  assert property (@(posedge clk) disable iff (rst)
      access && s_apb_pwrite && busy && (s_apb_paddr == `HSB_REG_WAY_ENABLE ||
      s_apb_paddr == `HSB_REG_RANK_CAP) |-> s_apb_pslverr)
  else $error("hsb_cfg: change write accepted while busy");

  assert property (@(posedge clk) disable iff (rst) change_start |=> busy && !change_done_reg)
  else $error("hsb_cfg: busy not set after a change write");

  assert property (@(posedge clk) disable iff (rst) !(busy && change_done_reg))
  else $error("hsb_cfg: busy and done together");

  assert property (@(posedge clk) disable iff (rst) busy && !change_start |=> busy || change_done_reg)
  else $error("hsb_cfg: change ended without done");

  assert property (@(posedge clk) disable iff (rst)
      change_done_reg && !change_start |=> change_done_reg)
  else $error("hsb_cfg: done cleared without a new change");

  // lock hold covers the whole change
  assert property (@(posedge clk) disable iff (rst) cfg_lock_hold == busy)
  else $error("hsb_cfg: lock hold differs from busy");

  // epoch advances by one per change, with the seal pulse
  assert property (@(posedge clk) disable iff (rst) change_start |=> cfg_epoch == $past(
      cfg_epoch
  ) + 1'b1 && cfg_seal_req)
  else $error("hsb_cfg: epoch did not advance by one at a change");

  assert property (@(posedge clk) disable iff (rst) !change_start |=> $stable(cfg_epoch))
  else $error("hsb_cfg: epoch moved outside a change");

  // Mask and modulus move only once the old epoch has drained. The first cycle after reset is
  // left out, because after a one-cycle reset the past values are those from before the reset.
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && (!$stable(
      cfg_way_enable
  ) || !$stable(
      cfg_rank_bits
  )) |-> $past(
      busy && !sb_old_epoch
  ))
  else $error("hsb_cfg: way mask or modulus changed before the old epoch drained");

  assert property (@(posedge clk) disable iff (rst) busy && sb_old_epoch |=> $stable(
      cfg_way_enable
  ) && $stable(
      cfg_rank_bits
  ))
  else $error("hsb_cfg: way mask or modulus changed while old entries remain");

  // the block leaves reset in narrow mode
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && $rose(
      cfg_narrow
  ) |-> $past(
      change_start
  ))
  else $error("hsb_cfg: narrow mode entered outside a change start");

  assert property (@(posedge clk) disable iff (rst) $past(
      rst
  ) |-> cfg_narrow && cfg_way_enable == '1 && cfg_rank_bits == RANK_BITS_RESET)
  else $error("hsb_cfg: narrow mode, way mask or modulus not at its reset value after reset");

  assert property (@(posedge clk) disable iff (rst) $fell(
      cfg_narrow
  ) |-> $past(
      write_done && s_apb_paddr == `HSB_REG_CONTROL && s_apb_pwdata[0]
  ))
  else $error("hsb_cfg: narrow mode left without a commit");

  // walk handshake
  assert property (@(posedge clk) disable iff (rst) cfg_walk_valid |-> busy)
  else $error("hsb_cfg: walk outside a change");

  assert property (@(posedge clk) disable iff (rst) l1_walk_done |-> cfg_walk_valid)
  else $error("hsb_cfg: walk done without a walk");

  assert property (@(posedge clk) disable iff (rst)
      cfg_walk_valid && !l1_walk_done |=> cfg_walk_valid && $stable(
      cfg_walk_way
  ))
  else $error("hsb_cfg: walk request dropped before done");

  assert property (@(posedge clk) disable iff (rst) l1_walk_done |=> !cfg_walk_valid && !busy)
  else $error("hsb_cfg: walk request held after done");

  // the walk runs from the cycle after the write, beside the drain
  assert property (@(posedge clk) disable iff (rst)
      change_start && s_apb_paddr == `HSB_REG_WAY_ENABLE &&
      (cfg_way_enable & ~s_apb_pwdata[L1_WAYS-1:0]) != '0 |=> cfg_walk_valid)
  else $error("hsb_cfg: walk not started in the cycle after the write");

  // done only once the old epoch has drained and the walk has finished
  assert property (@(posedge clk) disable iff (rst) $rose(
      change_done_reg
  ) |-> $past(
      drained_reg && (walked_reg || l1_walk_done) && !sb_old_epoch
  ))
  else $error("hsb_cfg: change done before the drain and the walk");

  assert property (@(posedge clk) disable iff (rst) cfg_old_epoch == (busy && !drained_reg))
  else $error("hsb_cfg: old-epoch flag differs from the drain state");

  assert property (@(posedge clk) disable iff (rst) change_start |=> !drained_reg)
  else $error("hsb_cfg: drained flag not cleared at a change");

  // commit only after a cap write since reset
  assert property (@(posedge clk) disable iff (rst)
      access && s_apb_pwrite && s_apb_paddr == `HSB_REG_CONTROL && s_apb_pwdata[0] &&
      !cap_written_reg |-> s_apb_pslverr)
  else $error("hsb_cfg: commit accepted before a cap write");

  assert property (@(posedge clk) disable iff (rst) cfg_walk_valid |-> !cfg_fill_enable[cfg_walk_way])
  else $error("hsb_cfg: walked way still open to fills");

  assert property (@(posedge clk) disable iff (rst)
      cfg_walk_valid && !cfg_old_epoch |-> !cfg_way_enable[cfg_walk_way])
  else $error("hsb_cfg: walked way still enabled after the drain");

  c_write_refused :
  cover property (@(posedge clk) disable iff (rst) write_refused);
  c_way_write_refused_many :
  cover property (@(posedge clk) disable iff (rst)
      write_refused && s_apb_paddr == `HSB_REG_WAY_ENABLE && ways_dropped_many && !busy);
  c_change_seals :
  cover property (@(posedge clk) disable iff (rst) write_done ##1 cfg_seal_req);
  c_change_old_epoch :
  cover property (@(posedge clk) disable iff (rst) busy && sb_old_epoch);
  c_shrink_old_epoch :
  cover property (@(posedge clk) disable iff (rst)
      busy && sb_old_epoch && rank_target_reg < cfg_rank_bits);
  c_walk_done :
  cover property (@(posedge clk) disable iff (rst) l1_walk_done);
  c_commit_before_cap :
  cover property (@(posedge clk) disable iff (rst)
      write_refused && s_apb_paddr == `HSB_REG_CONTROL && !cap_written_reg && !busy);
  c_walked_before_drained :
  cover property (@(posedge clk) disable iff (rst) busy && walked_reg && !drained_reg);
  c_drained_before_walked :
  cover property (@(posedge clk) disable iff (rst) busy && drained_reg && !walked_reg);

  // the epoch advances only after a cycle without entries of the epoch before it
  logic [EPOCH_BITS-1:0] epoch_last_reg;
  logic                  drain_seen_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      epoch_last_reg <= '0;
      drain_seen_reg <= 1'b1;
    end else begin
      epoch_last_reg <= cfg_epoch;
      drain_seen_reg <= (drain_seen_reg && cfg_epoch == epoch_last_reg) || !sb_old_epoch;
    end
  end

  a_epoch_after_drain :
  assert property (@(posedge clk) disable iff (rst) cfg_epoch != epoch_last_reg |-> drain_seen_reg)
  else $error("hsb_cfg: the epoch advanced before the entries of the epoch before it left");

endmodule

bind hsb_cfg hsb_cfg_checker #(
    .SB_ENTRIES     (SB_ENTRIES),
    .L1_WAYS        (L1_WAYS),
    .EPOCH_BITS     (EPOCH_BITS),
    .RANK_BITS_RESET(RANK_CAP_MAX)
) u_cfg_checker (
    .clk              (clk),
    .rst              (rst),
    .s_apb_psel       (s_apb_psel),
    .s_apb_penable    (s_apb_penable),
    .s_apb_pwrite     (s_apb_pwrite),
    .s_apb_paddr      (s_apb_paddr),
    .s_apb_pwdata     (s_apb_pwdata),
    .s_apb_pready     (s_apb_pready),
    .s_apb_prdata     (s_apb_prdata),
    .s_apb_pslverr    (s_apb_pslverr),
    .cfg_mode         (cfg_mode),
    .cfg_narrow       (cfg_narrow),
    .cfg_drain_timer  (cfg_drain_timer),
    .cfg_watermark    (cfg_watermark),
    .cfg_way_enable   (cfg_way_enable),
    .cfg_fill_enable  (cfg_fill_enable),
    .cfg_rank_bits    (cfg_rank_bits),
    .cfg_epoch        (cfg_epoch),
    .cfg_seal_req     (cfg_seal_req),
    .cfg_lock_hold    (cfg_lock_hold),
    .cfg_walk_valid   (cfg_walk_valid),
    .cfg_walk_way     (cfg_walk_way),
    .cfg_old_epoch    (cfg_old_epoch),
    .sb_old_epoch     (sb_old_epoch),
    .l1_walk_walked   (l1_walk_walked),
    .l1_walk_done     (l1_walk_done),
    .busy             (busy),
    .change_done_reg  (change_done_reg),
    .change_start     (change_start),
    .rank_target_reg  (rank_target_reg),
    .ways_dropped_many(ways_dropped_many),
    .drained_reg      (drained_reg),
    .walked_reg       (walked_reg),
    .cap_written_reg  (cap_written_reg),
    .change_target    ({way_enable_reg, rank_cap_reg, rank_target_reg, walk_way_reg})
);
