`include "hsb_defs.vh"

module hsb_snp_checker #(
    parameter GROUP_LINES   = 16,
    parameter SNOOP_ID_BITS = 8
) (
    input logic clk,
    input logic rst,

    input logic                     m_snp_valid,
    input logic                     m_snp_ready,
    input logic [SNOOP_ID_BITS-1:0] m_snp_id,
    input logic [             41:0] m_snp_line,
    input logic                     mshr_snp_obq_high,

    input logic                     m_srsp_valid,
    input logic                     m_srsp_ready,
    input logic [              1:0] m_srsp_opcode,
    input logic [SNOOP_ID_BITS-1:0] m_srsp_id,
    input logic                     m_srsp_state,

    input logic                           snp_l1_valid,
    input logic                           snp_l1_replay,
    input logic [                    1:0] snp_l1_opcode,
    input logic [                   41:0] snp_l1_line,
    input logic [      SNOOP_ID_BITS-1:0] snp_l1_id,
    input logic [$clog2(GROUP_LINES)-1:0] snp_l1_slot,
    input logic                           l1_snp_ready,

    input logic                     l1_snp_res_valid,
    input logic [              1:0] l1_snp_res_action,
    input logic                     l1_snp_res_replay,
    input logic [SNOOP_ID_BITS-1:0] l1_snp_res_id,
    input logic [             41:0] l1_snp_res_line,

    input logic                   mshr_snp_ack_valid,
    input logic                   snp_mshr_ack_ready,
    input logic                   s_notice_valid,
    input logic                   snp_park_empty,
    input logic                   snp_err,
    input logic [GROUP_LINES-1:0] slot_busy,
    input logic [GROUP_LINES-1:0] slot_match,
    input logic                   free_any,
    input logic                   result_error,
    input logic                   rsp_push,
    input logic                   rsp_pop,
    input logic [            3:0] rsp_count_reg,
    input logic [            3:0] outstanding_reg,
    input logic [            4:0] owed_beats_reg,
    input logic [            3:0] pending_reg,
    input logic [            6:0] horizon_reg,
    input logic [            5:0] rsp_horizon_reg,
    input logic [            6:0] data_cost,
    input logic [            5:0] rsp_cost,
    input logic                   replay_any,
    input logic                   replay_start
);

  localparam logic [3:0] RSP_DEPTH = 4'd8;
  localparam logic [5:0] ANSWER_LIMIT = 6'd12;
  localparam logic [5:0] ACK_PASSES = 6'd2;
  localparam logic [4:0] OWED_LIMIT = 5'd12;
  localparam logic [3:0] PENDING_LIMIT = 4'd8;

  localparam int SNOOP_IDS = 1 << SNOOP_ID_BITS;

  logic accept;
  logic park_new;
  logic met_parked;

  assign accept     = m_snp_valid && m_snp_ready;
  assign park_new   = l1_snp_res_valid && !l1_snp_res_replay && l1_snp_res_action == `HSB_SACT_PARK;
  assign met_parked = l1_snp_res_valid && !l1_snp_res_replay && |slot_match;

  // snoops accepted and not yet answered, as the L2 side sees them
  logic        unanswered     [SNOOP_IDS];
  logic [41:0] unanswered_line[SNOOP_IDS];
  logic        snooped_twice;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int id = 0; id < SNOOP_IDS; id++) unanswered[id] <= 1'b0;
    end else begin
      if (m_srsp_valid && m_srsp_ready && m_srsp_opcode != `HSB_SRSP_COMP_ACK)
        unanswered[m_srsp_id] <= 1'b0;
      if (l1_snp_res_valid && !l1_snp_res_replay && result_error) unanswered[l1_snp_res_id] <= 1'b0;
      if (accept) begin
        unanswered[m_snp_id]      <= 1'b1;
        unanswered_line[m_snp_id] <= m_snp_line;
      end
    end
  end

  // another unanswered snoop holds the line of this result
  always_comb begin
    snooped_twice = 1'b0;
    for (int id = 0; id < SNOOP_IDS; id++)
    if (unanswered[id] && SNOOP_ID_BITS'(id) != l1_snp_res_id &&
          unanswered_line[id] == l1_snp_res_line)
      snooped_twice = 1'b1;
  end

  // acceptance rule
  assert property (@(posedge clk) disable iff (rst) accept ##1 accept ##1 accept |=> !accept)
  else $error("hsb_snp: four snoops accepted in four cycles");

  assert property (@(posedge clk) disable iff (rst) mshr_snp_obq_high |-> !m_snp_ready)
  else $error("hsb_snp: snoop ready while the outbound queue is high");

  // the ports of the block are held low in reset by hsb_top
  assert property (@(posedge clk) rst |-> !snp_l1_valid && !snp_mshr_ack_ready)
  else $error("hsb_snp: handshake active in reset");

  // parking buffer and response fifo bounds
  assert property (@(posedge clk) disable iff (rst) park_new && !(|slot_match) |-> free_any)
  else $error("hsb_snp: parking buffer overflow");

  // A second snoop to a line whose snoop is parked or replaying breaks the L2 side's rule of
  // one snoop per line. It must be dropped without a response or a slot, and raise the error.
  assert property (@(posedge clk) disable iff (rst) met_parked |-> result_error && !rsp_push)
  else $error("hsb_snp: a snoop that met a parked line was not dropped");

  assert property (@(posedge clk) disable iff (rst) met_parked |=> snp_err && slot_busy == $past(
      slot_busy
  ))
  else $error("hsb_snp: a dropped snoop raised no error or took a slot");

  assert property (@(posedge clk) disable iff (rst) met_parked |-> snooped_twice)
  else $error("hsb_snp: a snoop met a parked line without a second snoop to it");

  assert property (@(posedge clk) disable iff (rst) snp_err |-> $past(
      l1_snp_res_valid && !l1_snp_res_replay
  ))
  else $error("hsb_snp: error without a snoop result");

  assert property (@(posedge clk) disable iff (rst) rsp_push && !rsp_pop |-> rsp_count_reg < RSP_DEPTH)
  else $error("hsb_snp: response fifo overflow");

  // owed work within the rule
  assert property (@(posedge clk) disable iff (rst)
      accept |-> data_cost <= 7'(ANSWER_LIMIT) && rsp_cost + ACK_PASSES <= ANSWER_LIMIT)
  else $error("hsb_snp: snoop accepted beyond the answer limit");

  assert property (@(posedge clk) disable iff (rst) owed_beats_reg <= OWED_LIMIT)
  else $error("hsb_snp: more beats owed than the outbound queue holds");

  assert property (@(posedge clk) disable iff (rst) 7'(owed_beats_reg) <= horizon_reg)
  else $error("hsb_snp: more beats owed than the horizon allows");

  assert property (@(posedge clk) disable iff (rst) pending_reg <= PENDING_LIMIT)
  else $error("hsb_snp: too many snoops without a result");

  assert property (@(posedge clk) disable iff (rst) replay_any |-> !m_snp_ready)
  else $error("hsb_snp: snoop accepted while a replay waits");

  assert property (@(posedge clk) disable iff (rst) snp_park_empty |-> !(|slot_busy))
  else $error("hsb_snp: park empty with a slot in use");

  // pipeline issue handshake
  assert property (@(posedge clk) disable iff (rst)
      snp_l1_valid && !l1_snp_ready |=> snp_l1_valid && $stable(
      snp_l1_replay
  ) && $stable(
      snp_l1_opcode
  ) && $stable(
      snp_l1_line
  ) && $stable(
      snp_l1_id
  ) && $stable(
      snp_l1_slot
  ))
  else $error("hsb_snp: snoop issue changed before it was taken");

  assert property (@(posedge clk) disable iff (rst) snp_l1_valid && snp_l1_replay && !$past(
      snp_l1_valid && !l1_snp_ready
  ) |-> !mshr_snp_obq_high)
  else $error("hsb_snp: replay issued while the outbound queue is high");

  // response channel
  assert property (@(posedge clk) disable iff (rst)
      m_srsp_valid && !m_srsp_ready |=> m_srsp_valid && $stable(
      m_srsp_opcode
  ) && $stable(
      m_srsp_id
  ) && $stable(
      m_srsp_state
  ))
  else $error("hsb_snp: snoop response changed before it was taken");

  assert property (@(posedge clk) disable iff (rst)
      mshr_snp_ack_valid && snp_mshr_ack_ready |-> m_srsp_valid && m_srsp_ready &&
      m_srsp_opcode == `HSB_SRSP_COMP_ACK)
  else $error("hsb_snp: compack taken but not sent");

  c_accept_three :
  cover property (@(posedge clk) disable iff (rst) accept ##1 accept ##1 accept);
  c_park :
  cover property (@(posedge clk) disable iff (rst) park_new);
  c_park_full :
  cover property (@(posedge clk) disable iff (rst) &slot_busy);
  c_replay :
  cover property (@(posedge clk) disable iff (rst) snp_l1_valid && snp_l1_replay && l1_snp_ready);
  c_prefetch_nack :
  cover property (@(posedge clk) disable iff (rst)
      l1_snp_res_valid && !l1_snp_res_replay && l1_snp_res_action == `HSB_SACT_NACK);
  c_response_stalled :
  cover property (@(posedge clk) disable iff (rst) m_srsp_valid && !m_srsp_ready);

endmodule

bind hsb_snp hsb_snp_checker #(
    .GROUP_LINES  (GROUP_LINES),
    .SNOOP_ID_BITS(SNOOP_ID_BITS)
) u_snp_checker (
    .clk               (clk),
    .rst               (rst),
    .m_snp_valid       (m_snp_valid),
    .m_snp_ready       (m_snp_ready),
    .m_snp_id          (m_snp_id),
    .m_snp_line        (m_snp_line),
    .mshr_snp_obq_high (mshr_snp_obq_high),
    .m_srsp_valid      (m_srsp_valid),
    .m_srsp_ready      (m_srsp_ready),
    .m_srsp_opcode     (m_srsp_opcode),
    .m_srsp_id         (m_srsp_id),
    .m_srsp_state      (m_srsp_state),
    .snp_l1_valid      (snp_l1_valid),
    .snp_l1_replay     (snp_l1_replay),
    .snp_l1_opcode     (snp_l1_opcode),
    .snp_l1_line       (snp_l1_line),
    .snp_l1_id         (snp_l1_id),
    .snp_l1_slot       (snp_l1_slot),
    .l1_snp_ready      (l1_snp_ready),
    .l1_snp_res_valid  (l1_snp_res_valid),
    .l1_snp_res_action (l1_snp_res_action),
    .l1_snp_res_replay (l1_snp_res_replay),
    .l1_snp_res_id     (l1_snp_res_id),
    .l1_snp_res_line   (l1_snp_res_line),
    .mshr_snp_ack_valid(mshr_snp_ack_valid),
    .snp_mshr_ack_ready(snp_mshr_ack_ready),
    .s_notice_valid    (s_notice_valid),
    .snp_park_empty    (snp_park_empty),
    .snp_err           (snp_err),
    .slot_busy         (slot_busy),
    .slot_match        (slot_match),
    .free_any          (free_any),
    .result_error      (result_error),
    .rsp_push          (rsp_push),
    .rsp_pop           (rsp_pop),
    .rsp_count_reg     (rsp_count_reg),
    .outstanding_reg   (outstanding_reg),
    .owed_beats_reg    (owed_beats_reg),
    .pending_reg       (pending_reg),
    .horizon_reg       (data_horizon),
    .rsp_horizon_reg   (rsp_horizon_reg),
    .data_cost         (data_cost),
    .rsp_cost          (rsp_cost),
    .replay_any        (replay_any),
    .replay_start      (replay_start)
);
