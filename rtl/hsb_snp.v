`include "hsb_defs.vh"

module hsb_snp #(
    parameter GROUP_LINES   = 16,
    parameter SNOOP_ID_BITS = 8,
    parameter TXN_ID_BITS   = 6
) (
    input wire clk,
    input wire rst,

    // l2 snoops
    input  wire                           m_snp_valid,
    output wire                           m_snp_ready,
    input  wire [                    1:0] m_snp_opcode,
    input  wire [      SNOOP_ID_BITS-1:0] m_snp_id,
    input  wire [`HSB_LINE_ADDR_BITS-1:0] m_snp_line,

    // l2 snoop responses and completion acknowledgements
    output wire                     m_srsp_valid,
    input  wire                     m_srsp_ready,
    output wire [              1:0] m_srsp_opcode,
    output wire [SNOOP_ID_BITS-1:0] m_srsp_id,
    output wire                     m_srsp_state,

    // snoops into the maintenance pipeline
    output wire                           snp_l1_valid,
    output wire                           snp_l1_replay,
    output wire [                    1:0] snp_l1_opcode,
    output wire [`HSB_LINE_ADDR_BITS-1:0] snp_l1_line,
    output wire [      SNOOP_ID_BITS-1:0] snp_l1_id,
    output wire [$clog2(GROUP_LINES)-1:0] snp_l1_slot,
    input  wire                           l1_snp_ready,

    // snoop results from m2
    input wire                           l1_snp_res_valid,
    input wire [                    1:0] l1_snp_res_action,
    input wire                           l1_snp_res_state,
    input wire                           l1_snp_res_replay,
    input wire [      SNOOP_ID_BITS-1:0] l1_snp_res_id,
    input wire [                    1:0] l1_snp_res_opcode,
    input wire [`HSB_LINE_ADDR_BITS-1:0] l1_snp_res_line,
    input wire [$clog2(GROUP_LINES)-1:0] l1_snp_res_slot,

    // parking control
    input  wire grp_l1_unlock,
    output wire snp_park_empty,

    // completion acknowledgements and outbound queue level
    input  wire                   mshr_snp_ack_valid,
    input  wire [TXN_ID_BITS-1:0] mshr_snp_ack_id,
    output wire                   snp_mshr_ack_ready,
    input  wire                   mshr_snp_obq_high,

    // outbound data channel seen from the mshr side
    input  wire mshr_snp_beat,
    input  wire mshr_snp_wdat_stall,
    input  wire mshr_snp_wb_busy,
    output wire snp_mshr_wb_hold,

    // notices
    input  wire                           l1_notice_valid,
    input  wire [`HSB_LINE_ADDR_BITS-1:0] l1_notice_line,
    output wire                           s_notice_valid,
    output wire [`HSB_LINE_ADDR_BITS-1:0] s_notice_line,

    // events and errors
    output wire snp_ev_park,
    output wire snp_ev_nack,
    output wire snp_err
);

  localparam LINE_BITS = `HSB_LINE_ADDR_BITS;
  localparam SLOT_BITS = $clog2(GROUP_LINES);
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_PTR_BITS = 2;
  localparam LIMIT_BITS = 4;
  localparam RSP_DEPTH = 8;
  localparam RSP_PTR_BITS = 3;
  localparam BEAT_BITS = 5;
  localparam HORIZON_BITS = 6;
  localparam [HORIZON_BITS-1:0] ANSWER_LIMIT = 6'd12;
  localparam [HORIZON_BITS-1:0] DATA_ARRIVAL = 6'd6;
  localparam [HORIZON_BITS-1:0] RESOLVED_ARRIVAL = 6'd2;
  localparam PENDING_MAX = 8;
  localparam [HORIZON_BITS-1:0] BEAT_COST = 6'd2;
  localparam [HORIZON_BITS-1:0] LINE_COST = 6'd4;
  localparam [HORIZON_BITS-1:0] RSP_ARRIVAL = 6'd4;
  localparam [HORIZON_BITS-1:0] ACK_PASSES = 6'd2;
  localparam [BEAT_BITS-1:0] OWED_ROOM = 5'd10;
  localparam [HORIZON_BITS-1:0] OVERTAKE_LIMIT = ANSWER_LIMIT - BEAT_COST;
  localparam GAP_BITS = 4;
  localparam [GAP_BITS-1:0] ACK_GAP = {GAP_BITS{1'b1}};

  localparam SLOT_FREE = 2'd0;
  localparam SLOT_PARKED = 2'd1;
  localparam SLOT_READY = 2'd2;
  localparam SLOT_FLIGHT = 2'd3;

  integer                    slot;
  integer                    index;

  // acceptance
  reg     [             2:0] accept_history_reg;
  reg     [QUEUE_PTR_BITS:0] queue_count_reg;
  reg     [  LIMIT_BITS-1:0] outstanding_reg;
  wire                       fit;
  wire                       replay_fit;
  wire                       replay_waiting;
  wire                       accept;

  assign m_snp_ready = !(&accept_history_reg) && !mshr_snp_obq_high &&
      queue_count_reg != QUEUE_DEPTH && !replay_waiting && fit;
  assign accept = m_snp_valid && m_snp_ready;

  always @(posedge clk) begin
    if (rst) accept_history_reg <= 3'b000;
    else accept_history_reg <= {accept_history_reg[1:0], accept};
  end

  // input queue
  reg  [               1:0] queue_opcode_reg[0:QUEUE_DEPTH-1];
  reg  [ SNOOP_ID_BITS-1:0] queue_id_reg    [0:QUEUE_DEPTH-1];
  reg  [     LINE_BITS-1:0] queue_line_reg  [0:QUEUE_DEPTH-1];
  reg  [QUEUE_PTR_BITS-1:0] queue_head_reg;
  reg  [QUEUE_PTR_BITS-1:0] queue_tail_reg;
  wire                      queue_pop;

  always @(posedge clk) begin
    if (accept) begin
      queue_opcode_reg[queue_tail_reg] <= m_snp_opcode;
      queue_id_reg[queue_tail_reg]     <= m_snp_id;
      queue_line_reg[queue_tail_reg]   <= m_snp_line;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      queue_head_reg  <= {QUEUE_PTR_BITS{1'b0}};
      queue_tail_reg  <= {QUEUE_PTR_BITS{1'b0}};
      queue_count_reg <= {(QUEUE_PTR_BITS + 1) {1'b0}};
    end else begin
      if (accept) queue_tail_reg <= queue_tail_reg + 1'b1;
      if (queue_pop) queue_head_reg <= queue_head_reg + 1'b1;
      queue_count_reg <= queue_count_reg + {{QUEUE_PTR_BITS{1'b0}}, accept} -
          {{QUEUE_PTR_BITS{1'b0}}, queue_pop};
    end
  end

  // parking slots
  reg [              1:0] slot_state_reg  [0:GROUP_LINES-1];
  reg [              1:0] slot_opcode_reg [0:GROUP_LINES-1];
  reg [SNOOP_ID_BITS-1:0] slot_id_reg     [0:GROUP_LINES-1];
  reg [    LINE_BITS-1:0] slot_line_reg   [0:GROUP_LINES-1];
  reg                     unlock_last_reg;

  reg [  GROUP_LINES-1:0] slot_busy;
  reg [  GROUP_LINES-1:0] slot_match;
  reg                     replay_any;
  reg [    SLOT_BITS-1:0] replay_slot;
  reg                     free_any;
  reg [    SLOT_BITS-1:0] free_slot;

  always @(*) begin
    replay_any  = 1'b0;
    replay_slot = {SLOT_BITS{1'b0}};
    free_any    = 1'b0;
    free_slot   = {SLOT_BITS{1'b0}};
    for (slot = GROUP_LINES - 1; slot >= 0; slot = slot - 1) begin
      slot_busy[slot]  = slot_state_reg[slot] != SLOT_FREE;
      slot_match[slot] = slot_busy[slot] && slot_line_reg[slot] == l1_snp_res_line;
      if (slot_state_reg[slot] == SLOT_READY) begin
        replay_any  = 1'b1;
        replay_slot = slot[SLOT_BITS-1:0];
      end
      if (!slot_busy[slot]) begin
        free_any  = 1'b1;
        free_slot = slot[SLOT_BITS-1:0];
      end
    end
  end

  // issue into the maintenance pipeline
  reg                  issue_hold_reg;
  reg                  issue_hold_replay_reg;
  reg  [SLOT_BITS-1:0] issue_hold_slot_reg;
  wire                 queue_any;
  wire                 replay_allowed;
  wire                 issue_replay;
  wire [SLOT_BITS-1:0] issue_slot;
  wire                 issue_fire;
  wire                 replay_fire;
  wire                 replay_start;

  // Queued snoops go first and a replay only into an empty queue. New snoops are held at the
  // port while a replay waits, so the parking buffer empties under any snoop traffic. A replay
  // has no answer limit and its line queues behind every earlier one, so it only needs room.
  assign queue_any = queue_count_reg != 0;
  assign replay_waiting = replay_any;
  assign replay_allowed = replay_any && !queue_any && !mshr_snp_obq_high && replay_fit;

  // a presented snoop holds until taken, even if the choice inputs change meanwhile
  assign issue_replay = issue_hold_reg ? issue_hold_replay_reg : replay_allowed;
  assign issue_slot = issue_hold_reg ? issue_hold_slot_reg : replay_slot;

  assign snp_l1_valid = !rst && (issue_hold_reg || queue_any || replay_allowed);
  assign snp_l1_replay = issue_replay;
  assign snp_l1_opcode = issue_replay ? slot_opcode_reg[issue_slot] : queue_opcode_reg[queue_head_reg];
  assign snp_l1_line = issue_replay ? slot_line_reg[issue_slot] : queue_line_reg[queue_head_reg];
  assign snp_l1_id = issue_replay ? slot_id_reg[issue_slot] : queue_id_reg[queue_head_reg];
  assign snp_l1_slot = issue_replay ? issue_slot : {SLOT_BITS{1'b0}};

  assign issue_fire = snp_l1_valid && l1_snp_ready;
  assign replay_fire = issue_fire && issue_replay;
  assign queue_pop = issue_fire && !issue_replay;

  // a replay is charged from its first cycle on the port, because a held one goes in whatever
  // the owed work has become
  assign replay_start = snp_l1_valid && issue_replay && !issue_hold_reg;

  always @(posedge clk) begin
    if (rst) begin
      issue_hold_reg        <= 1'b0;
      issue_hold_replay_reg <= 1'b0;
      issue_hold_slot_reg   <= {SLOT_BITS{1'b0}};
    end else begin
      issue_hold_reg        <= snp_l1_valid && !l1_snp_ready;
      issue_hold_replay_reg <= issue_replay;
      issue_hold_slot_reg   <= issue_slot;
    end
  end

  // results
  wire result_park;
  wire result_new;
  wire result_error;
  wire park_write;
  wire park_ready;
  wire rsp_push;

  assign result_park = l1_snp_res_valid && l1_snp_res_action == `HSB_SACT_PARK;
  assign result_new = l1_snp_res_valid && !l1_snp_res_replay;
  assign result_error = result_new && (|slot_match || (result_park && !free_any));
  assign park_write = result_park && !l1_snp_res_replay && !result_error;
  assign rsp_push = l1_snp_res_valid && l1_snp_res_action != `HSB_SACT_PARK && !result_error;

  // a snoop whose m1 saw the lock just before the unlock parks after the unlock pulse
  assign park_ready = grp_l1_unlock || unlock_last_reg;

  always @(posedge clk) begin
    if (park_write) begin
      slot_opcode_reg[free_slot] <= l1_snp_res_opcode;
      slot_id_reg[free_slot]     <= l1_snp_res_id;
      slot_line_reg[free_slot]   <= l1_snp_res_line;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      unlock_last_reg <= 1'b0;
      for (index = 0; index < GROUP_LINES; index = index + 1) slot_state_reg[index] <= SLOT_FREE;
    end else begin
      unlock_last_reg <= grp_l1_unlock;
      for (index = 0; index < GROUP_LINES; index = index + 1) begin
        if (park_write && free_slot == index[SLOT_BITS-1:0])
          slot_state_reg[index] <= park_ready ? SLOT_READY : SLOT_PARKED;
        else if (replay_fire && issue_slot == index[SLOT_BITS-1:0])
          slot_state_reg[index] <= SLOT_FLIGHT;
        else if (l1_snp_res_valid && l1_snp_res_replay && l1_snp_res_slot == index[SLOT_BITS-1:0])
          slot_state_reg[index] <= result_park ? (park_ready ? SLOT_READY : SLOT_PARKED) : SLOT_FREE;
        else if (grp_l1_unlock && slot_state_reg[index] == SLOT_PARKED)
          slot_state_reg[index] <= SLOT_READY;
      end
    end
  end

  // a park result or an unlock in this cycle can still fill a slot next cycle
  assign snp_park_empty = !(|slot_busy) && !result_park && !grp_l1_unlock;

  // response fifo
  reg  [              1:0] rsp_opcode_reg[0:RSP_DEPTH-1];
  reg  [SNOOP_ID_BITS-1:0] rsp_id_reg    [0:RSP_DEPTH-1];
  reg                      rsp_state_reg [0:RSP_DEPTH-1];
  reg  [ RSP_PTR_BITS-1:0] rsp_head_reg;
  reg  [ RSP_PTR_BITS-1:0] rsp_tail_reg;
  reg  [   RSP_PTR_BITS:0] rsp_count_reg;
  reg  [              1:0] rsp_opcode;
  wire                     rsp_pop;

  always @(*) begin
    case (l1_snp_res_action)
      `HSB_SACT_RESP_DATA: rsp_opcode = `HSB_SRSP_RESP_DATA;
      `HSB_SACT_NACK:      rsp_opcode = `HSB_SRSP_NACK;
      default:             rsp_opcode = `HSB_SRSP_RESP;
    endcase
  end

  always @(posedge clk) begin
    if (rsp_push) begin
      rsp_opcode_reg[rsp_tail_reg] <= rsp_opcode;
      rsp_id_reg[rsp_tail_reg]     <= l1_snp_res_id;
      rsp_state_reg[rsp_tail_reg]  <= l1_snp_res_state;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rsp_head_reg  <= {RSP_PTR_BITS{1'b0}};
      rsp_tail_reg  <= {RSP_PTR_BITS{1'b0}};
      rsp_count_reg <= {(RSP_PTR_BITS + 1) {1'b0}};
    end else begin
      if (rsp_push) rsp_tail_reg <= rsp_tail_reg + 1'b1;
      if (rsp_pop) rsp_head_reg <= rsp_head_reg + 1'b1;
      rsp_count_reg <= rsp_count_reg + {{RSP_PTR_BITS{1'b0}}, rsp_push} -
          {{RSP_PTR_BITS{1'b0}}, rsp_pop};
    end
  end

  // outstanding snoops, accepted or replayed, until answered or parked
  always @(posedge clk) begin
    if (rst) outstanding_reg <= {LIMIT_BITS{1'b0}};
    else
      outstanding_reg <= outstanding_reg + {{(LIMIT_BITS - 1) {1'b0}}, accept} +
          {{(LIMIT_BITS - 1) {1'b0}}, replay_start} - {{(LIMIT_BITS - 1) {1'b0}}, rsp_pop} -
          {{(LIMIT_BITS - 1) {1'b0}}, result_park || result_error};
  end

  // Owed work. Every charged snoop (accepted, or a replay on the port) owes a response and two
  // beats until its result shows that it sends no data. The data horizon is the sum of the line
  // costs of the snoops without a result, on top of the later of their arrival bound and
  // resolved_horizon_reg, which bounds the beats of the snoops with data. It counts only cycles
  // in which m_wdat refuses no transfer while a beat is owed. rsp_horizon_reg does the same for
  // the owed responses on m_srsp. A snoop that waits on a channel counts no more cycles than
  // that channel's horizon does.
  reg  [   BEAT_BITS-1:0] owed_beats_reg;
  reg  [  LIMIT_BITS-1:0] pending_reg;
  reg  [ PENDING_MAX-1:0] pending_wide_reg;
  reg  [HORIZON_BITS-1:0] pending_cost_reg;
  reg  [HORIZON_BITS-1:0] resolved_horizon_reg;
  reg  [HORIZON_BITS-1:0] rsp_horizon_reg;
  reg  [HORIZON_BITS-1:0] last_cost_reg;
  reg  [HORIZON_BITS-1:0] hold_reg;
  reg  [ PENDING_MAX-1:0] pending_wide_next;
  wire                    charge;
  wire                    result_dataless;
  wire                    result_cost_wide;
  wire                    data_tick;
  wire                    rsp_tick;
  wire [HORIZON_BITS-1:0] line_cost;
  wire [HORIZON_BITS-1:0] result_cost;
  wire [HORIZON_BITS-1:0] resolved_dec;
  wire [HORIZON_BITS-1:0] resolved_start;
  wire [HORIZON_BITS-1:0] rsp_horizon_dec;
  wire [  HORIZON_BITS:0] data_horizon;
  wire [  HORIZON_BITS:0] data_cost;
  wire [HORIZON_BITS-1:0] rsp_start;
  wire [HORIZON_BITS-1:0] rsp_cost;
  wire [  LIMIT_BITS-1:0] pending_after;
  wire                    overtake_ok;

  assign charge = accept || replay_start;
  assign result_dataless = l1_snp_res_valid &&
      (l1_snp_res_action != `HSB_SACT_RESP_DATA || result_error);
  assign data_tick = !(mshr_snp_wdat_stall && owed_beats_reg != 0);
  assign rsp_tick = !(m_srsp_valid && !m_srsp_ready && outstanding_reg != 0);

  // A snoop charged while a write-back is in flight keeps room for the two write-back beats
  // that may pass its line. One charged without it holds back every new write-back until its
  // answer is due.
  assign line_cost = mshr_snp_wb_busy ? LINE_COST : BEAT_COST;
  assign snp_mshr_wb_hold = hold_reg != 0;

  // the check reads no ready input, so m_snp_ready never depends on another channel
  // one more bit, so that a sum never wraps below the limit
  assign data_horizon = {1'b0, resolved_horizon_reg > DATA_ARRIVAL ? resolved_horizon_reg :
      DATA_ARRIVAL} + {1'b0, pending_cost_reg};
  assign data_cost = data_horizon + {1'b0, line_cost};
  assign rsp_start = rsp_horizon_reg > RSP_ARRIVAL ? rsp_horizon_reg : RSP_ARRIVAL;
  assign rsp_cost = rsp_start + 1'b1;

  // A line answered from a write-back buffer is queued in M1 and can pass the line of the
  // snoop just ahead of it, so that snoop must have kept room for two more beats.
  assign overtake_ok = pending_reg == 0 || last_cost_reg <= OVERTAKE_LIMIT;

  assign replay_fit = overtake_ok && outstanding_reg < RSP_DEPTH &&
      owed_beats_reg <= OWED_ROOM && pending_reg < PENDING_MAX;
  assign fit = data_cost <= {1'b0, ANSWER_LIMIT} && rsp_cost + ACK_PASSES <= ANSWER_LIMIT && replay_fit;

  // results come back in charge order, the oldest cost in bit 0
  assign result_cost_wide = pending_wide_reg[0];
  assign result_cost = result_cost_wide ? LINE_COST : BEAT_COST;
  assign pending_after = pending_reg - {{(LIMIT_BITS - 1) {1'b0}}, l1_snp_res_valid};

  always @(*) begin
    pending_wide_next = l1_snp_res_valid ? pending_wide_reg >> 1 : pending_wide_reg;
    for (index = 0; index < PENDING_MAX; index = index + 1)
    if (charge && pending_after == index[LIMIT_BITS-1:0])
      pending_wide_next[index] = line_cost == LINE_COST;
  end

  // A resolved line is queued within a cycle of its result.
  assign resolved_dec = owed_beats_reg == {pending_reg, 1'b0} ? {HORIZON_BITS{1'b0}} :
      data_tick && resolved_horizon_reg != 0 ? resolved_horizon_reg - 1'b1 : resolved_horizon_reg;
  assign resolved_start = resolved_dec > RESOLVED_ARRIVAL ? resolved_dec : RESOLVED_ARRIVAL;

  assign rsp_horizon_dec = outstanding_reg == 0 ? {HORIZON_BITS{1'b0}} :
      rsp_tick && rsp_horizon_reg != 0 ? rsp_horizon_reg - 1'b1 : rsp_horizon_reg;

  always @(posedge clk) begin
    if (rst) begin
      owed_beats_reg       <= {BEAT_BITS{1'b0}};
      pending_reg          <= {LIMIT_BITS{1'b0}};
      pending_wide_reg     <= {PENDING_MAX{1'b0}};
      pending_cost_reg     <= {HORIZON_BITS{1'b0}};
      resolved_horizon_reg <= {HORIZON_BITS{1'b0}};
      rsp_horizon_reg      <= {HORIZON_BITS{1'b0}};
      last_cost_reg        <= {HORIZON_BITS{1'b0}};
      hold_reg             <= {HORIZON_BITS{1'b0}};
    end else begin
      owed_beats_reg <= owed_beats_reg + {{(BEAT_BITS - 2) {1'b0}}, charge, 1'b0} -
          {{(BEAT_BITS - 2) {1'b0}}, result_dataless, 1'b0} -
          {{(BEAT_BITS - 1) {1'b0}}, mshr_snp_beat};
      pending_reg <= pending_after + {{(LIMIT_BITS - 1) {1'b0}}, charge};
      pending_wide_reg <= pending_wide_next;
      pending_cost_reg <= pending_cost_reg + (charge ? line_cost : {HORIZON_BITS{1'b0}}) -
          (l1_snp_res_valid ? result_cost : {HORIZON_BITS{1'b0}});

      if (l1_snp_res_valid && !result_dataless)
        resolved_horizon_reg <= resolved_start + result_cost;
      else resolved_horizon_reg <= resolved_dec;

      if (charge) begin
        rsp_horizon_reg <= (rsp_horizon_dec > RSP_ARRIVAL ? rsp_horizon_dec : RSP_ARRIVAL) + 1'b1;
        last_cost_reg   <= data_cost[HORIZON_BITS-1:0];
      end else begin
        rsp_horizon_reg <= rsp_horizon_dec;
      end

      if (charge && !mshr_snp_wb_busy) hold_reg <= ANSWER_LIMIT;
      else if (owed_beats_reg == 0) hold_reg <= {HORIZON_BITS{1'b0}};
      else if (data_tick && hold_reg != 0) hold_reg <= hold_reg - 1'b1;
    end
  end

  // response channel
  reg                      ack_hold_reg;
  reg                      rsp_hold_reg;
  reg  [     GAP_BITS-1:0] ack_gap_reg;
  wire                     ack_select;
  wire [SNOOP_ID_BITS-1:0] ack_id;

  generate
    if (SNOOP_ID_BITS > TXN_ID_BITS) begin : g_ack_pad
      assign ack_id = {{(SNOOP_ID_BITS - TXN_ID_BITS) {1'b0}}, mshr_snp_ack_id};
    end else begin : g_ack_fit
      assign ack_id = mshr_snp_ack_id[SNOOP_ID_BITS-1:0];
    end
  endgenerate

  // A compack that was shown and not taken stays ahead of later responses. A waiting compack
  // may also go ahead of queued responses once in 16 counted cycles, because under backpressure
  // the response queue may never empty, and the home keeps the line and the mshr stays busy
  // until the compack arrives. The gap runs only in cycles that m_srsp refuses nothing while a
  // response is owed, so at most two compacks pass any snoop response.
  wire ack_turn = ack_gap_reg == {GAP_BITS{1'b0}} && !rsp_hold_reg;
  assign ack_select = (ack_hold_reg && mshr_snp_ack_valid)
      || (ack_turn && mshr_snp_ack_valid) || rsp_count_reg == 0;
  assign rsp_pop = !rst && !ack_select && m_srsp_ready;
  assign snp_mshr_ack_ready = !rst && ack_select && m_srsp_ready;

  assign m_srsp_valid = ack_select ? mshr_snp_ack_valid : 1'b1;
  assign m_srsp_opcode = ack_select ? `HSB_SRSP_COMP_ACK : rsp_opcode_reg[rsp_head_reg];
  assign m_srsp_id = ack_select ? ack_id : rsp_id_reg[rsp_head_reg];
  assign m_srsp_state = ack_select ? `HSB_FINAL_I : rsp_state_reg[rsp_head_reg];

  always @(posedge clk) begin
    if (rst) ack_hold_reg <= 1'b0;
    else ack_hold_reg <= ack_select && mshr_snp_ack_valid && !m_srsp_ready;
  end

  always @(posedge clk) begin
    if (rst) rsp_hold_reg <= 1'b0;
    else rsp_hold_reg <= !ack_select && m_srsp_valid && !m_srsp_ready;
  end

  always @(posedge clk) begin
    if (rst) ack_gap_reg <= {GAP_BITS{1'b0}};
    else if (snp_mshr_ack_ready && mshr_snp_ack_valid && rsp_count_reg != 0) ack_gap_reg <= ACK_GAP;
    else if (ack_gap_reg != {GAP_BITS{1'b0}} && rsp_tick) ack_gap_reg <= ack_gap_reg - 1'b1;
  end

  // notices and events
  reg                 notice_valid_reg;
  reg [LINE_BITS-1:0] notice_line_reg;
  reg                 ev_park_reg;
  reg                 ev_nack_reg;
  reg                 err_reg;

  always @(posedge clk) begin
    notice_line_reg <= l1_notice_line;
    if (rst) begin
      notice_valid_reg <= 1'b0;
      ev_park_reg      <= 1'b0;
      ev_nack_reg      <= 1'b0;
      err_reg          <= 1'b0;
    end else begin
      notice_valid_reg <= l1_notice_valid;
      ev_park_reg      <= park_write;
      ev_nack_reg      <= rsp_push && l1_snp_res_action == `HSB_SACT_NACK;
      err_reg          <= result_error;
    end
  end

  assign s_notice_valid = notice_valid_reg;
  assign s_notice_line = notice_line_reg;
  assign snp_ev_park = ev_park_reg;
  assign snp_ev_nack = ev_nack_reg;
  assign snp_err = err_reg;

endmodule
