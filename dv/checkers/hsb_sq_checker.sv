`include "hsb_defs.vh"

module hsb_sq_checker #(
    parameter SQ_ENTRIES   = 64,
    parameter COMMIT_WIDTH = 2,
    parameter LOAD_PORTS   = 2
) (
    input wire clk,
    input wire rst,

    input wire [COMMIT_WIDTH-1:0] s_alloc_valid,
    input wire [2*COMMIT_WIDTH-1:0] s_alloc_kind,
    input wire [4*COMMIT_WIDTH-1:0] s_alloc_amo_op,
    input wire s_alloc_ready,
    input wire [$clog2(SQ_ENTRIES):0] s_alloc_index,
    input wire [COMMIT_WIDTH-1:0] s_sta_valid,
    input wire [COMMIT_WIDTH*($clog2(SQ_ENTRIES)+1)-1:0] s_sta_index,
    input wire [48*COMMIT_WIDTH-1:0] s_sta_addr,
    input wire [2*COMMIT_WIDTH-1:0] s_sta_size,
    input wire [COMMIT_WIDTH-1:0] s_std_valid,
    input wire [COMMIT_WIDTH*($clog2(SQ_ENTRIES)+1)-1:0] s_std_index,
    input wire [64*COMMIT_WIDTH-1:0] s_std_data,
    input wire [COMMIT_WIDTH-1:0] s_commit_valid,
    input wire s_flush_valid,
    input wire [$clog2(SQ_ENTRIES):0] s_flush_index,
    input wire [COMMIT_WIDTH-1:0] sq_sb_valid,
    input wire [2*COMMIT_WIDTH-1:0] sq_sb_kind,
    input wire [4*COMMIT_WIDTH-1:0] sq_sb_amo_op,
    input wire [48*COMMIT_WIDTH-1:0] sq_sb_addr,
    input wire [2*COMMIT_WIDTH-1:0] sq_sb_size,
    input wire [64*COMMIT_WIDTH-1:0] sq_sb_data,
    input wire [COMMIT_WIDTH-1:0] sb_sq_ready,
    input wire [LOAD_PORTS-1:0] fwd_sq_valid,
    input wire [48*LOAD_PORTS-1:0] fwd_sq_addr,
    input wire [2*LOAD_PORTS-1:0] fwd_sq_size,
    input wire [LOAD_PORTS*($clog2(SQ_ENTRIES)+1)-1:0] fwd_sq_bound,
    input wire [8*LOAD_PORTS-1:0] sq_fwd_mask,
    input wire [64*LOAD_PORTS-1:0] sq_fwd_data,
    input wire [LOAD_PORTS-1:0] sq_fwd_data_pending,
    input wire [LOAD_PORTS-1:0] sq_fwd_addr_unknown,
    input wire [LOAD_PORTS-1:0] sq_fwd_amo_older,
    input wire [COMMIT_WIDTH-1:0] sq_ev_commit,

    // internal state
    input wire [$clog2(SQ_ENTRIES):0] head_reg,
    input wire [$clog2(SQ_ENTRIES):0] commit_reg,
    input wire [$clog2(SQ_ENTRIES):0] tail_reg,
    input wire [SQ_ENTRIES-1:0] valid_reg,
    input wire [SQ_ENTRIES-1:0] committed_reg
);

  localparam N = SQ_ENTRIES;
  localparam W = COMMIT_WIDTH;
  localparam P = LOAD_PORTS;
  localparam IDX_BITS = $clog2(SQ_ENTRIES);
  localparam Q = IDX_BITS + 1;

  default clocking cb @(posedge clk);
  endclocking

  // shadow queue, kept from the port traffic alone
  logic [Q-1:0] m_head;
  logic [Q-1:0] m_commit;
  logic [Q-1:0] m_tail;
  logic [1:0] m_kind[N];
  logic [3:0] m_amo_op[N];
  logic m_addr_valid[N];
  logic [47:0] m_addr[N];
  logic [1:0] m_size[N];
  logic m_data_valid[N];
  logic [63:0] m_data[N];

  int alloc_count;
  int commit_count;
  int move_count;

  always_comb begin
    alloc_count  = 0;
    commit_count = 0;
    move_count   = 0;
    for (int lane = 0; lane < W; lane++) begin
      alloc_count += int'(s_alloc_valid[lane]);
      commit_count += int'(s_commit_valid[lane]);
      if (sq_sb_valid[lane] && sb_sq_ready[lane]) move_count++;
    end
  end

  function automatic logic [Q-1:0] distance(input logic [Q-1:0] from, input logic [Q-1:0] to);
    distance = to - from;
  endfunction

  // the wrap bit and the upper offset bits do not select an entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IDX_BITS-1:0] slot(input logic [Q-1:0] base, input int offset);
    logic [Q-1:0] index;
    index = base + Q'(offset);
    slot  = index[IDX_BITS-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [63:0] width_mask(input logic [1:0] size);
    width_mask = (size == 2'd3) ? {64{1'b1}} : ((64'd1 << (8 << size)) - 64'd1);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      m_head   <= '0;
      m_commit <= '0;
      m_tail   <= '0;
    end else begin
      m_head   <= m_head + move_count[Q-1:0];
      m_commit <= m_commit + commit_count[Q-1:0];
      if (s_flush_valid) m_tail <= s_flush_index;
      else m_tail <= m_tail + alloc_count[Q-1:0];
      for (int lane = 0; lane < W; lane++) begin
        if (s_alloc_valid[lane]) begin
          m_kind[slot(m_tail, lane)] <= s_alloc_kind[2*lane+:2];
          m_amo_op[slot(m_tail, lane)] <= s_alloc_amo_op[4*lane+:4];
          m_addr_valid[slot(m_tail, lane)] <= 1'b0;
          m_data_valid[slot(m_tail, lane)] <= 1'b0;
        end
      end
      for (int lane = 0; lane < W; lane++) begin
        if (s_sta_valid[lane]) begin
          m_addr_valid[s_sta_index[Q*lane+:IDX_BITS]] <= 1'b1;
          m_addr[s_sta_index[Q*lane+:IDX_BITS]] <= s_sta_addr[48*lane+:48];
          m_size[s_sta_index[Q*lane+:IDX_BITS]] <= s_sta_size[2*lane+:2];
        end
        if (s_std_valid[lane]) begin
          m_data_valid[s_std_index[Q*lane+:IDX_BITS]] <= 1'b1;
          m_data[s_std_index[Q*lane+:IDX_BITS]] <= s_std_data[64*lane+:64];
        end
      end
    end
  end

  // core contract
  assert property (disable iff (rst) (|s_alloc_valid) |-> s_alloc_ready)
  else $error("allocation while s_alloc_ready is low");

  assert property (disable iff (rst) commit_count <= int'(distance(m_commit, m_tail)))
  else $error("commit of an entry that is not allocated");

  assert property (disable iff (rst) s_flush_valid |-> distance(
      m_head, s_flush_index
  ) <= distance(
      m_head, m_tail
  ) && int'(distance(
      m_head, s_flush_index
  )) >= int'(distance(
      m_head, m_commit
  )) + commit_count)
  else $error("flush of a committed or free entry");

  generate
    genvar lane;
    for (lane = 0; lane < W; lane = lane + 1) begin : g_lane
      logic [IDX_BITS-1:0] commit_entry;
      logic [IDX_BITS-1:0] transfer_entry;
      assign commit_entry   = slot(m_commit, lane);
      assign transfer_entry = slot(m_head, lane);
      logic commit_store;
      always_ff @(posedge clk)
        commit_store <= s_commit_valid[lane] && m_kind[commit_entry] == `HSB_KIND_STORE;

      assert property (disable iff (rst) s_sta_valid[lane] |-> distance(
          m_head, s_sta_index[Q*lane+:Q]
      ) < distance(
          m_head, m_tail
      ))
      else $error("address write to an entry that is not allocated");

      assert property (disable iff (rst) s_std_valid[lane] |-> distance(
          m_head, s_std_index[Q*lane+:Q]
      ) < distance(
          m_head, m_tail
      ))
      else $error("data write to an entry that is not allocated");

      assert property (disable iff (rst) s_commit_valid[lane] &&
          m_kind[commit_entry] != `HSB_KIND_FENCE |->
          m_addr_valid[commit_entry] && m_data_valid[commit_entry])
      else $error("commit of a store or amo without address and data");

      assert property (disable iff (rst) ##1 sq_ev_commit[lane] == commit_store)
      else $error("commit event does not match the committed kind");

      // transfers in order, only committed and complete
      assert property (disable iff (rst) sq_sb_valid[lane] |-> lane < int'(distance(
          m_head, m_commit
      )))
      else $error("transfer of an uncommitted entry");

      assert property (disable iff (rst) sq_sb_valid[lane] |->
          sq_sb_kind[2*lane+:2] == m_kind[transfer_entry])
      else $error("transfer out of order (kind)");

      assert property (disable iff (rst) sq_sb_valid[lane] &&
          sq_sb_kind[2*lane+:2] != `HSB_KIND_FENCE |->
          m_addr_valid[transfer_entry] && m_data_valid[transfer_entry] &&
          sq_sb_addr[48*lane+:48] == m_addr[transfer_entry] &&
          sq_sb_size[2*lane+:2] == m_size[transfer_entry] &&
          (sq_sb_data[64*lane+:64] & width_mask(
          sq_sb_size[2*lane+:2]
      )) == (m_data[transfer_entry] & width_mask(
          sq_sb_size[2*lane+:2]
      )))
      else $error("transfer out of order or with wrong payload");

      assert property (disable iff (rst) sq_sb_valid[lane] &&
          sq_sb_kind[2*lane+:2] == `HSB_KIND_AMO |->
          sq_sb_amo_op[4*lane+:4] == m_amo_op[transfer_entry])
      else $error("transfer with wrong amo operation");

      // no committed, complete entry is held back
      assert property (disable iff (rst) lane < int'(distance(
          m_head, m_commit
      )) && (m_kind[transfer_entry] == `HSB_KIND_FENCE ||
             (m_addr_valid[transfer_entry] && m_data_valid[transfer_entry])) &&
          (lane == 0 || sq_sb_valid[0]) |-> sq_sb_valid[lane])
      else $error("committed entry not offered to the sb");

    end

    if (W > 1) begin : g_wide
      assert property (disable iff (rst) s_alloc_valid[1] |-> s_alloc_valid[0])
      else $error("allocation lane 1 without lane 0");
      assert property (disable iff (rst) s_commit_valid[1] |-> s_commit_valid[0])
      else $error("commit lane 1 without lane 0");
      assert property (disable iff (rst) sq_sb_valid[1] |-> sq_sb_valid[0])
      else $error("transfer lane 1 without lane 0");
      assert property (disable iff (rst) sb_sq_ready[1] |-> sb_sq_ready[0])
      else $error("sb ready on lane 1 without lane 0");
    end
  endgenerate

  // an offer stays until it is taken, moving down by the lanes taken
  assert property (disable iff (rst) sq_sb_valid[0] && !sb_sq_ready[0] |=>
      sq_sb_valid[0] && $stable(
      sq_sb_kind[1:0]
  ) && $stable(
      sq_sb_addr[47:0]
  ))
  else $error("transfer offer withdrawn");

  generate
    if (W > 1) begin : g_shift
      assert property (disable iff (rst) sq_sb_valid[1] && sb_sq_ready[0] && !sb_sq_ready[1] |=>
          sq_sb_valid[0] && sq_sb_kind[1:0] == $past(
          sq_sb_kind[3:2]
      ) && sq_sb_addr[47:0] == $past(
          sq_sb_addr[95:48]
      ))
      else $error("transfer offer on lane 1 withdrawn");
    end
  endgenerate

  assert property (disable iff (rst) move_count <= W)
  else $error("more than COMMIT_WIDTH transfers");

  // pointers and entry counts
  assert property (disable iff (rst) s_alloc_index == m_tail)
  else $error("allocation index differs from the shadow tail");

  assert property (disable iff (rst) s_alloc_ready == (int'(distance(m_head, m_tail)) <= N - W))
  else $error("s_alloc_ready does not match the free count");

  assert property (disable iff (rst) head_reg == m_head && commit_reg == m_commit && tail_reg == m_tail)
  else $error("queue pointers differ from the shadow");

  assert property (disable iff (rst) int'(distance(
      m_head, m_tail
  )) <= N && distance(
      m_head, m_commit
  ) <= distance(
      m_head, m_tail
  ))
  else $error("queue pointers out of order");

  assert property (disable iff (rst) $countones(valid_reg) == int'(distance(m_head, m_tail)))
  else $error("valid entries differ from the queue occupancy");

  assert property (disable iff (rst) $countones(
      valid_reg & committed_reg
  ) == int'(distance(
      m_head, m_commit
  )))
  else $error("committed entries differ from the commit pointer");

  // exactly the entries from the head up to the tail are valid, so a flush leaves none behind
  logic [N-1:0] window;

  always_comb begin
    logic [IDX_BITS-1:0] offset;
    for (int i = 0; i < N; i++) begin
      offset = IDX_BITS'(i) - m_head[IDX_BITS-1:0];
      window[i] = {1'b0, offset} < distance(m_head, m_tail);
    end
  end

  assert property (disable iff (rst) valid_reg == window)
  else $error("valid entries differ from the queue window");

  // forwarding search against the shadow, one cycle later
  generate
    genvar port;
    for (port = 0; port < P; port = port + 1) begin : g_port
      logic expect_valid;
      logic [7:0] expect_mask;
      logic [63:0] expect_data;
      logic expect_pending;
      logic expect_unknown;
      logic expect_amo;

      always_ff @(posedge clk) begin
        logic [Q-1:0] bound;
        logic [47:0] addr;
        logic [7:0] bytes;
        int older;
        logic [IDX_BITS-1:0] e;
        logic [7:0] found;
        bound = fwd_sq_bound[Q*port+:Q];
        addr  = fwd_sq_addr[48*port+:48];
        bytes = 8'h00;
        for (int b = 0; b < 8; b++)
        bytes[b] = (b >> fwd_sq_size[2*port+:2]) == (int'(addr[2:0]) >> fwd_sq_size[2*port+:2]);
        older = int'(distance(m_head, bound));
        expect_valid <= !rst && fwd_sq_valid[port] && distance(
            m_head, bound
        ) <= distance(
            m_head, m_tail
        );
        expect_mask <= 8'h00;
        expect_pending <= 1'b0;
        expect_unknown <= 1'b0;
        expect_amo <= 1'b0;
        found = 8'h00;
        for (int k = older - 1; k >= 0; k--) begin
          e = slot(m_head, k);
          if (m_kind[e] == `HSB_KIND_AMO) expect_amo <= 1'b1;
          if (m_kind[e] != `HSB_KIND_FENCE && !m_addr_valid[e]) expect_unknown <= 1'b1;
          if (m_kind[e] == `HSB_KIND_STORE && m_addr_valid[e] && m_addr[e][47:3] == addr[47:3]) begin
            for (int b = 0; b < 8; b++) begin
              int first;
              first = int'(m_addr[e][2:0]);
              if (bytes[b] && !found[b] && b >= first && b < first + (1 << m_size[e])) begin
                found[b] = 1'b1;
                expect_mask[b] <= 1'b1;
                expect_data[8*b+:8] <= m_data[e][8*(b-first)+:8];
                if (!m_data_valid[e]) expect_pending <= 1'b1;
              end
            end
          end
        end
      end

      assert property (disable iff (rst) expect_valid |->
          sq_fwd_mask[8*port+:8] == expect_mask &&
          sq_fwd_data_pending[port] == expect_pending &&
          sq_fwd_addr_unknown[port] == expect_unknown &&
          sq_fwd_amo_older[port] == expect_amo)
      else $error("sq search result differs from the shadow (port %0d)", port);

      for (genvar b = 0; b < 8; b++) begin : g_byte
        assert property (disable iff (rst) expect_valid && expect_mask[b] && !expect_pending |->
            sq_fwd_data[64*port+8*b+:8] == expect_data[8*b+:8])
        else $error("sq forwarded byte %0d differs from the shadow (port %0d)", b, port);
      end
    end
  endgenerate

endmodule

bind hsb_sq hsb_sq_checker #(
    .SQ_ENTRIES  (SQ_ENTRIES),
    .COMMIT_WIDTH(COMMIT_WIDTH),
    .LOAD_PORTS  (LOAD_PORTS)
) u_hsb_sq_checker (
    .clk                (clk),
    .rst                (rst),
    .s_alloc_valid      (s_alloc_valid),
    .s_alloc_kind       (s_alloc_kind),
    .s_alloc_amo_op     (s_alloc_amo_op),
    .s_alloc_ready      (s_alloc_ready),
    .s_alloc_index      (s_alloc_index),
    .s_sta_valid        (s_sta_valid),
    .s_sta_index        (s_sta_index),
    .s_sta_addr         (s_sta_addr),
    .s_sta_size         (s_sta_size),
    .s_std_valid        (s_std_valid),
    .s_std_index        (s_std_index),
    .s_std_data         (s_std_data),
    .s_commit_valid     (s_commit_valid),
    .s_flush_valid      (s_flush_valid),
    .s_flush_index      (s_flush_index),
    .sq_sb_valid        (sq_sb_valid),
    .sq_sb_kind         (sq_sb_kind),
    .sq_sb_amo_op       (sq_sb_amo_op),
    .sq_sb_addr         (sq_sb_addr),
    .sq_sb_size         (sq_sb_size),
    .sq_sb_data         (sq_sb_data),
    .sb_sq_ready        (sb_sq_ready),
    .fwd_sq_valid       (fwd_sq_valid),
    .fwd_sq_addr        (fwd_sq_addr),
    .fwd_sq_size        (fwd_sq_size),
    .fwd_sq_bound       (fwd_sq_bound),
    .sq_fwd_mask        (sq_fwd_mask),
    .sq_fwd_data        (sq_fwd_data),
    .sq_fwd_data_pending(sq_fwd_data_pending),
    .sq_fwd_addr_unknown(sq_fwd_addr_unknown),
    .sq_fwd_amo_older   (sq_fwd_amo_older),
    .sq_ev_commit       (sq_ev_commit),
    .head_reg           (head_reg),
    .commit_reg         (commit_reg),
    .tail_reg           (tail_reg),
    .valid_reg          (valid_reg),
    .committed_reg      (committed_reg)
);
