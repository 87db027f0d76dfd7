`include "hsb_defs.vh"

module hsb_sb_formal #(
    parameter SB_ENTRIES   = 4,
    parameter COMMIT_WIDTH = 2,
    parameter GROUP_LINES  = 3,
    parameter EPOCH_BITS   = 2,
    parameter RANK_LIMIT   = 2,
    parameter LINE_BITS    = 3,
    parameter CHECK        = 0
) (
    input wire clk,
    input wire rst,
    input wire [1:0] cfg_mode,
    input wire cfg_narrow,
    input wire [1:0] cfg_drain_timer,
    input wire [$clog2(SB_ENTRIES):0] cfg_watermark,
    input wire [3:0] cfg_rank_bits,
    input wire [EPOCH_BITS-1:0] cfg_epoch,
    input wire cfg_seal_req,
    input wire [COMMIT_WIDTH-1:0] sq_sb_valid,
    input wire [2*COMMIT_WIDTH-1:0] sq_sb_kind,
    input wire [4*COMMIT_WIDTH-1:0] sq_sb_amo_op,
    input wire [LINE_BITS*COMMIT_WIDTH-1:0] sq_sb_line,
    input wire fwd_sb_seal,
    input wire grp_sb_merge_valid,
    input wire [$clog2(SB_ENTRIES)-1:0] grp_sb_merge_index,
    input wire grp_sb_done
);

  localparam N = SB_ENTRIES;
  localparam IDX_BITS = $clog2(SB_ENTRIES);
  localparam COUNT_BITS = $clog2(GROUP_LINES + 1);

  // lines from a small address space, byte offset and data fixed
  reg [48*COMMIT_WIDTH-1:0] sq_sb_addr;
  integer lane;
  always @* begin
    sq_sb_addr = 0;
    for (lane = 0; lane < COMMIT_WIDTH; lane = lane + 1)
      sq_sb_addr[48*lane+6+:LINE_BITS] = sq_sb_line[LINE_BITS*lane+:LINE_BITS];
  end

  wire [COMMIT_WIDTH-1:0] sb_sq_ready;
  wire sb_grp_valid;
  wire [1:0] sb_grp_kind;
  wire [IDX_BITS-1:0] sb_grp_head;
  wire [COUNT_BITS-1:0] sb_grp_count;
  wire [EPOCH_BITS-1:0] sb_grp_epoch;
  wire [N*42-1:0] sb_entry_line;
  wire sb_old_epoch;
  wire [COMMIT_WIDTH-1:0] sb_ev_merge;

  hsb_sb #(
      .SB_ENTRIES  (SB_ENTRIES),
      .COMMIT_WIDTH(COMMIT_WIDTH),
      .LOAD_PORTS  (1),
      .GROUP_LINES (GROUP_LINES),
      .EPOCH_BITS  (EPOCH_BITS)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .cfg_mode          (cfg_mode),
      .cfg_narrow        (cfg_narrow),
      .cfg_drain_timer   ({14'd0, cfg_drain_timer}),
      .cfg_watermark     (cfg_watermark),
      .cfg_rank_bits     (cfg_rank_bits),
      .cfg_epoch         (cfg_epoch),
      .cfg_seal_req      (cfg_seal_req),
      .sq_sb_valid       (sq_sb_valid),
      .sq_sb_kind        (sq_sb_kind),
      .sq_sb_amo_op      (sq_sb_amo_op),
      .sq_sb_addr        (sq_sb_addr),
      .sq_sb_size        ({COMMIT_WIDTH{2'd3}}),
      .sq_sb_data        ({COMMIT_WIDTH{64'd0}}),
      .sb_sq_ready       (sb_sq_ready),
      .fwd_sb_valid      (1'b0),
      .fwd_sb_addr       (48'd0),
      .fwd_sb_size       (2'd0),
      .sb_fwd_mask       (),
      .sb_fwd_data       (),
      .sb_fwd_amo_pending(),
      .fwd_sb_seal       (fwd_sb_seal),
      .sb_grp_valid      (sb_grp_valid),
      .sb_grp_kind       (sb_grp_kind),
      .sb_grp_head       (sb_grp_head),
      .sb_grp_count      (sb_grp_count),
      .sb_grp_epoch      (sb_grp_epoch),
      .sb_grp_next_valid (),
      .sb_grp_next_head  (),
      .sb_grp_next_count (),
      .sb_grp_amo_op     (),
      .sb_grp_amo_offset (),
      .sb_grp_amo_size   (),
      .sb_grp_amo_operand(),
      .sb_entry_line     (sb_entry_line),
      .sb_entry_full     (),
      .grp_sb_merge_valid(grp_sb_merge_valid),
      .grp_sb_merge_index(grp_sb_merge_index),
      .grp_sb_merge_data (512'd0),
      .grp_sb_read_index ({4 * IDX_BITS{1'b0}}),
      .sb_grp_read_data  (),
      .grp_sb_done       (grp_sb_done),
      .sb_old_epoch      (sb_old_epoch),
      .sb_ev_merge       (sb_ev_merge)
  );

  // environment history
  reg [EPOCH_BITS-1:0] epoch_reg;
  reg narrow_reg;
  reg [3:0] rank_bits_reg;
  reg old_epoch_reg;
  reg amo_reg;
  reg [COMMIT_WIDTH-1:0] accepted_reg;
  reg [IDX_BITS:0] held_reg;
  reg [4*(1<<EPOCH_BITS)-1:0] epoch_rank_bits;
  reg started_reg = 1'b0;

  wire [COMMIT_WIDTH-1:0] accept = sq_sb_valid & sb_sq_ready;
  wire head_group = sb_grp_valid && sb_grp_kind == `HSB_ITEM_GROUP;
  wire [IDX_BITS:0] freed = !grp_sb_done ? 0 : head_group ? sb_grp_count : 1;
  wire [IDX_BITS:0] created = $countones(accepted_reg) - $countones(sb_ev_merge);

  reg [COMMIT_WIDTH-1:0] amo_lane;
  always @* begin
    for (lane = 0; lane < COMMIT_WIDTH; lane = lane + 1)
      amo_lane[lane] = sq_sb_kind[2*lane+:2] == `HSB_KIND_AMO;
  end

  always @(posedge clk) begin
    started_reg <= 1'b1;
    epoch_reg <= cfg_epoch;
    narrow_reg <= cfg_narrow;
    rank_bits_reg <= cfg_rank_bits;
    old_epoch_reg <= sb_old_epoch;
    if (rst) begin
      amo_reg <= 1'b0;
      accepted_reg <= 0;
      held_reg <= 0;
      epoch_rank_bits <= 0;
    end else begin
      if (|(accept & amo_lane)) amo_reg <= 1'b1;
      else if (grp_sb_done && sb_grp_kind == `HSB_ITEM_AMO) amo_reg <= 1'b0;
      accepted_reg <= accept;
      held_reg <= held_reg + created - freed;
      if (!cfg_narrow) epoch_rank_bits[4*cfg_epoch+:4] <= cfg_rank_bits;
    end
  end

  // sq side
  always @* begin
    if (!started_reg) assume (rst);
    if (COMMIT_WIDTH > 1) assume (!sq_sb_valid[COMMIT_WIDTH-1] || sq_sb_valid[0]);
    for (lane = 0; lane < COMMIT_WIDTH; lane = lane + 1)
      assume (sq_sb_kind[2*lane+:2] != 2'd3);
    assume (!(amo_reg && |sq_sb_valid));
    if (COMMIT_WIDTH > 1) assume (!(sq_sb_valid[0] && amo_lane[0] && sq_sb_valid[1]));
  end

  // sequencer side
  wire [IDX_BITS-1:0] merge_offset = grp_sb_merge_index - sb_grp_head;
  always @* begin
    assume (!grp_sb_done || sb_grp_valid);
    assume (!grp_sb_merge_valid || sb_grp_valid && sb_grp_kind != `HSB_ITEM_FENCE &&
            {1'b0, merge_offset} < sb_grp_count);
  end

  // configuration side
  always @* begin
    assume (cfg_mode != 2'd3);
    assume (cfg_rank_bits <= RANK_LIMIT);
    if (started_reg && !rst) begin
      assume (cfg_epoch == epoch_reg || cfg_epoch == epoch_reg + 1'b1);
      assume (cfg_epoch == epoch_reg || !old_epoch_reg && cfg_seal_req);
      assume (!cfg_narrow || narrow_reg || cfg_epoch != epoch_reg);
      assume (cfg_rank_bits == rank_bits_reg || cfg_narrow && narrow_reg);
    end
  end

  // head group contents
  reg rank_clash;
  reg entries_wrong;
  reg [IDX_BITS-1:0] index_a;
  reg [IDX_BITS-1:0] index_b;
  reg [14:0] rank_mask;
  integer a;
  integer b;
  always @* begin
    rank_clash = 1'b0;
    entries_wrong = 1'b0;
    rank_mask = ~(15'h7fff << epoch_rank_bits[4*sb_grp_epoch+:4]);
    for (a = 0; a < GROUP_LINES; a = a + 1) begin
      index_a = sb_grp_head + a[IDX_BITS-1:0];
      if (a < sb_grp_count) begin
        if (!dut.valid_reg[index_a] || !dut.sealed_reg[index_a] ||
            dut.kind_reg[index_a*2+:2] != `HSB_ITEM_GROUP ||
            dut.epoch_reg[index_a*EPOCH_BITS+:EPOCH_BITS] != sb_grp_epoch)
          entries_wrong = 1'b1;
        for (b = a + 1; b < GROUP_LINES; b = b + 1) begin
          index_b = sb_grp_head + b[IDX_BITS-1:0];
          if (b < sb_grp_count &&
              ((sb_entry_line[index_a*42+:15] ^ sb_entry_line[index_b*42+:15]) & rank_mask) == 0)
            rank_clash = 1'b1;
        end
      end
    end
  end

  // live epochs
  reg epoch_stray;
  reg [EPOCH_BITS-1:0] entry_epoch;
  always @* begin
    epoch_stray = 1'b0;
    for (a = 0; a < N; a = a + 1) begin
      entry_epoch = dut.epoch_reg[a*EPOCH_BITS+:EPOCH_BITS];
      if (dut.valid_reg[a] && entry_epoch != cfg_epoch && entry_epoch != cfg_epoch - 1'b1)
        epoch_stray = 1'b1;
    end
  end

  // one property a run, because together they take longer than apart
  localparam CHECK_RANK = 0;
  localparam CHECK_SIZE = 1;
  localparam CHECK_EPOCH = 2;
  localparam CHECK_HELD = 3;
  localparam CHECK_LIVE = 4;

  always @* begin
    if (!rst) begin
      if (CHECK == CHECK_RANK) sb_rank : assert (!(head_group && rank_clash));
      if (CHECK == CHECK_SIZE)
        sb_size : assert (!head_group || sb_grp_count >= 1 && sb_grp_count <= GROUP_LINES);
      if (CHECK == CHECK_EPOCH) sb_epoch : assert (!(head_group && entries_wrong));
      if (CHECK == CHECK_HELD) sb_held : assert (held_reg == $countones(dut.valid_reg));
      if (CHECK == CHECK_LIVE) sb_live_epochs : assert (!epoch_stray);
    end
  end

endmodule
