`include "hsb_defs.vh"

module hsb_mshr_checker #(
    parameter LOAD_PORTS    = 2,
    parameter L1_WAYS       = 8,
    parameter MSHRS         = 16,
    parameter GROUP_LINES   = 16,
    parameter WB_BUFFERS    = 8,
    parameter LOAD_ID_BITS  = 8,
    parameter TXN_ID_BITS   = 6,
    parameter SNOOP_ID_BITS = 8,
    parameter OBQ_LINES     = 6
) (
    input logic                               clk,
    input logic                               rst,
    input logic [             LOAD_PORTS-1:0] fwd_mshr_valid,
    input logic [LOAD_ID_BITS*LOAD_PORTS-1:0] fwd_mshr_id,
    input logic [             LOAD_PORTS-1:0] mshr_fwd_accept,
    input logic                               s_mret_valid,
    input logic [           LOAD_ID_BITS-1:0] s_mret_id,
    input logic [                        2:0] s_mret_reason,
    input logic                               grp_mshr_pf_valid,
    input logic [                       41:0] grp_mshr_pf_line,
    input logic                               mshr_grp_pf_ready,
    input logic                               mshr_grp_pf_fill_valid,
    input logic [                       41:0] mshr_grp_pf_fill_line,
    input logic                               mshr_grp_pf_nack_valid,
    input logic [                       41:0] mshr_grp_pf_nack_line,
    input logic [          $clog2(MSHRS)-1:0] pf_index,
    input logic [          $clog2(MSHRS)-1:0] nack_index,
    input logic [                        1:0] loads_new,
    input logic                               m_req_valid,
    input logic                               m_req_ready,
    input logic [                        2:0] m_req_opcode,
    input logic [            TXN_ID_BITS-1:0] m_req_id,
    input logic [                       41:0] m_req_line,
    input logic                               m_rsp_valid,
    input logic                               m_rsp_ready,
    input logic [                        1:0] m_rsp_opcode,
    input logic [            TXN_ID_BITS-1:0] m_rsp_id,
    input logic                               m_rdat_ready,
    input logic                               m_wdat_valid,
    input logic                               m_wdat_ready,
    input logic                               m_wdat_kind,
    input logic [          SNOOP_ID_BITS-1:0] m_wdat_id,
    input logic                               m_wdat_cancel,
    input logic                               m_wdat_last,
    input logic [                      255:0] m_wdat_data,
    input logic                               mshr_l1_fill_valid,
    input logic                               l1_mshr_fill_ready,
    input logic [          $clog2(MSHRS)-1:0] mshr_l1_fill_id,
    input logic [                       41:0] mshr_l1_fill_line,
    input logic                               mshr_l1_fill_state,
    input logic                               mshr_l1_fill_lock,
    input logic                               mshr_l1_fill_dataless,
    input logic                               mshr_l1_fill_pinned,
    input logic [        $clog2(L1_WAYS)-1:0] mshr_l1_fill_way,
    input logic [    $clog2(GROUP_LINES)-1:0] mshr_l1_fill_slot,
    input logic [     $clog2(WB_BUFFERS)-1:0] mshr_l1_fill_wb_index,
    input logic [                      511:0] mshr_l1_fill_data,
    input logic                               mshr_snp_ack_valid,
    input logic                               snp_mshr_ack_ready,
    input logic [            TXN_ID_BITS-1:0] mshr_snp_ack_id,
    input logic [                MSHRS*4-1:0] entry_state,
    input logic [                MSHRS*3-1:0] entry_kind,
    input logic [               MSHRS*42-1:0] entry_line,
    input logic [             WB_BUFFERS-1:0] wb_free,
    input logic [             WB_BUFFERS-1:0] wb_active,
    input logic [           WB_BUFFERS*3-1:0] wb_state,
    input logic [          WB_BUFFERS*42-1:0] wb_line,
    input logic [             WB_BUFFERS-1:0] wb_taken,
    input logic                               l1_mshr_wb_take_valid,
    input logic [     $clog2(WB_BUFFERS)-1:0] l1_mshr_wb_take_index,
    input logic                               ret_pick_valid,
    input logic                               ret_stage_valid,
    input logic [    $clog2(OBQ_LINES+1)-1:0] obq_count,
    input logic                               obq_push_a,
    input logic                               obq_push_b,
    input logic                               obq_pop,
    input logic [          SNOOP_ID_BITS-1:0] obq_push_a_id,
    input logic [                      511:0] obq_push_a_data,
    input logic [          SNOOP_ID_BITS-1:0] obq_push_b_id,
    input logic [                      511:0] obq_push_b_data,
    input logic                               fill_valid_reg,
    input logic                               fill_reserve,
    input logic [     $clog2(WB_BUFFERS)-1:0] fill_reserve_index,
    input logic                               l1_mshr_walk_claim,
    input logic                               l1_mshr_walk_take,
    input logic [     $clog2(WB_BUFFERS)-1:0] walk_spare_index,
    input logic                               l1_mshr_walk_res_valid,
    input logic [     $clog2(WB_BUFFERS)-1:0] l1_mshr_walk_res_index,
    input logic                               wb_reserved_state
);

  localparam ORDERED = MSHRS - 1;
  localparam WB_RESERVED = WB_BUFFERS - 1;
  localparam TRACKED = MSHRS + WB_BUFFERS;
  localparam [3:0] ST_FREE = 4'd0;
  localparam [3:0] ST_REQ = 4'd1;
  localparam [3:0] ST_DROP = 4'd8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // handshakes hold
  a_req_stable :
  assert property (m_req_valid && !m_req_ready |=> m_req_valid && $stable(
      m_req_opcode
  ) && $stable(
      m_req_id
  ) && $stable(
      m_req_line
  ));
  a_wdat_stable :
  assert property (m_wdat_valid && !m_wdat_ready |=> m_wdat_valid && $stable(
      m_wdat_kind
  ) && $stable(
      m_wdat_id
  ) && $stable(
      m_wdat_cancel
  ) && $stable(
      m_wdat_last
  ) && $stable(
      m_wdat_data
  ));
  a_fill_stable :
  assert property (mshr_l1_fill_valid && !l1_mshr_fill_ready |=> mshr_l1_fill_valid && $stable(
      {
        mshr_l1_fill_id,
        mshr_l1_fill_line,
        mshr_l1_fill_state,
        mshr_l1_fill_lock,
        mshr_l1_fill_dataless,
        mshr_l1_fill_pinned,
        mshr_l1_fill_way,
        mshr_l1_fill_slot,
        mshr_l1_fill_wb_index,
        mshr_l1_fill_data
      }
  ));
  a_ack_stable :
  assert property (mshr_snp_ack_valid && !snp_mshr_ack_ready |=> mshr_snp_ack_valid && $stable(
      mshr_snp_ack_id
  ));

  // one transaction per line
  logic [TRACKED-1:0] line_busy;
  logic [TRACKED*42-1:0] line_of;
  for (genvar i = 0; i < MSHRS; i++) begin : g_mshr_busy
    assign line_busy[i] = (entry_state[i*4+:4] != ST_FREE) && (entry_state[i*4+:4] != ST_REQ)
        && (entry_state[i*4+:4] != 4'd8);
    assign line_of[i*42+:42] = entry_line[i*42+:42];
  end
  // a victim buffer holds no transaction until its request is taken
  for (genvar b = 0; b < WB_BUFFERS; b++) begin : g_wb_busy
    assign line_busy[MSHRS+b] = wb_active[b] && (wb_state[b*3+:3] != 3'd2);
  end
  assign line_of[TRACKED*42-1:MSHRS*42] = wb_line;

  for (genvar i = 0; i < TRACKED; i++) begin : g_pair_outer
    for (genvar j = i + 1; j < TRACKED; j++) begin : g_pair_inner
      a_one_per_line :
      assert property (!(line_busy[i] && line_busy[j] && (line_of[i*42+:42] == line_of[j*42+:42])));
    end
  end

  // an entry waits in ST_REQ only behind a write-back, never behind another entry of its line
  logic [MSHRS-1:0] entry_open;
  for (genvar i = 0; i < MSHRS; i++) begin : g_mshr_open
    assign entry_open[i] = (entry_state[i*4+:4] != ST_FREE) && (entry_state[i*4+:4] != ST_DROP);
  end

  for (genvar i = 0; i < MSHRS; i++) begin : g_entry_outer
    for (genvar j = i + 1; j < MSHRS; j++) begin : g_entry_inner
      a_one_entry_per_line :
      assert property (!(entry_open[i] && entry_open[j]
          && (entry_line[i*42+:42] == entry_line[j*42+:42])))
      else $error("two MSHRs hold line %h", entry_line[i*42+:42]);
    end
  end

  // reserved entry and buffer
  for (genvar i = 0; i < MSHRS; i++) begin : g_kind
    wire [2:0] kind = entry_kind[i*3+:3];
    wire ordered_kind = (kind == `HSB_REQ_READ_UNIQUE) || (kind == `HSB_REQ_UPGRADE);
    if (i == ORDERED) begin : g_ordered
      a_reserved_kind :
      assert property ((entry_state[i*4+:4] != ST_FREE) |-> ordered_kind);
    end else begin : g_ordinary
      a_ordinary_kind :
      assert property ((entry_state[i*4+:4] != ST_FREE) |-> !ordered_kind);
    end
  end

  a_ordered_id :
  assert property (m_req_valid && ((m_req_opcode == `HSB_REQ_READ_UNIQUE)
      || (m_req_opcode == `HSB_REQ_UPGRADE)) |-> (32'(m_req_id) == ORDERED));
  a_ordered_buffer :
  assert property (m_req_valid && m_req_ready && (32'(m_req_id) == ORDERED)
      |-> !wb_active[WB_RESERVED] && !wb_free[WB_RESERVED]);

  // prefetches: refused while their line is busy or the loads' share of the
  // ordinary entries would be touched, and every accepted one ends exactly once
  logic [MSHRS-1:0] pf_open;
  logic [MSHRS-1:0] pf_line_open;
  logic [WB_BUFFERS-1:0] pf_line_wb;
  int free_ordinary;
  wire pf_accept = grp_mshr_pf_valid && mshr_grp_pf_ready;
  wire fill_taken = mshr_l1_fill_valid && l1_mshr_fill_ready;

  always_comb begin
    free_ordinary = 0;
    for (int i = 0; i < ORDERED; i++) if (entry_state[i*4+:4] == ST_FREE) free_ordinary++;
    for (int i = 0; i < MSHRS; i++)
    pf_line_open[i] = entry_open[i] && (entry_line[i*42+:42] == grp_mshr_pf_line);
    for (int b = 0; b < WB_BUFFERS; b++)
    pf_line_wb[b] = wb_active[b] && (wb_line[b*42+:42] == grp_mshr_pf_line);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pf_open <= '0;
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        if ((mshr_grp_pf_fill_valid && 32'(mshr_l1_fill_id) == i)
            || (mshr_grp_pf_nack_valid && 32'(nack_index) == i))
          pf_open[i] <= 1'b0;
      end
      if (pf_accept) pf_open[pf_index] <= 1'b1;
    end
  end

  a_pf_line_free :
  assert property (pf_accept |-> pf_line_open == '0 && pf_line_wb == '0);
  a_pf_loads_share :
  assert property (pf_accept |-> 4 * (free_ordinary - 32'(loads_new) - 1) > ORDERED);
  a_pf_entry_free :
  assert property (pf_accept |-> entry_state[pf_index*4+:4] == ST_FREE && 32'(pf_index) != ORDERED);
  a_pf_fill_end :
  assert property (mshr_grp_pf_fill_valid |-> fill_taken && pf_open[mshr_l1_fill_id]
      && mshr_grp_pf_fill_line == mshr_l1_fill_line);
  a_pf_fill_each :
  assert property (fill_taken && pf_open[mshr_l1_fill_id] |-> mshr_grp_pf_fill_valid);
  a_pf_nack_end :
  assert property (mshr_grp_pf_nack_valid |-> pf_open[nack_index]
      && mshr_grp_pf_nack_line == entry_line[nack_index*42+:42]);
  for (genvar i = 0; i < MSHRS; i++) begin : g_pf_end
    a_pf_ends :
    assert property (pf_open[i] |-> entry_state[i*4+:4] != ST_FREE)
    else $error("MSHR %0d freed without the end of its prefetch", i);
  end

  // write-back data only after the go-ahead
  logic [WB_BUFFERS-1:0] go_seen;
  logic [WB_BUFFERS-1:0] wb_sent;
  logic [WB_BUFFERS*42-1:0] wb_sent_line;
  localparam WB_BITS = $clog2(WB_BUFFERS);
  wire [WB_BITS-1:0] wdat_buffer = WB_BITS'(32'(m_wdat_id) - MSHRS);
  wire [WB_BITS-1:0] rsp_buffer = WB_BITS'(32'(m_rsp_id) - MSHRS);
  wire [WB_BITS-1:0] req_buffer = WB_BITS'(32'(m_req_id) - MSHRS);

  always_ff @(posedge clk) begin
    if (rst) begin
      go_seen <= '0;
      wb_sent <= '0;
    end else begin
      if (m_req_valid && m_req_ready && (m_req_opcode == `HSB_REQ_WRITE_BACK)) begin
        wb_sent[req_buffer] <= 1'b1;
        wb_sent_line[req_buffer*42+:42] <= m_req_line;
      end
      if (m_rsp_valid && m_rsp_ready && (m_rsp_opcode == `HSB_RSP_WB_GO)
          && (32'(m_rsp_id) >= MSHRS) && (32'(m_rsp_id) < TRACKED) && wb_sent[rsp_buffer]) begin
        go_seen[rsp_buffer] <= 1'b1;
      end
      if (m_wdat_valid && m_wdat_ready && (m_wdat_kind == `HSB_WDAT_WRITE_BACK) && m_wdat_last)
      begin
        go_seen[wdat_buffer] <= 1'b0;
        wb_sent[wdat_buffer] <= 1'b0;
      end
    end
  end

  a_wb_id :
  assert property (m_wdat_valid && (m_wdat_kind == `HSB_WDAT_WRITE_BACK)
      |-> (32'(m_wdat_id) >= MSHRS) && (32'(m_wdat_id) < TRACKED));
  a_wb_after_go :
  assert property (m_wdat_valid && (m_wdat_kind == `HSB_WDAT_WRITE_BACK) |-> go_seen[wdat_buffer]);
  a_wb_beats_together :
  assert property (m_wdat_valid && m_wdat_ready && (m_wdat_kind == `HSB_WDAT_WRITE_BACK)
      && !m_wdat_last |=> m_wdat_valid && m_wdat_last && (m_wdat_kind == `HSB_WDAT_WRITE_BACK)
      && $stable(
      m_wdat_cancel
  ) && $stable(
      m_wdat_id
  ));

  // write-back line busy until its last beat
  logic wb_line_open;
  always_comb begin
    wb_line_open = 1'b0;
    for (int b = 0; b < WB_BUFFERS; b++) begin
      wb_line_open = wb_line_open || (wb_sent[b] && (wb_sent_line[b*42+:42] == m_req_line));
    end
  end

  for (genvar b = 0; b < WB_BUFFERS; b++) begin : g_wb_open
    a_wb_busy_until_end :
    assert property (wb_sent[b] |-> wb_active[b] && (wb_line[b*42+:42] == wb_sent_line[b*42+:42]));
  end

  a_wb_line_alone :
  assert property (m_req_valid |-> !wb_line_open);
  a_ordered_after_wb_end :
  assert property (m_req_valid && (32'(m_req_id) == ORDERED) |-> !wb_sent[WB_RESERVED]);

  // every accepted load answered exactly once
  logic [2**LOAD_ID_BITS-1:0] waiting;
  logic [2**LOAD_ID_BITS-1:0] waiting_set;
  logic                       repeat_accept;

  always_comb begin
    waiting_set   = '0;
    repeat_accept = 1'b0;
    for (int p = 0; p < LOAD_PORTS; p++) begin
      if (fwd_mshr_valid[p] && mshr_fwd_accept[p]) begin
        repeat_accept = repeat_accept || waiting[fwd_mshr_id[p*LOAD_ID_BITS+:LOAD_ID_BITS]]
            || waiting_set[fwd_mshr_id[p*LOAD_ID_BITS+:LOAD_ID_BITS]];
        waiting_set[fwd_mshr_id[p*LOAD_ID_BITS+:LOAD_ID_BITS]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting <= '0;
    end else begin
      waiting <= (waiting & ~(s_mret_valid ? ({{(2 ** LOAD_ID_BITS - 1) {1'b0}}, 1'b1} << s_mret_id)
          : '0)) | waiting_set;
    end
  end

  a_accept_once :
  assert property (!repeat_accept);
  a_answer_waiting :
  assert property (s_mret_valid |-> waiting[s_mret_id]);
  a_answer_reason :
  assert property (s_mret_valid |-> (s_mret_reason == `HSB_LD_OK)
      || (s_mret_reason == `HSB_LD_RETRY));

  logic all_free;
  always_comb begin
    all_free = 1'b1;
    for (int i = 0; i < MSHRS; i++) begin
      all_free = all_free && (entry_state[i*4+:4] == ST_FREE);
    end
  end

  a_all_answered :
  assert property (all_free && !ret_pick_valid && !ret_stage_valid && !s_mret_valid
      && (fwd_mshr_valid == '0) |-> (waiting == '0));

  // fills never wait for a write-back buffer
  logic [MSHRS-1:0] entry_fill;
  for (genvar i = 0; i < MSHRS; i++) begin : g_fill_ready
    assign entry_fill[i] = entry_state[i*4+:4] == 4'd4;
  end

  a_fill_no_wait :
  assert property (entry_fill != '0 && !fill_valid_reg |=> fill_valid_reg)
  else $error("a fill waited outside the pipeline");

  // the walk takes at most all but two of the ordinary buffers, and fills keep those two
  a_walk_take_free :
  assert property (l1_mshr_walk_take |-> l1_mshr_walk_claim && wb_free[walk_spare_index]
      && (32'(walk_spare_index) < WB_BUFFERS - 3))
  else $error("walk took a buffer outside its share");

  a_walk_claim_first :
  assert property (l1_mshr_walk_claim && fill_reserve |-> fill_reserve_index != walk_spare_index)
  else $error("a fill took the write-back buffer that the walk waits for");

  a_walk_fill_apart :
  assert property (l1_mshr_walk_take && fill_reserve |-> walk_spare_index != fill_reserve_index)
  else $error("a fill and the walk took the same write-back buffer");

  // a snoop takes a buffer's data at most once
  a_take_once :
  assert property (l1_mshr_wb_take_valid |->
      !(wb_active[l1_mshr_wb_take_index] && wb_taken[l1_mshr_wb_take_index]))
  else $error("a snoop took write-back data that an earlier snoop had taken");

  c_fill_buffer_during_walk :
  cover property (l1_mshr_walk_claim && fill_reserve);
  c_fill_buffer_of_walk_share :
  cover property (l1_mshr_walk_claim && fill_reserve && 32'(fill_reserve_index) < WB_BUFFERS - 3);

  a_walk_result_reserved :
  assert property (l1_mshr_walk_res_valid |-> wb_reserved_state)
  else $error("walk result for a buffer it did not hold");

  // outbound queue bound
  a_obq_bound :
  assert property ((32'(obq_count) + 32'(obq_push_a) + 32'(obq_push_b) - 32'(obq_pop))
      <= OBQ_LINES);

  c_prefetch_nacked :
  cover property (@(posedge clk) disable iff (rst)
      m_rsp_valid && m_rsp_ready && m_rsp_opcode == `HSB_RSP_NACK);
  c_miss_return_retry :
  cover property (@(posedge clk) disable iff (rst) s_mret_valid && s_mret_reason == `HSB_LD_RETRY);

  // snoop lines leave whole and in push order, each exactly once
  logic [SNOOP_ID_BITS-1:0] obq_id_shadow[OBQ_LINES];
  logic [511:0] obq_data_shadow[OBQ_LINES];
  int obq_head;
  int obq_tail;
  logic obq_half;
  wire snoop_beat = m_wdat_valid && m_wdat_ready && m_wdat_kind == `HSB_WDAT_SNOOP;
  wire [511:0] obq_line = obq_data_shadow[obq_head];

  always_ff @(posedge clk) begin
    if (rst) begin
      obq_head <= 0;
      obq_tail <= 0;
      obq_half <= 1'b0;
    end else begin
      if (obq_push_a) begin
        obq_id_shadow[obq_tail]   <= obq_push_a_id;
        obq_data_shadow[obq_tail] <= obq_push_a_data;
      end
      if (obq_push_b) begin
        obq_id_shadow[(obq_tail+int'(obq_push_a))%OBQ_LINES]   <= obq_push_b_id;
        obq_data_shadow[(obq_tail+int'(obq_push_a))%OBQ_LINES] <= obq_push_b_data;
      end
      obq_tail <= (obq_tail + int'(obq_push_a) + int'(obq_push_b)) % OBQ_LINES;
      if (snoop_beat) begin
        obq_half <= !m_wdat_last;
        if (m_wdat_last) obq_head <= (obq_head + 1) % OBQ_LINES;
      end
    end
  end

  a_obq_order :
  assert property (snoop_beat |-> m_wdat_id == obq_id_shadow[obq_head] &&
      m_wdat_last == obq_half && m_wdat_data == (obq_half ? obq_line[511:256] : obq_line[255:0]))
  else $error("snoop data out of push order");

  a_obq_whole_line :
  assert property (m_wdat_valid && obq_half |-> m_wdat_kind == `HSB_WDAT_SNOOP)
  else $error("a write-back beat between the halves of a snoop line");

  // a fill installs the line of its own transaction, and no other transaction is open on it
  logic fill_line_shared;
  always_comb begin
    fill_line_shared = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      if (i != int'(mshr_l1_fill_id) && entry_open[i] && entry_line[i*42+:42] == mshr_l1_fill_line)
        fill_line_shared = 1'b1;
    end
    for (int b = 0; b < WB_BUFFERS; b++) begin
      if (line_busy[MSHRS+b] && wb_line[b*42+:42] == mshr_l1_fill_line) fill_line_shared = 1'b1;
    end
  end

  a_fill_own_line :
  assert property (mshr_l1_fill_valid |-> entry_state[mshr_l1_fill_id*4+:4] == 4'd5
      && entry_line[mshr_l1_fill_id*42+:42] == mshr_l1_fill_line && !fill_line_shared)
  else $error("fill of line %h beside another transaction on it", mshr_l1_fill_line);

  // write-back beats sent while each snoop line waits
  localparam int WB_AHEAD_LIMIT = 2;
  int obq_wb_ahead[OBQ_LINES];
  int obq_queued;
  wire wb_beat = m_wdat_valid && m_wdat_ready && m_wdat_kind == `HSB_WDAT_WRITE_BACK;

  always_ff @(posedge clk) begin
    if (rst) begin
      obq_queued <= 0;
    end else begin
      obq_queued <= obq_queued + int'(obq_push_a) + int'(obq_push_b) -
          int'(snoop_beat && m_wdat_last);
      for (int line = 0; line < OBQ_LINES; line++) begin
        if (wb_beat && line < obq_queued) begin
          obq_wb_ahead[(obq_head+line)%OBQ_LINES] <= obq_wb_ahead[(obq_head+line)%OBQ_LINES] + 1;
        end
      end
      if (obq_push_a) obq_wb_ahead[obq_tail] <= 0;
      if (obq_push_b) obq_wb_ahead[(obq_tail+int'(obq_push_a))%OBQ_LINES] <= 0;
    end
  end

  a_obq_wb_ahead :
  assert property (snoop_beat |-> obq_wb_ahead[obq_head] <= WB_AHEAD_LIMIT)
  else $error("more than two write-back beats ahead of a snoop line");

  c_obq_wb_ahead_two :
  cover property (snoop_beat && m_wdat_last && obq_wb_ahead[obq_head] == WB_AHEAD_LIMIT);

endmodule

bind hsb_mshr hsb_mshr_checker #(
    .LOAD_PORTS   (LOAD_PORTS),
    .L1_WAYS      (L1_WAYS),
    .MSHRS        (MSHRS),
    .GROUP_LINES  (GROUP_LINES),
    .WB_BUFFERS   (WB_BUFFERS),
    .LOAD_ID_BITS (LOAD_ID_BITS),
    .TXN_ID_BITS  (TXN_ID_BITS),
    .SNOOP_ID_BITS(SNOOP_ID_BITS),
    .OBQ_LINES    (OBQ_LINES)
) u_checker (
    .clk                   (clk),
    .rst                   (rst),
    .fwd_mshr_valid        (fwd_mshr_valid),
    .fwd_mshr_id           (fwd_mshr_id),
    .mshr_fwd_accept       (mshr_fwd_accept),
    .s_mret_valid          (s_mret_valid),
    .s_mret_id             (s_mret_id),
    .s_mret_reason         (s_mret_reason),
    .grp_mshr_pf_valid     (grp_mshr_pf_valid),
    .grp_mshr_pf_line      (grp_mshr_pf_line),
    .mshr_grp_pf_ready     (mshr_grp_pf_ready),
    .mshr_grp_pf_fill_valid(mshr_grp_pf_fill_valid),
    .mshr_grp_pf_fill_line (mshr_grp_pf_fill_line),
    .mshr_grp_pf_nack_valid(mshr_grp_pf_nack_valid),
    .mshr_grp_pf_nack_line (mshr_grp_pf_nack_line),
    .pf_index              (pf_index),
    .nack_index            (rsp_mshr),
    .loads_new             (u_alloc.loads_new),
    .m_req_valid           (m_req_valid),
    .m_req_ready           (m_req_ready),
    .m_req_opcode          (m_req_opcode),
    .m_req_id              (m_req_id),
    .m_req_line            (m_req_line),
    .m_rsp_valid           (m_rsp_valid),
    .m_rsp_ready           (m_rsp_ready),
    .m_rsp_opcode          (m_rsp_opcode),
    .m_rsp_id              (m_rsp_id),
    .m_rdat_ready          (m_rdat_ready),
    .m_wdat_valid          (m_wdat_valid),
    .m_wdat_ready          (m_wdat_ready),
    .m_wdat_kind           (m_wdat_kind),
    .m_wdat_id             (m_wdat_id),
    .m_wdat_cancel         (m_wdat_cancel),
    .m_wdat_last           (m_wdat_last),
    .m_wdat_data           (m_wdat_data),
    .mshr_l1_fill_valid    (mshr_l1_fill_valid),
    .l1_mshr_fill_ready    (l1_mshr_fill_ready),
    .mshr_l1_fill_id       (mshr_l1_fill_id),
    .mshr_l1_fill_line     (mshr_l1_fill_line),
    .mshr_l1_fill_state    (mshr_l1_fill_state),
    .mshr_l1_fill_lock     (mshr_l1_fill_lock),
    .mshr_l1_fill_dataless (mshr_l1_fill_dataless),
    .mshr_l1_fill_pinned   (mshr_l1_fill_pinned),
    .mshr_l1_fill_way      (mshr_l1_fill_way),
    .mshr_l1_fill_slot     (mshr_l1_fill_slot),
    .mshr_l1_fill_wb_index (mshr_l1_fill_wb_index),
    .mshr_l1_fill_data     (mshr_l1_fill_data),
    .mshr_snp_ack_valid    (mshr_snp_ack_valid),
    .snp_mshr_ack_ready    (snp_mshr_ack_ready),
    .mshr_snp_ack_id       (mshr_snp_ack_id),
    .entry_state           (u_entries.state_reg),
    .entry_kind            (entry_kind),
    .entry_line            (entry_line),
    .wb_free               (wb_free),
    .wb_active             (wb_active),
    .wb_state              (u_wb.state_reg),
    .wb_line               (wb_line),
    .wb_taken              (wb_taken),
    .l1_mshr_wb_take_valid (l1_mshr_wb_take_valid),
    .l1_mshr_wb_take_index (l1_mshr_wb_take_index),
    .ret_pick_valid        (u_ret.pick_valid),
    .ret_stage_valid       (u_ret.pick_valid_reg),
    .obq_count             (u_obq.count_reg),
    .obq_push_a            (u_obq.push_a_valid),
    .obq_push_b            (u_obq.push_b_valid),
    .obq_pop               (u_obq.pop),
    .obq_push_a_id         (u_obq.push_a_id),
    .obq_push_a_data       (u_obq.push_a_data),
    .obq_push_b_id         (u_obq.push_b_id),
    .obq_push_b_data       (u_obq.push_b_data),
    .fill_valid_reg        (fill_valid_reg),
    .fill_reserve          (fill_reserve),
    .fill_reserve_index    (wb_pick),
    .l1_mshr_walk_claim    (l1_mshr_walk_claim),
    .l1_mshr_walk_take     (l1_mshr_walk_take),
    .walk_spare_index      (mshr_l1_walk_spare_index),
    .l1_mshr_walk_res_valid(l1_mshr_walk_res_valid),
    .l1_mshr_walk_res_index(l1_mshr_walk_res_index),
    .wb_reserved_state     (u_wb.state_reg[l1_mshr_walk_res_index*3+:3] == 3'd1)
);
