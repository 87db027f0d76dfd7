`include "hsb_defs.vh"

module hsb_cfg_formal #(
    parameter SB_ENTRIES = 16,
    parameter L1_SETS    = 64,
    parameter L1_WAYS    = 8,
    parameter EPOCH_BITS = 2
) (
    input wire clk,
    input wire rst,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire sb_old_epoch,
    input wire l1_walk_walked,
    input wire l1_walk_done,
    input wire mshr_err,
    input wire snp_err,
    input wire l1_err
);

  wire s_apb_pready;
  wire s_apb_pslverr;
  wire [EPOCH_BITS-1:0] cfg_epoch;

  hsb_cfg #(
      .SB_ENTRIES  (SB_ENTRIES),
      .SQ_ENTRIES  (32),
      .LOAD_PORTS  (1),
      .COMMIT_WIDTH(1),
      .L1_SETS     (L1_SETS),
      .L1_WAYS     (L1_WAYS),
      .MSHRS       (8),
      .GROUP_LINES (8),
      .EPOCH_BITS  (EPOCH_BITS)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (4'hf),
      .s_apb_pprot   (3'd0),
      .s_apb_pready  (s_apb_pready),
      .s_apb_prdata  (),
      .s_apb_pslverr (s_apb_pslverr),
      .cfg_mode      (),
      .cfg_narrow    (),
      .cfg_drain_timer(),
      .cfg_watermark (),
      .cfg_way_enable(),
      .cfg_fill_enable(),
      .cfg_rank_bits (),
      .cfg_epoch     (cfg_epoch),
      .cfg_seal_req  (),
      .cfg_lock_hold (),
      .cfg_walk_valid(),
      .cfg_walk_way  (),
      .cfg_old_epoch (),
      .sb_old_epoch  (sb_old_epoch),
      .l1_walk_walked(l1_walk_walked),
      .l1_walk_done  (l1_walk_done),
      .sq_ev_commit  (1'b0),
      .sb_ev_merge   (1'b0),
      .l1_ev_write   (3'd0),
      .l1_ev_lock    (1'b0),
      .grp_ev_group  (1'b0),
      .snp_ev_park   (1'b0),
      .snp_ev_nack   (1'b0),
      .mshr_err      (mshr_err),
      .snp_err       (snp_err),
      .l1_err        (l1_err)
  );

  // registers that only firmware writes change
  wire [63:0] written = {
    dut.mode_reg,
    dut.drain_timer_reg,
    dut.watermark_reg,
    dut.way_enable_reg,
    dut.rank_cap_reg,
    dut.rank_target_reg,
    dut.epoch_reg,
    dut.walk_way_reg,
    dut.cap_written_reg
  };
  wire [4:0] progress = {
    dut.busy_reg, dut.drained_reg, dut.walked_reg, dut.change_done_reg, dut.narrow_reg
  };

  reg started_reg = 1'b0;
  reg refused_reg;
  reg [63:0] written_reg;
  reg [4:0] progress_reg;
  reg drained_reg;
  reg walk_end_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    refused_reg <= !rst && s_apb_pslverr && s_apb_pwrite;
    written_reg <= written;
    progress_reg <= progress;
    drained_reg <= dut.drained;
    walk_end_reg <= dut.change_end || (dut.busy && dut.walk_valid_reg && l1_walk_walked);
  end

  // apb side: setup before access, held through it
  reg setup_reg;
  reg [44:0] request_reg;
  always @(posedge clk) begin
    setup_reg <= !rst && s_apb_psel && !s_apb_penable;
    request_reg <= {s_apb_pwrite, s_apb_paddr, s_apb_pwdata};
  end

  always @* begin
    if (!started_reg) assume (rst);
    assume (!s_apb_penable || s_apb_psel);
    if (started_reg) begin
      assume (!(s_apb_psel && s_apb_penable) || setup_reg);
      assume (!setup_reg || s_apb_psel && s_apb_penable);
      assume (!setup_reg || {s_apb_pwrite, s_apb_paddr, s_apb_pwdata} == request_reg);
    end
  end

  // a refused write changes no register, and a change in progress goes on by itself only
  always @* begin
    if (!rst && started_reg && refused_reg) begin
      cfg_refused_written : assert (written == written_reg);
      cfg_refused_progress : assert (progress == progress_reg || drained_reg || walk_end_reg);
      cfg_refused_seal : assert (!dut.seal_req_reg);
    end
  end

  // The epoch advances only after a cycle without entries of the epoch before it. The SB
  // leaves reset empty, which stands for that cycle before the first change.
  reg [EPOCH_BITS-1:0] epoch_last_reg;
  reg drain_seen_reg;
  wire advance = cfg_epoch != epoch_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      epoch_last_reg <= {EPOCH_BITS{1'b0}};
      drain_seen_reg <= 1'b1;
    end else begin
      epoch_last_reg <= cfg_epoch;
      drain_seen_reg <= (drain_seen_reg && !advance) || !sb_old_epoch;
    end
  end

  always @* begin
    if (!rst && started_reg) cfg_epoch_drained : assert (!advance || drain_seen_reg);
  end

endmodule
