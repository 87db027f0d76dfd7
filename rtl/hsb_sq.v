`include "hsb_defs.vh"

module hsb_sq #(
    parameter SQ_ENTRIES   = 64,
    parameter COMMIT_WIDTH = 2,
    parameter LOAD_PORTS   = 2
) (
    input wire clk,
    input wire rst,

    // allocation
    input  wire [    COMMIT_WIDTH-1:0] s_alloc_valid,
    input  wire [  2*COMMIT_WIDTH-1:0] s_alloc_kind,
    input  wire [  4*COMMIT_WIDTH-1:0] s_alloc_amo_op,
    output wire                        s_alloc_ready,
    output wire [$clog2(SQ_ENTRIES):0] s_alloc_index,

    // execution writes
    input wire [COMMIT_WIDTH-1:0] s_sta_valid,
    input wire [COMMIT_WIDTH*($clog2(SQ_ENTRIES)+1)-1:0] s_sta_index,
    input wire [48*COMMIT_WIDTH-1:0] s_sta_addr,
    input wire [2*COMMIT_WIDTH-1:0] s_sta_size,
    input wire [COMMIT_WIDTH-1:0] s_std_valid,
    input wire [COMMIT_WIDTH*($clog2(SQ_ENTRIES)+1)-1:0] s_std_index,
    input wire [64*COMMIT_WIDTH-1:0] s_std_data,

    // commit and flush
    input wire [COMMIT_WIDTH-1:0] s_commit_valid,
    input wire s_flush_valid,
    input wire [$clog2(SQ_ENTRIES):0] s_flush_index,

    // transfer to the sb
    output wire [COMMIT_WIDTH-1:0] sq_sb_valid,
    output wire [2*COMMIT_WIDTH-1:0] sq_sb_kind,
    output wire [4*COMMIT_WIDTH-1:0] sq_sb_amo_op,
    output wire [48*COMMIT_WIDTH-1:0] sq_sb_addr,
    output wire [2*COMMIT_WIDTH-1:0] sq_sb_size,
    output wire [64*COMMIT_WIDTH-1:0] sq_sb_data,
    input wire [COMMIT_WIDTH-1:0] sb_sq_ready,

    // forwarding search
    input wire [LOAD_PORTS-1:0] fwd_sq_valid,
    input wire [48*LOAD_PORTS-1:0] fwd_sq_addr,
    input wire [2*LOAD_PORTS-1:0] fwd_sq_size,
    input wire [LOAD_PORTS*($clog2(SQ_ENTRIES)+1)-1:0] fwd_sq_bound,
    output wire [8*LOAD_PORTS-1:0] sq_fwd_mask,
    output wire [64*LOAD_PORTS-1:0] sq_fwd_data,
    output wire [LOAD_PORTS-1:0] sq_fwd_data_pending,
    output wire [LOAD_PORTS-1:0] sq_fwd_addr_unknown,
    output wire [LOAD_PORTS-1:0] sq_fwd_amo_older,

    // events
    output wire [COMMIT_WIDTH-1:0] sq_ev_commit
);

  localparam N = SQ_ENTRIES;
  localparam W = COMMIT_WIDTH;
  localparam P = LOAD_PORTS;
  localparam IDX_BITS = $clog2(SQ_ENTRIES);
  localparam Q = IDX_BITS + 1;
  localparam ADDR_BITS = 48;
  localparam DATA_BITS = 64;
  localparam DW_BITS = ADDR_BITS - 3;
  localparam integer ALLOC_LIMIT = SQ_ENTRIES - COMMIT_WIDTH;

  // byte lanes of an aligned access inside its doubleword
  // the lanes are compared bit by bit rather than shifted, because synthesis
  // tries to share every shift of every entry with every other one
  function [7:0] byte_mask;
    input [2:0] offset;
    input [1:0] size;
    integer lane_index;
    begin
      for (lane_index = 0; lane_index < 8; lane_index = lane_index + 1)
      byte_mask[lane_index] = size == 2'd3 || (size == 2'd2 && lane_index[2] == offset[2]) ||
          (size == 2'd1 && lane_index[2:1] == offset[2:1]) ||
          (size == 2'd0 && lane_index[2:0] == offset);
    end
  endfunction

  // right-aligned data copied into every lane it could occupy
  function [63:0] replicate;
    input [63:0] data;
    input [1:0] size;
    begin
      case (size)
        2'd0: replicate = {8{data[7:0]}};
        2'd1: replicate = {4{data[15:0]}};
        2'd2: replicate = {2{data[31:0]}};
        default: replicate = data;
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

  // entries
  reg  [          N-1:0] valid_reg;
  reg  [          N-1:0] committed_reg;
  reg  [          N-1:0] addr_valid_reg;
  reg  [          N-1:0] data_valid_reg;
  reg  [        2*N-1:0] kind_reg;
  reg  [        4*N-1:0] amo_op_reg;
  reg  [ADDR_BITS*N-1:0] addr_reg;
  reg  [        2*N-1:0] size_reg;
  reg  [DATA_BITS*N-1:0] data_reg;

  reg  [          N-1:0] valid_next;
  reg  [          N-1:0] committed_next;
  reg  [          N-1:0] addr_valid_next;
  reg  [          N-1:0] data_valid_next;

  // pointers
  reg  [          Q-1:0] head_reg;
  reg  [          Q-1:0] commit_reg;
  reg  [          Q-1:0] tail_reg;
  reg  [          Q-1:0] head_next;
  reg  [          Q-1:0] commit_next;
  reg  [          Q-1:0] tail_next;

  wire [          Q-1:0] occupancy = tail_reg - head_reg;

  assign s_alloc_ready = occupancy <= ALLOC_LIMIT[Q-1:0];
  assign s_alloc_index = tail_reg;

  // lane counts
  reg     [Q-1:0] alloc_count;
  reg     [Q-1:0] commit_count;
  reg     [Q-1:0] move_count;
  reg     [W-1:0] move;
  integer         lane;

  always @* begin
    alloc_count  = {Q{1'b0}};
    commit_count = {Q{1'b0}};
    move_count   = {Q{1'b0}};
    for (lane = 0; lane < W; lane = lane + 1) begin
      alloc_count  = alloc_count + {{(Q - 1) {1'b0}}, s_alloc_valid[lane]};
      commit_count = commit_count + {{(Q - 1) {1'b0}}, s_commit_valid[lane]};
      move_count   = move_count + {{(Q - 1) {1'b0}}, move[lane]};
    end
  end

  // transfer lanes
  reg [W-1:0] transfer_valid;
  reg [2*W-1:0] transfer_kind;
  reg [4*W-1:0] transfer_amo_op;
  reg [ADDR_BITS*W-1:0] transfer_addr;
  reg [2*W-1:0] transfer_size;
  reg [DATA_BITS*W-1:0] transfer_data;
  reg [IDX_BITS-1:0] transfer_entry;
  reg transfer_ready;

  always @* begin
    transfer_ready = 1'b1;
    for (lane = 0; lane < W; lane = lane + 1) begin
      transfer_entry = head_reg[IDX_BITS-1:0] + lane[IDX_BITS-1:0];
      transfer_kind[2*lane+:2] = kind_reg[2*transfer_entry+:2];
      transfer_amo_op[4*lane+:4] = amo_op_reg[4*transfer_entry+:4];
      transfer_addr[ADDR_BITS*lane+:ADDR_BITS] = addr_reg[ADDR_BITS*transfer_entry+:ADDR_BITS];
      transfer_size[2*lane+:2] = size_reg[2*transfer_entry+:2];
      transfer_data[DATA_BITS*lane+:DATA_BITS] = data_reg[DATA_BITS*transfer_entry+:DATA_BITS] &
          size_mask(size_reg[2*transfer_entry+:2]);
      transfer_ready = transfer_ready & valid_reg[transfer_entry] & committed_reg[transfer_entry] &
          ((kind_reg[2*transfer_entry+:2] == `HSB_KIND_FENCE) |
           (addr_valid_reg[transfer_entry] & data_valid_reg[transfer_entry]));
      transfer_valid[lane] = transfer_ready;
    end
  end

  assign sq_sb_valid  = transfer_valid;
  assign sq_sb_kind   = transfer_kind;
  assign sq_sb_amo_op = transfer_amo_op;
  assign sq_sb_addr   = transfer_addr;
  assign sq_sb_size   = transfer_size;
  assign sq_sb_data   = transfer_data;

  always @* move = transfer_valid & sb_sq_ready;

  // commit events
  reg [W-1:0] ev_commit_reg;
  reg [W-1:0] ev_commit_next;
  reg [IDX_BITS-1:0] commit_entry;

  always @* begin
    for (lane = 0; lane < W; lane = lane + 1) begin
      commit_entry = commit_reg[IDX_BITS-1:0] + lane[IDX_BITS-1:0];
      ev_commit_next[lane] = s_commit_valid[lane] &
          (kind_reg[2*commit_entry+:2] == `HSB_KIND_STORE);
    end
  end

  assign sq_ev_commit = ev_commit_reg;

  // pointer update
  always @* begin
    head_next   = head_reg + move_count;
    commit_next = commit_reg + commit_count;
    if (s_flush_valid) tail_next = s_flush_index;
    else tail_next = tail_reg + alloc_count;
  end

  // entry flags
  integer entry;
  reg [IDX_BITS-1:0] entry_index;
  reg flush_wrapped;
  reg flush_kill;
  reg [W-1:0] alloc_hit;
  reg [W-1:0] commit_hit;
  reg [W-1:0] move_hit;
  reg [W-1:0] sta_hit;
  reg [W-1:0] std_hit;

  always @* begin
    flush_wrapped = s_flush_index[Q-1] ^ tail_reg[Q-1];
    for (entry = 0; entry < N; entry = entry + 1) begin
      entry_index = entry[IDX_BITS-1:0];
      for (lane = 0; lane < W; lane = lane + 1) begin
        alloc_hit[lane] = s_alloc_valid[lane] &
            (tail_reg[IDX_BITS-1:0] + lane[IDX_BITS-1:0] == entry_index);
        commit_hit[lane] = s_commit_valid[lane] &
            (commit_reg[IDX_BITS-1:0] + lane[IDX_BITS-1:0] == entry_index);
        move_hit[lane] = move[lane] & (head_reg[IDX_BITS-1:0] + lane[IDX_BITS-1:0] == entry_index);
        sta_hit[lane] = s_sta_valid[lane] & (s_sta_index[Q*lane+:IDX_BITS] == entry_index);
        std_hit[lane] = s_std_valid[lane] & (s_std_index[Q*lane+:IDX_BITS] == entry_index);
      end

      // flushed range runs from the flush index up to the old tail
      if (flush_wrapped)
        flush_kill = (entry_index >= s_flush_index[IDX_BITS-1:0]) |
            (entry_index < tail_reg[IDX_BITS-1:0]);
      else
        flush_kill = (entry_index >= s_flush_index[IDX_BITS-1:0]) &
            (entry_index < tail_reg[IDX_BITS-1:0]);

      valid_next[entry] = valid_reg[entry];
      committed_next[entry] = committed_reg[entry];
      addr_valid_next[entry] = addr_valid_reg[entry];
      data_valid_next[entry] = data_valid_reg[entry];

      if (|alloc_hit) begin
        valid_next[entry] = 1'b1;
        committed_next[entry] = 1'b0;
        addr_valid_next[entry] = 1'b0;
        data_valid_next[entry] = 1'b0;
      end
      if (|sta_hit) addr_valid_next[entry] = 1'b1;
      if (|std_hit) data_valid_next[entry] = 1'b1;
      if (|commit_hit) committed_next[entry] = 1'b1;
      if (|move_hit) valid_next[entry] = 1'b0;

      // allocations in the flush cycle are younger than the flushed entry
      if (s_flush_valid & (flush_kill | (|alloc_hit))) valid_next[entry] = 1'b0;
    end
  end

  // control state
  always @(posedge clk) begin
    if (rst) begin
      head_reg <= {Q{1'b0}};
      commit_reg <= {Q{1'b0}};
      tail_reg <= {Q{1'b0}};
      valid_reg <= {N{1'b0}};
      committed_reg <= {N{1'b0}};
      addr_valid_reg <= {N{1'b0}};
      data_valid_reg <= {N{1'b0}};
      ev_commit_reg <= {W{1'b0}};
    end else begin
      head_reg <= head_next;
      commit_reg <= commit_next;
      tail_reg <= tail_next;
      valid_reg <= valid_next;
      committed_reg <= committed_next;
      addr_valid_reg <= addr_valid_next;
      data_valid_reg <= data_valid_next;
      ev_commit_reg <= ev_commit_next;
    end
  end

  // entry payload
  integer write_entry;
  integer write_lane;

  always @(posedge clk) begin
    for (write_entry = 0; write_entry < N; write_entry = write_entry + 1) begin
      for (write_lane = 0; write_lane < W; write_lane = write_lane + 1) begin
        if (s_alloc_valid[write_lane] &&
            tail_reg[IDX_BITS-1:0] + write_lane[IDX_BITS-1:0] == write_entry[IDX_BITS-1:0]) begin
          kind_reg[2*write_entry+:2]   <= s_alloc_kind[2*write_lane+:2];
          amo_op_reg[4*write_entry+:4] <= s_alloc_amo_op[4*write_lane+:4];
        end
        if (s_sta_valid[write_lane] &&
            s_sta_index[Q*write_lane+:IDX_BITS] == write_entry[IDX_BITS-1:0]) begin
          addr_reg[ADDR_BITS*write_entry+:ADDR_BITS] <= s_sta_addr[ADDR_BITS*write_lane+:ADDR_BITS];
          size_reg[2*write_entry+:2] <= s_sta_size[2*write_lane+:2];
        end
        if (s_std_valid[write_lane] &&
            s_std_index[Q*write_lane+:IDX_BITS] == write_entry[IDX_BITS-1:0])
          data_reg[DATA_BITS*write_entry+:DATA_BITS] <= s_std_data[DATA_BITS*write_lane+:DATA_BITS];
      end
    end
  end

  // per-entry search terms shared by the ports
  reg     [   N-1:0] entry_store;
  reg     [   N-1:0] entry_amo;
  reg     [   N-1:0] entry_no_addr;
  reg     [ 8*N-1:0] entry_bytes;
  reg     [64*N-1:0] entry_lanes;
  integer            term_entry;

  always @* begin
    for (term_entry = 0; term_entry < N; term_entry = term_entry + 1) begin
      entry_store[term_entry] = (kind_reg[2*term_entry+:2] == `HSB_KIND_STORE) &
          addr_valid_reg[term_entry];
      entry_amo[term_entry] = kind_reg[2*term_entry+:2] == `HSB_KIND_AMO;
      entry_no_addr[term_entry] = (kind_reg[2*term_entry+:2] != `HSB_KIND_FENCE) &
          ~addr_valid_reg[term_entry];
      entry_bytes[8*term_entry+:8] =
          byte_mask(addr_reg[ADDR_BITS*term_entry+:3], size_reg[2*term_entry+:2]);
      entry_lanes[64*term_entry+:64] =
          replicate(data_reg[DATA_BITS*term_entry+:DATA_BITS], size_reg[2*term_entry+:2]);
    end
  end

  // forwarding search, one per load port
  genvar port;
  generate
    for (port = 0; port < P; port = port + 1) begin : g_search
      wire [ADDR_BITS-1:0] load_addr = fwd_sq_addr[ADDR_BITS*port+:ADDR_BITS];
      wire [1:0] load_size = fwd_sq_size[2*port+:2];
      wire [Q-1:0] bound = fwd_sq_bound[Q*port+:Q];
      wire [7:0] load_bytes = byte_mask(load_addr[2:0], load_size);
      wire bound_wrapped = bound[Q-1] ^ head_reg[Q-1];

      reg [N-1:0] below_bound;
      reg [N-1:0] older;
      reg [N-1:0] store_match;
      reg [2*N-1:0] candidates;
      reg [2*N-1:0] younger_seen;
      reg [N-1:0] select;
      reg [N-1:0] column;
      reg [7:0] mask;
      reg [63:0] data;
      reg [7:0] byte_pending;
      integer i;
      integer b;
      integer k;
      integer span;

      // older entries run from the head up to the bound
      always @* begin
        for (i = 0; i < N; i = i + 1) begin
          below_bound[i] = i[IDX_BITS-1:0] < bound[IDX_BITS-1:0];
          if (bound_wrapped)
            older[i] = valid_reg[i] & (below_bound[i] | (i[IDX_BITS-1:0] >= head_reg[IDX_BITS-1:0]));
          else
            older[i] = valid_reg[i] & below_bound[i] & (i[IDX_BITS-1:0] >= head_reg[IDX_BITS-1:0]);
          store_match[i] = older[i] & entry_store[i] &
              (addr_reg[ADDR_BITS*i+3+:DW_BITS] == load_addr[ADDR_BITS-1:3]);
        end
      end

      // youngest older store per byte
      // entries below the bound are younger than those at or above it, so
      // they take the upper half of the priority vector
      always @* begin
        for (b = 0; b < 8; b = b + 1) begin
          for (i = 0; i < N; i = i + 1) begin
            candidates[N+i] = store_match[i] & below_bound[i] & entry_bytes[8*i+b] & load_bytes[b];
            candidates[i]   = store_match[i] & ~below_bound[i] & entry_bytes[8*i+b] & load_bytes[b];
          end
          younger_seen = candidates >> 1;
          for (span = 1; span < 2 * N; span = span * 2) begin
            younger_seen = younger_seen | (younger_seen >> span);
          end
          select = (candidates[2*N-1:N] & ~younger_seen[2*N-1:N]) |
              (candidates[N-1:0] & ~younger_seen[N-1:0]);
          mask[b] = |candidates;
          byte_pending[b] = |(select & ~data_valid_reg);

          // one-hot select, reduced as a tree per data bit
          for (k = 0; k < 8; k = k + 1) begin
            for (i = 0; i < N; i = i + 1) column[i] = entry_lanes[64*i+8*b+k];
            data[8*b+k] = |(select & column);
          end
        end
      end

      // an entry allocated in this cycle is older than the load if it lies
      // before the bound, and it has no address yet
      reg [Q-1:0] alloc_index;
      reg alloc_no_addr;
      reg alloc_amo;
      integer alloc_lane;
      always @* begin
        alloc_no_addr = 1'b0;
        alloc_amo = 1'b0;
        for (alloc_lane = 0; alloc_lane < W; alloc_lane = alloc_lane + 1) begin
          alloc_index = tail_reg + alloc_lane[Q-1:0];
          if (s_alloc_valid[alloc_lane] && ((alloc_index - head_reg) < (bound - head_reg)) &&
              (s_alloc_kind[2*alloc_lane+:2] != `HSB_KIND_FENCE)) begin
            alloc_no_addr = 1'b1;
            if (s_alloc_kind[2*alloc_lane+:2] == `HSB_KIND_AMO) alloc_amo = 1'b1;
          end
        end
      end

      reg [7:0] result_mask_reg;
      reg [63:0] result_data_reg;
      reg result_pending_reg;
      reg result_addr_unknown_reg;
      reg result_amo_older_reg;

      always @(posedge clk) begin
        if (rst) begin
          result_mask_reg <= 8'h00;
          result_pending_reg <= 1'b0;
          result_addr_unknown_reg <= 1'b0;
          result_amo_older_reg <= 1'b0;
        end else begin
          result_mask_reg <= {8{fwd_sq_valid[port]}} & mask;
          result_pending_reg <= fwd_sq_valid[port] & (|byte_pending);
          result_addr_unknown_reg <= fwd_sq_valid[port] & ((|(older & entry_no_addr)) | alloc_no_addr);
          result_amo_older_reg <= fwd_sq_valid[port] & ((|(older & entry_amo)) | alloc_amo);
        end
        if (fwd_sq_valid[port]) result_data_reg <= data;
      end

      assign sq_fwd_mask[8*port+:8] = result_mask_reg;
      assign sq_fwd_data[64*port+:64] = result_data_reg;
      assign sq_fwd_data_pending[port] = result_pending_reg;
      assign sq_fwd_addr_unknown[port] = result_addr_unknown_reg;
      assign sq_fwd_amo_older[port] = result_amo_older_reg;
    end
  endgenerate

endmodule
