`include "hsb_defs.vh"

module hsb_sq_formal #(
    parameter SQ_ENTRIES   = 4,
    parameter COMMIT_WIDTH = 2,
    parameter SERIAL_BITS  = 4
) (
    input wire clk,
    input wire rst,
    input wire [COMMIT_WIDTH-1:0] s_alloc_valid,
    input wire [2*COMMIT_WIDTH-1:0] s_alloc_kind,
    input wire [COMMIT_WIDTH-1:0] s_sta_valid,
    input wire [COMMIT_WIDTH*($clog2(SQ_ENTRIES)+1)-1:0] s_sta_index,
    input wire [COMMIT_WIDTH-1:0] s_std_valid,
    input wire [COMMIT_WIDTH*($clog2(SQ_ENTRIES)+1)-1:0] s_std_index,
    input wire [COMMIT_WIDTH-1:0] s_commit_valid,
    input wire s_flush_valid,
    input wire [$clog2(SQ_ENTRIES):0] s_flush_index,
    input wire [COMMIT_WIDTH-1:0] sb_sq_ready
);

  localparam N = SQ_ENTRIES;
  localparam W = COMMIT_WIDTH;
  localparam IDX_BITS = $clog2(SQ_ENTRIES);
  localparam Q = IDX_BITS + 1;

  // reference queue: every allocation gets a serial number, which the core writes as its address
  reg [SERIAL_BITS-1:0] serial_reg;
  reg [SERIAL_BITS*N-1:0] ref_serial_reg;
  reg [2*N-1:0] ref_kind_reg;
  reg [N-1:0] ref_addr_reg;
  reg [N-1:0] ref_data_reg;
  reg [Q-1:0] ref_head_reg;
  reg [Q-1:0] ref_commit_reg;
  reg [Q-1:0] ref_tail_reg;

  reg [48*W-1:0] s_sta_addr;
  integer lane;
  reg [IDX_BITS-1:0] slot;
  always @* begin
    s_sta_addr = 0;
    for (lane = 0; lane < W; lane = lane + 1) begin
      slot = s_sta_index[Q*lane+:IDX_BITS];
      s_sta_addr[48*lane+3+:SERIAL_BITS] = ref_serial_reg[SERIAL_BITS*slot+:SERIAL_BITS];
    end
  end

  wire s_alloc_ready;
  wire [Q-1:0] s_alloc_index;
  wire [W-1:0] sq_sb_valid;
  wire [2*W-1:0] sq_sb_kind;
  wire [48*W-1:0] sq_sb_addr;

  hsb_sq #(
      .SQ_ENTRIES  (SQ_ENTRIES),
      .COMMIT_WIDTH(COMMIT_WIDTH),
      .LOAD_PORTS  (1)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .s_alloc_valid      (s_alloc_valid),
      .s_alloc_kind       (s_alloc_kind),
      .s_alloc_amo_op     ({4 * W{1'b0}}),
      .s_alloc_ready      (s_alloc_ready),
      .s_alloc_index      (s_alloc_index),
      .s_sta_valid        (s_sta_valid),
      .s_sta_index        (s_sta_index),
      .s_sta_addr         (s_sta_addr),
      .s_sta_size         ({W{2'd3}}),
      .s_std_valid        (s_std_valid),
      .s_std_index        (s_std_index),
      .s_std_data         ({64 * W{1'b0}}),
      .s_commit_valid     (s_commit_valid),
      .s_flush_valid      (s_flush_valid),
      .s_flush_index      (s_flush_index),
      .sq_sb_valid        (sq_sb_valid),
      .sq_sb_kind         (sq_sb_kind),
      .sq_sb_amo_op       (),
      .sq_sb_addr         (sq_sb_addr),
      .sq_sb_size         (),
      .sq_sb_data         (),
      .sb_sq_ready        (sb_sq_ready),
      .fwd_sq_valid       (1'b0),
      .fwd_sq_addr        (48'd0),
      .fwd_sq_size        (2'd0),
      .fwd_sq_bound       ({Q{1'b0}}),
      .sq_fwd_mask        (),
      .sq_fwd_data        (),
      .sq_fwd_data_pending(),
      .sq_fwd_addr_unknown(),
      .sq_fwd_amo_older   (),
      .sq_ev_commit       ()
  );

  wire [W-1:0] move = sq_sb_valid & sb_sq_ready;
  wire [Q-1:0] allocated = ref_tail_reg - ref_head_reg;
  wire [Q-1:0] uncommitted = ref_tail_reg - ref_commit_reg;
  wire [Q-1:0] commit_count = $countones(s_commit_valid);
  wire [Q-1:0] alloc_count = $countones(s_alloc_valid);
  wire [Q-1:0] move_count = $countones(move);
  wire [Q-1:0] flush_offset = s_flush_index - ref_commit_reg;

  reg started_reg = 1'b0;
  integer entry;
  reg [IDX_BITS-1:0] alloc_slot;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (rst) begin
      serial_reg <= 0;
      ref_head_reg <= 0;
      ref_commit_reg <= 0;
      ref_tail_reg <= 0;
    end else begin
      serial_reg <= serial_reg + s_alloc_valid[0] + (W > 1 && s_alloc_valid[W-1]);
      ref_head_reg <= ref_head_reg + move_count;
      ref_commit_reg <= ref_commit_reg + commit_count;
      ref_tail_reg <= s_flush_valid ? s_flush_index : ref_tail_reg + alloc_count;
    end
    for (lane = 0; lane < W; lane = lane + 1) begin
      alloc_slot = ref_tail_reg[IDX_BITS-1:0] + lane[IDX_BITS-1:0];
      if (s_alloc_valid[lane]) begin
        ref_serial_reg[SERIAL_BITS*alloc_slot+:SERIAL_BITS] <= serial_reg + lane[SERIAL_BITS-1:0];
        ref_kind_reg[2*alloc_slot+:2] <= s_alloc_kind[2*lane+:2];
        ref_addr_reg[alloc_slot] <= 1'b0;
        ref_data_reg[alloc_slot] <= 1'b0;
      end
      if (s_sta_valid[lane]) ref_addr_reg[s_sta_index[Q*lane+:IDX_BITS]] <= 1'b1;
      if (s_std_valid[lane]) ref_data_reg[s_std_index[Q*lane+:IDX_BITS]] <= 1'b1;
    end
  end

  // core side
  reg [Q-1:0] offset;
  reg [IDX_BITS-1:0] commit_slot;
  always @* begin
    if (!started_reg) assume (rst);
    if (W > 1) begin
      assume (!s_alloc_valid[1] || s_alloc_valid[0]);
      assume (!s_commit_valid[1] || s_commit_valid[0]);
      assume (!sb_sq_ready[1] || sb_sq_ready[0]);
    end
    assume (!(|s_alloc_valid) || s_alloc_ready);
    for (lane = 0; lane < W; lane = lane + 1) begin
      assume (s_alloc_kind[2*lane+:2] != 2'd3);

      // execution writes name an allocated entry that has not committed
      offset = s_sta_index[Q*lane+:Q] - ref_commit_reg;
      assume (!s_sta_valid[lane] || offset < uncommitted);
      offset = s_std_index[Q*lane+:Q] - ref_commit_reg;
      assume (!s_std_valid[lane] || offset < uncommitted);

      // commits in order, a store or amo only with address and data
      commit_slot = ref_commit_reg[IDX_BITS-1:0] + lane[IDX_BITS-1:0];
      if (s_commit_valid[lane]) begin
        assume (lane < uncommitted);
        assume (ref_kind_reg[2*commit_slot+:2] == `HSB_KIND_FENCE ||
                ref_addr_reg[commit_slot] && ref_data_reg[commit_slot]);
      end
    end

    // a flush kills only uncommitted entries, after this cycle's commits
    assume (!s_flush_valid || flush_offset >= commit_count && flush_offset <= uncommitted);
  end

  // transfers leave in program order, each committed entry exactly once, never a flushed one
  reg order_ok;
  reg [IDX_BITS-1:0] move_slot;
  always @* begin
    order_ok = 1'b1;
    for (lane = 0; lane < W; lane = lane + 1) begin
      move_slot = ref_head_reg[IDX_BITS-1:0] + lane[IDX_BITS-1:0];
      if (sq_sb_valid[lane] &&
          (lane >= ref_commit_reg - ref_head_reg ||
           sq_sb_kind[2*lane+:2] != ref_kind_reg[2*move_slot+:2] ||
           sq_sb_kind[2*lane+:2] != `HSB_KIND_FENCE &&
           sq_sb_addr[48*lane+3+:SERIAL_BITS] != ref_serial_reg[SERIAL_BITS*move_slot+:SERIAL_BITS]))
        order_ok = 1'b0;
    end
  end

  // entries from the head up to the tail are valid, and no other
  reg [N-1:0] window;
  reg [IDX_BITS-1:0] distance;
  always @* begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      distance = entry[IDX_BITS-1:0] - ref_head_reg[IDX_BITS-1:0];
      window[entry] = {1'b0, distance} < allocated;
    end
  end

  always @* begin
    if (!rst) begin
      sq_valid : assert (dut.valid_reg == window);
      sq_order : assert (order_ok);
      sq_lanes : assert (W == 1 || !sq_sb_valid[W-1] || sq_sb_valid[0]);
      sq_head : assert (dut.head_reg == ref_head_reg && dut.tail_reg == ref_tail_reg);
    end
  end

endmodule
