`include "hsb_defs.vh"

module hsb_snp_answer_checker #(
    parameter GROUP_LINES   = 16,
    parameter SNOOP_ID_BITS = 8
) (
    input logic clk,
    input logic rst,

    input logic                           m_snp_valid,
    input logic                           m_snp_ready,
    input logic [      SNOOP_ID_BITS-1:0] m_snp_id,
    input logic [`HSB_LINE_ADDR_BITS-1:0] m_snp_line,

    input logic                     m_srsp_valid,
    input logic                     m_srsp_ready,
    input logic [              1:0] m_srsp_opcode,
    input logic [SNOOP_ID_BITS-1:0] m_srsp_id,

    input logic                     m_wdat_valid,
    input logic                     m_wdat_ready,
    input logic                     m_wdat_kind,
    input logic [SNOOP_ID_BITS-1:0] m_wdat_id,
    input logic                     m_wdat_last,

    input logic                     l1_snp_res_valid,
    input logic [              1:0] l1_snp_res_action,
    input logic                     l1_snp_res_replay,
    input logic [SNOOP_ID_BITS-1:0] l1_snp_res_id,

    input logic                           lock_event,
    input logic [`HSB_LINE_ADDR_BITS-1:0] lock_line,
    input logic                           unlock
);

  localparam int SNOOP_IDS = 1 << SNOOP_ID_BITS;
  localparam int ANSWER_LIMIT = 12;
  localparam logic [15:0] COUNT_TOP = 16'hffff;

  import "DPI-C" function void hsb_snoop_accepted();
  import "DPI-C" function void hsb_snoop_excluded(input int nacked);
  import "DPI-C" function void hsb_snoop_late();
  import "DPI-C" function void hsb_snoop_answer(
    input int cycles,
    input int ready
  );

  logic accept;
  logic result_first;
  logic result_locked;
  logic response_fire;
  logic response_data;
  logic data_fire;
  logic data_last_fire;
  logic response_held;
  logic data_held;

  assign accept = m_snp_valid && m_snp_ready;
  assign result_first = l1_snp_res_valid && !l1_snp_res_replay;
  assign result_locked = l1_snp_res_action == `HSB_SACT_PARK || l1_snp_res_action == `HSB_SACT_NACK;
  assign response_fire = m_srsp_valid && m_srsp_ready && m_srsp_opcode != `HSB_SRSP_COMP_ACK;
  assign response_data = m_srsp_opcode == `HSB_SRSP_RESP_DATA;
  assign data_fire = m_wdat_valid && m_wdat_ready && m_wdat_kind == `HSB_WDAT_SNOOP;
  assign data_last_fire = data_fire && m_wdat_last;

  // refused transfers of any kind, since the block orders each channel itself
  assign response_held = m_srsp_valid && !m_srsp_ready;
  assign data_held = m_wdat_valid && !m_wdat_ready;

  // lines locked in the l1, kept from the lock updates of the maintenance pipeline
  logic                           shadow_valid  [GROUP_LINES];
  logic [`HSB_LINE_ADDR_BITS-1:0] shadow_line   [GROUP_LINES];
  logic                           shadow_full;
  logic                           accept_locked;

  always_comb begin
    shadow_full   = 1'b1;
    accept_locked = 1'b0;
    for (int slot = 0; slot < GROUP_LINES; slot++) begin
      if (!shadow_valid[slot]) shadow_full = 1'b0;
      if (shadow_valid[slot] && shadow_line[slot] == m_snp_line) accept_locked = 1'b1;
    end
  end

  // a lock taken in the cycle of an unlock stays, as in the state array
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int slot = 0; slot < GROUP_LINES; slot++) shadow_valid[slot] <= 1'b0;
    end else begin
      logic placed;
      placed = 1'b0;
      for (int slot = 0; slot < GROUP_LINES; slot++) begin
        if (unlock) shadow_valid[slot] <= 1'b0;
        if (lock_event && !placed && (unlock || !shadow_valid[slot])) begin
          shadow_valid[slot] <= 1'b1;
          shadow_line[slot]  <= lock_line;
          placed = 1'b1;
        end
      end
    end
  end

  a_lock_shadow :
  assert property (@(posedge clk) disable iff (rst) !(lock_event && !unlock && shadow_full))
  else $error("hsb_snp: more locked lines than a group holds");

  // per snoop id, from acceptance to the end of the answer
  logic        pending      [SNOOP_IDS];
  logic        resolved     [SNOOP_IDS];
  logic        late         [SNOOP_IDS];
  logic        locked_in    [SNOOP_IDS];
  logic        ready        [SNOOP_IDS];
  logic        responded    [SNOOP_IDS];
  logic        data_done    [SNOOP_IDS];
  logic [15:0] age          [SNOOP_IDS];
  logic [15:0] held_response[SNOOP_IDS];
  logic [15:0] held_either  [SNOOP_IDS];

  // Whether a snoop owes data is known only from its response opcode, so both exclusion counts are
  // kept until then. Until that response the larger count is used to call a snoop late.
  function automatic logic own_response(input int id);
    return pending[id] && response_fire && m_srsp_id == SNOOP_ID_BITS'(id);
  endfunction

  function automatic logic own_last_beat(input int id);
    return pending[id] && data_last_fire && m_wdat_id == SNOOP_ID_BITS'(id);
  endfunction

  logic                           accept_last_reg;
  logic [      SNOOP_ID_BITS-1:0] accept_id_reg;
  logic [`HSB_LINE_ADDR_BITS-1:0] accept_line_reg;

  always_ff @(posedge clk) begin
    if (rst) accept_last_reg <= 1'b0;
    else accept_last_reg <= accept;
    accept_id_reg   <= m_snp_id;
    accept_line_reg <= m_snp_line;
  end

  // a late snoop is counted once, when answered or when it passes the limit unanswered
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int id = 0; id < SNOOP_IDS; id++) begin
        pending[id]       <= 1'b0;
        resolved[id]      <= 1'b0;
        late[id]          <= 1'b0;
        locked_in[id]     <= 1'b0;
        ready[id]         <= 1'b0;
        responded[id]     <= 1'b0;
        data_done[id]     <= 1'b0;
        age[id]           <= 16'd0;
        held_response[id] <= 16'd0;
        held_either[id]   <= 16'd0;
      end
    end else begin
      for (int id = 0; id < SNOOP_IDS; id++) begin
        if (pending[id]) begin
          logic        ended;
          logic [15:0] answer;
          ended  = 1'b0;
          answer = age[id] - held_either[id];
          if (own_response(id)) begin
            if (!response_data) begin
              ended  = 1'b1;
              answer = age[id] - held_response[id];
            end else if (data_done[id] || own_last_beat(id)) begin
              ended = 1'b1;
            end
          end else if (own_last_beat(id) && responded[id]) begin
            ended = 1'b1;
          end

          if (ended) begin
            hsb_snoop_answer(int'(answer), int'(ready[id]));
            pending[id] <= 1'b0;
            if (answer > 16'(ANSWER_LIMIT)) begin
              $display("%m: snoop id %0d answered after %0d cycles", id, answer);
              if (!late[id]) hsb_snoop_late();
            end
          end else if (!late[id] && resolved[id] && answer > 16'(ANSWER_LIMIT)) begin
            $display("%m: snoop id %0d not answered after %0d cycles", id, answer);
            hsb_snoop_late();
            late[id] <= 1'b1;
          end

          if (own_response(id)) responded[id] <= 1'b1;
          if (own_last_beat(id)) data_done[id] <= 1'b1;
          if (!m_srsp_ready || !m_wdat_ready) ready[id] <= 1'b0;
          if (age[id] != COUNT_TOP) age[id] <= age[id] + 16'd1;
          if (!responded[id] && response_held) begin
            held_response[id] <= held_response[id] + 16'd1;
            held_either[id]   <= held_either[id] + 16'd1;
          end else if (!data_done[id] && data_held) begin
            held_either[id] <= held_either[id] + 16'd1;
          end
        end
      end

      // a snoop parked or nacked on a line locked at its acceptance is left out
      if (result_first && pending[l1_snp_res_id]) begin
        if (result_locked) begin
          pending[l1_snp_res_id] <= 1'b0;
          hsb_snoop_excluded(int'(l1_snp_res_action == `HSB_SACT_NACK));
        end else begin
          resolved[l1_snp_res_id] <= 1'b1;
        end
      end

      // a lock op in m0 when the snoop is accepted is ahead of it
      if (accept_last_reg && lock_event && lock_line == accept_line_reg)
        locked_in[accept_id_reg] <= 1'b1;

      if (accept) begin
        hsb_snoop_accepted();
        pending[m_snp_id]       <= 1'b1;
        resolved[m_snp_id]      <= 1'b0;
        late[m_snp_id]          <= 1'b0;
        locked_in[m_snp_id]     <= accept_locked || (lock_event && lock_line == m_snp_line);
        ready[m_snp_id]         <= 1'b1;
        responded[m_snp_id]     <= 1'b0;
        data_done[m_snp_id]     <= 1'b0;
        age[m_snp_id]           <= 16'd1;
        held_response[m_snp_id] <= 16'd0;
        held_either[m_snp_id]   <= 16'd0;
      end
    end
  end

  // snoop trace on +snoop_trace, cycles counted from the first clock edge
  bit          trace;
  logic [31:0] cycle;

  initial trace = $test$plusargs("snoop_trace");

  always_ff @(posedge clk) begin
    if (rst) cycle <= 32'd0;
    else cycle <= cycle + 32'd1;
  end

  always_ff @(posedge clk) begin
    if (trace && !rst) begin
      if (accept)
        $display(
            "%m %0d: accept id %0d line %h locked %0d", cycle, m_snp_id, m_snp_line, accept_locked
        );
      if (l1_snp_res_valid)
        $display(
            "%m %0d: result id %0d action %0d replay %0d",
            cycle,
            l1_snp_res_id,
            l1_snp_res_action,
            l1_snp_res_replay
        );
      if (m_srsp_valid)
        $display(
            "%m %0d: response id %0d opcode %0d taken %0d",
            cycle,
            m_srsp_id,
            m_srsp_opcode,
            m_srsp_ready
        );
      if (m_wdat_valid)
        $display(
            "%m %0d: data kind %0d id %0d last %0d taken %0d",
            cycle,
            m_wdat_kind,
            m_wdat_id,
            m_wdat_last,
            m_wdat_ready
        );
      if (lock_event) $display("%m %0d: lock line %h", cycle, lock_line);
      if (unlock) $display("%m %0d: unlock", cycle);
    end
  end

  a_lock_order :
  assert property (@(posedge clk) disable iff (rst)
      result_first && result_locked && pending[l1_snp_res_id] |-> locked_in[l1_snp_res_id])
  else $error("hsb_snp: snoop parked or nacked on a line locked after its acceptance");

  a_id_reuse :
  assert property (@(posedge clk) disable iff (rst) accept |-> !pending[m_snp_id])
  else $error("hsb_snp: snoop id %0d sent again before its answer ended", m_snp_id);

  c_answer_with_data :
  cover property (@(posedge clk) disable iff (rst) data_last_fire);
  c_answer_data_held :
  cover property (@(posedge clk) disable iff (rst) data_held && m_wdat_kind == `HSB_WDAT_SNOOP);
  c_answer_ends_on_beat :
  cover property (@(posedge clk) disable iff (rst)
      data_last_fire && responded[m_wdat_id] && pending[m_wdat_id]);

endmodule

bind hsb_top hsb_snp_answer_checker #(
    .GROUP_LINES  (GROUP_LINES),
    .SNOOP_ID_BITS(SNOOP_ID_BITS)
) u_snp_answer_checker (
    .clk              (clk),
    .rst              (rst),
    .m_snp_valid      (m_snp_valid),
    .m_snp_ready      (m_snp_ready),
    .m_snp_id         (m_snp_id),
    .m_snp_line       (m_snp_line),
    .m_srsp_valid     (m_srsp_valid),
    .m_srsp_ready     (m_srsp_ready),
    .m_srsp_opcode    (m_srsp_opcode),
    .m_srsp_id        (m_srsp_id),
    .m_wdat_valid     (m_wdat_valid),
    .m_wdat_ready     (m_wdat_ready),
    .m_wdat_kind      (m_wdat_kind),
    .m_wdat_id        (m_wdat_id),
    .m_wdat_last      (m_wdat_last),
    .l1_snp_res_valid (l1_snp_res_valid),
    .l1_snp_res_action(l1_snp_res_action),
    .l1_snp_res_replay(l1_snp_res_replay),
    .l1_snp_res_id    (l1_snp_res_id),
    .lock_event       (u_l1.update_valid && u_l1.update_lock),
    .lock_line        (u_l1.u_pipe.m1_line_reg),
    .unlock           (grp_l1_unlock)
);
