`include "hsb_defs.vh"

module hsb_cfg #(
    parameter SB_ENTRIES   = 32,
    parameter SQ_ENTRIES   = 64,
    parameter LOAD_PORTS   = 2,
    parameter COMMIT_WIDTH = 2,
    parameter L1_SETS      = 128,
    parameter L1_WAYS      = 8,
    parameter MSHRS        = 16,
    parameter GROUP_LINES  = 16,
    parameter EPOCH_BITS   = 2
) (
    input wire clk,
    input wire rst,

    // apb registers
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    // pstrb and pprot are ignored, every write writes the whole register
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,

    // configuration
    output wire [                 1:0] cfg_mode,
    output wire                        cfg_narrow,
    output wire [                15:0] cfg_drain_timer,
    output wire [$clog2(SB_ENTRIES):0] cfg_watermark,
    output wire [         L1_WAYS-1:0] cfg_way_enable,
    output wire [         L1_WAYS-1:0] cfg_fill_enable,
    output wire [                 3:0] cfg_rank_bits,
    output wire [      EPOCH_BITS-1:0] cfg_epoch,
    output wire                        cfg_seal_req,
    output wire                        cfg_lock_hold,
    output wire                        cfg_walk_valid,
    output wire [ $clog2(L1_WAYS)-1:0] cfg_walk_way,
    output wire                        cfg_old_epoch,

    // change progress
    input wire sb_old_epoch,
    input wire l1_walk_walked,
    input wire l1_walk_done,

    // events and errors
    input wire [COMMIT_WIDTH-1:0] sq_ev_commit,
    input wire [COMMIT_WIDTH-1:0] sb_ev_merge,
    input wire [             2:0] l1_ev_write,
    input wire                    l1_ev_lock,
    input wire                    grp_ev_group,
    input wire                    snp_ev_park,
    input wire                    snp_ev_nack,
    input wire                    mshr_err,
    input wire                    snp_err,
    input wire                    l1_err
);

  localparam WATERMARK_BITS = $clog2(SB_ENTRIES) + 1;
  localparam SET_LOG = $clog2(L1_SETS);
  localparam RANK_LOG_MAX = $clog2(L1_SETS * L1_WAYS);
  localparam [3:0] RANK_CAP_MIN = 4'd4;
  localparam COUNTERS = 7;
  localparam LANE_COUNT_BITS = $clog2(COMMIT_WIDTH + 1);
  localparam WAY_COUNT_BITS = $clog2(L1_WAYS + 1);

  localparam [1:0] MODE_RESET = `HSB_MODE_GROUPS;
  localparam [15:0] DRAIN_TIMER_RESET = 16'd64;
  localparam WATERMARK_DEFAULT = SB_ENTRIES * 3 / 4;
  localparam [WATERMARK_BITS-1:0] WATERMARK_RESET = WATERMARK_DEFAULT[WATERMARK_BITS-1:0];
  localparam [3:0] RANK_CAP_MAX = RANK_LOG_MAX[3:0];

  // build fields
  localparam SQ_LOG = $clog2(SQ_ENTRIES);
  localparam SB_LOG = $clog2(SB_ENTRIES);
  localparam MSHR_LOG = $clog2(MSHRS);
  localparam GROUP_LOG = $clog2(GROUP_LINES);
  localparam [31:0] BUILD_VALUE = (GROUP_LOG << 28) | (MSHR_LOG << 24) | (L1_WAYS << 20) |
      (SET_LOG << 16) | (COMMIT_WIDTH << 14) | (LOAD_PORTS << 12) | (SB_LOG << 6) | SQ_LOG;

  // counter order
  localparam CNT_COMMIT = 0;
  localparam CNT_MERGE = 1;
  localparam CNT_WRITE = 2;
  localparam CNT_GROUP = 3;
  localparam CNT_LOCK = 4;
  localparam CNT_PARK = 5;
  localparam CNT_NACK = 6;

  localparam STATUS_ERROR = 3;
  localparam WAY_BITS = $clog2(L1_WAYS);

  integer lane;
  integer index;

  reg [1:0] mode_reg;
  reg narrow_reg;
  reg [15:0] drain_timer_reg;
  reg [WATERMARK_BITS-1:0] watermark_reg;
  reg [L1_WAYS-1:0] way_enable_reg;
  reg [3:0] rank_cap_reg;
  reg [3:0] rank_bits_reg;
  reg [L1_WAYS-1:0] way_active_reg;
  reg [EPOCH_BITS-1:0] epoch_reg;
  reg busy_reg;
  reg drained_reg;
  reg walked_reg;
  reg change_done_reg;
  reg cap_written_reg;
  reg walk_valid_reg;
  reg [WAY_BITS-1:0] walk_way_reg;
  reg error_reg;
  reg seal_req_reg;
  reg [31:0] counter_reg[0:COUNTERS-1];

  // largest power of two of enabled ways, times the sets
  function automatic [3:0] natural_rank;
    input [L1_WAYS-1:0] enable;
    reg [WAY_COUNT_BITS-1:0] count;
    integer bit_index;
    begin
      count = 0;
      for (bit_index = 0; bit_index < L1_WAYS; bit_index = bit_index + 1)
      count = count + {{(WAY_COUNT_BITS - 1) {1'b0}}, enable[bit_index]};
      natural_rank = SET_LOG[3:0];
      for (bit_index = 1; (1 << bit_index) <= L1_WAYS; bit_index = bit_index + 1) begin
        if (count >= (1 << bit_index)) natural_rank = SET_LOG[3:0] + bit_index[3:0];
      end
    end
  endfunction

  function automatic [WAY_BITS-1:0] way_index;
    input [L1_WAYS-1:0] onehot;
    integer bit_index;
    begin
      way_index = {WAY_BITS{1'b0}};
      for (bit_index = 0; bit_index < L1_WAYS; bit_index = bit_index + 1)
      if (onehot[bit_index]) way_index = way_index | bit_index[WAY_BITS-1:0];
    end
  endfunction

  wire busy = busy_reg;
  wire [L1_WAYS-1:0] way_write_value = s_apb_pwdata[L1_WAYS-1:0];
  wire [L1_WAYS-1:0] way_dropped = way_enable_reg & ~way_write_value;
  wire ways_dropped_many = (way_dropped & (way_dropped - 1'b1)) != {L1_WAYS{1'b0}};

  // access decode
  wire access;
  wire write;
  reg mapped;
  reg read_only;
  reg refused;
  reg [31:0] read_data;

  assign access = s_apb_psel && s_apb_penable && !rst;
  assign write  = access && s_apb_pwrite;

  always @(*) begin
    mapped    = 1'b1;
    read_only = 1'b0;
    refused   = 1'b0;
    read_data = 32'd0;
    case (s_apb_paddr)
      `HSB_REG_ID: begin
        read_only = 1'b1;
        read_data = `HSB_ID_VALUE;
      end
      `HSB_REG_BUILD: begin
        read_only = 1'b1;
        read_data = BUILD_VALUE;
      end
      `HSB_REG_MODE: begin
        refused   = s_apb_pwdata[1:0] == 2'd3;
        read_data = {30'd0, mode_reg};
      end
      `HSB_REG_DRAIN_TIMER: begin
        refused   = s_apb_pwdata[15:0] == 16'd0;
        read_data = {16'd0, drain_timer_reg};
      end
      `HSB_REG_WATERMARK: begin
        refused   = s_apb_pwdata == 32'd0 || s_apb_pwdata > SB_ENTRIES;
        read_data = {{(32 - WATERMARK_BITS) {1'b0}}, watermark_reg};
      end
      `HSB_REG_WAY_ENABLE: begin
        refused   = busy || way_write_value == {L1_WAYS{1'b0}} || ways_dropped_many;
        read_data = {{(32 - L1_WAYS) {1'b0}}, way_enable_reg};
      end
      `HSB_REG_RANK_CAP: begin
        refused   = busy || s_apb_pwdata[3:0] < RANK_CAP_MIN || s_apb_pwdata[3:0] > RANK_CAP_MAX;
        read_data = {28'd0, rank_cap_reg};
      end
      `HSB_REG_CONTROL: refused = (busy || !cap_written_reg) && s_apb_pwdata[0];
      `HSB_REG_STATUS:
      read_data = {
        20'd0,
        rank_bits_reg,
        2'd0,
        walked_reg,
        drained_reg,
        error_reg,
        narrow_reg,
        change_done_reg,
        busy
      };
      `HSB_REG_EPOCH: begin
        read_only = 1'b1;
        read_data = {{(32 - EPOCH_BITS) {1'b0}}, epoch_reg};
      end
      `HSB_REG_CNT_COMMIT, `HSB_REG_CNT_MERGE, `HSB_REG_CNT_WRITE, `HSB_REG_CNT_GROUP,
          `HSB_REG_CNT_LOCK, `HSB_REG_CNT_PARK, `HSB_REG_CNT_NACK: begin
        read_only = 1'b1;
        read_data = counter_reg[s_apb_paddr[4:2]];
      end
      default: mapped = 1'b0;
    endcase
  end

  wire error;
  wire write_ok;

  assign error = !mapped || (s_apb_pwrite && (read_only || refused));
  assign write_ok = write && !error;

  assign s_apb_pready = access;
  assign s_apb_pslverr = access && error;
  assign s_apb_prdata = access && !s_apb_pwrite ? read_data : 32'd0;

  // register writes
  wire mode_write;
  wire commit_write;
  wire status_clear;
  wire way_write;
  wire cap_write;
  wire change_start;

  assign mode_write   = write_ok && s_apb_paddr == `HSB_REG_MODE;
  assign commit_write = write_ok && s_apb_paddr == `HSB_REG_CONTROL && s_apb_pwdata[0];
  assign status_clear = write_ok && s_apb_paddr == `HSB_REG_STATUS && s_apb_pwdata[STATUS_ERROR];
  assign way_write    = write_ok && s_apb_paddr == `HSB_REG_WAY_ENABLE;
  assign cap_write    = write_ok && s_apb_paddr == `HSB_REG_RANK_CAP;
  assign change_start = way_write || cap_write;

  always @(posedge clk) begin
    if (rst) begin
      mode_reg        <= MODE_RESET;
      drain_timer_reg <= DRAIN_TIMER_RESET;
      watermark_reg   <= WATERMARK_RESET;
      error_reg       <= 1'b0;
      seal_req_reg    <= 1'b0;
    end else begin
      if (mode_write) mode_reg <= s_apb_pwdata[1:0];
      if (write_ok && s_apb_paddr == `HSB_REG_DRAIN_TIMER) drain_timer_reg <= s_apb_pwdata[15:0];
      if (write_ok && s_apb_paddr == `HSB_REG_WATERMARK)
        watermark_reg <= s_apb_pwdata[WATERMARK_BITS-1:0];
      if (mshr_err || snp_err || l1_err) error_reg <= 1'b1;
      else if (status_clear) error_reg <= 1'b0;
      seal_req_reg <= mode_write || commit_write || change_start;
    end
  end

  // rank modulus after the change
  wire [L1_WAYS-1:0] way_enable_next = way_write ? way_write_value : way_enable_reg;
  wire [3:0] rank_cap_next = cap_write ? s_apb_pwdata[3:0] : rank_cap_reg;
  wire [3:0] rank_natural_next = natural_rank(way_enable_next);
  wire [3:0] rank_target_next = rank_natural_next < rank_cap_next ? rank_natural_next : rank_cap_next;
  reg [3:0] rank_target_reg;

  // change sequence
  wire way_dropped_any = way_dropped != {L1_WAYS{1'b0}};
  wire drained = busy && !drained_reg && !sb_old_epoch;
  wire change_end = busy && drained_reg && (walk_valid_reg ? l1_walk_done : walked_reg);

  always @(posedge clk) begin
    if (rst) begin
      way_enable_reg  <= {L1_WAYS{1'b1}};
      rank_cap_reg    <= RANK_CAP_MAX;
      rank_target_reg <= RANK_CAP_MAX;
      way_active_reg  <= {L1_WAYS{1'b1}};
      rank_bits_reg   <= RANK_CAP_MAX;
      narrow_reg      <= 1'b1;
      epoch_reg       <= {EPOCH_BITS{1'b0}};
      busy_reg        <= 1'b0;
      drained_reg     <= 1'b0;
      walked_reg      <= 1'b0;
      change_done_reg <= 1'b0;
      cap_written_reg <= 1'b0;
      walk_valid_reg  <= 1'b0;
      walk_way_reg    <= {WAY_BITS{1'b0}};
    end else begin
      if (cap_write) cap_written_reg <= 1'b1;

      // the walk starts in the cycle after the write, alongside the drain
      if (change_start) begin
        way_enable_reg  <= way_enable_next;
        rank_cap_reg    <= rank_cap_next;
        rank_target_reg <= rank_target_next;
        epoch_reg       <= epoch_reg + 1'b1;
        busy_reg        <= 1'b1;
        drained_reg     <= 1'b0;
        walked_reg      <= !(way_write && way_dropped_any);
        change_done_reg <= 1'b0;
        walk_valid_reg  <= way_write && way_dropped_any;
        walk_way_reg    <= way_index(way_dropped);
      end

      if (change_start && rank_target_next != rank_bits_reg) narrow_reg <= 1'b1;
      else if (commit_write) narrow_reg <= 1'b0;

      // the new mask and modulus apply once no old-epoch entry is left
      if (drained) begin
        drained_reg    <= 1'b1;
        way_active_reg <= way_enable_reg;
        rank_bits_reg  <= rank_target_reg;
      end

      if (busy && walk_valid_reg && l1_walk_walked) walked_reg <= 1'b1;

      if (change_end) begin
        busy_reg        <= 1'b0;
        walked_reg      <= 1'b1;
        change_done_reg <= 1'b1;
        walk_valid_reg  <= 1'b0;
      end
    end
  end

  // event counters
  reg [LANE_COUNT_BITS-1:0] commit_count;
  reg [LANE_COUNT_BITS-1:0] merge_count;
  reg [31:0] counter_add[0:COUNTERS-1];

  always @(*) begin
    commit_count = 0;
    merge_count  = 0;
    for (lane = 0; lane < COMMIT_WIDTH; lane = lane + 1) begin
      commit_count = commit_count + sq_ev_commit[lane];
      merge_count  = merge_count + sb_ev_merge[lane];
    end
    counter_add[CNT_COMMIT] = {{(32 - LANE_COUNT_BITS) {1'b0}}, commit_count};
    counter_add[CNT_MERGE]  = {{(32 - LANE_COUNT_BITS) {1'b0}}, merge_count};
    counter_add[CNT_WRITE]  = {29'd0, l1_ev_write};
    counter_add[CNT_GROUP]  = {31'd0, grp_ev_group};
    counter_add[CNT_LOCK]   = {31'd0, l1_ev_lock};
    counter_add[CNT_PARK]   = {31'd0, snp_ev_park};
    counter_add[CNT_NACK]   = {31'd0, snp_ev_nack};
  end

  always @(posedge clk) begin
    for (index = 0; index < COUNTERS; index = index + 1) begin
      if (rst) counter_reg[index] <= 32'd0;
      else counter_reg[index] <= counter_reg[index] + counter_add[index];
    end
  end

  assign cfg_mode = mode_reg;
  assign cfg_narrow = narrow_reg;
  assign cfg_drain_timer = drain_timer_reg;
  assign cfg_watermark = watermark_reg;
  assign cfg_way_enable = way_active_reg;
  assign cfg_fill_enable = way_active_reg & way_enable_reg;
  assign cfg_rank_bits = rank_bits_reg;
  assign cfg_epoch = epoch_reg;
  assign cfg_seal_req = seal_req_reg;
  assign cfg_lock_hold = busy;
  assign cfg_walk_valid = walk_valid_reg;
  assign cfg_walk_way = walk_way_reg;
  assign cfg_old_epoch = busy && !drained_reg;

endmodule
