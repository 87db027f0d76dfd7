`include "hsb_defs.vh"

module hsb_snp_formal #(
    parameter GROUP_LINES = 2,
    parameter LINE_BITS   = 2,
    parameter TXN_ID_BITS = 2
) (
    input wire clk,
    input wire rst,
    input wire m_snp_valid,
    input wire [1:0] m_snp_opcode,
    input wire [LINE_BITS-1:0] m_snp_short,
    input wire m_srsp_ready,
    input wire l1_snp_ready,
    input wire respond_data,
    input wire lock_now,
    input wire [LINE_BITS-1:0] lock_short,
    input wire grp_l1_unlock,
    input wire mshr_snp_ack_valid,
    input wire [TXN_ID_BITS-1:0] mshr_snp_ack_id,
    input wire mshr_snp_obq_high,
    input wire beat_now,
    input wire wdat_stall,
    input wire wb_busy
);

  localparam SLOT_BITS = $clog2(GROUP_LINES);
  localparam LINES = 1 << LINE_BITS;

  wire m_snp_ready;
  wire m_srsp_valid;
  wire [1:0] m_srsp_opcode;
  wire [LINE_BITS-1:0] m_srsp_id;
  wire snp_l1_valid;
  wire snp_l1_replay;
  wire [1:0] snp_l1_opcode;
  wire [41:0] snp_l1_line;
  wire [LINE_BITS-1:0] snp_l1_id;
  wire [SLOT_BITS-1:0] snp_l1_slot;
  wire snp_park_empty;

  // abstract maintenance pipeline: M1 decides on the lock flops, M2 reports
  reg [LINES-1:0] locked_reg;
  reg m1_valid_reg;
  reg m1_replay_reg;
  reg [1:0] m1_opcode_reg;
  reg [LINE_BITS-1:0] m1_line_reg;
  reg [SLOT_BITS-1:0] m1_slot_reg;
  reg res_valid_reg;
  reg [1:0] res_action_reg;
  reg res_replay_reg;
  reg [1:0] res_opcode_reg;
  reg [LINE_BITS-1:0] res_line_reg;
  reg [SLOT_BITS-1:0] res_slot_reg;
  reg [1:0] m1_action;

  always @* begin
    if (locked_reg[m1_line_reg])
      m1_action = m1_opcode_reg == `HSB_SNP_UNIQUE_PREFETCH ? `HSB_SACT_NACK : `HSB_SACT_PARK;
    else m1_action = respond_data ? `HSB_SACT_RESP_DATA : `HSB_SACT_RESP;
  end

  always @(posedge clk) begin
    if (rst) begin
      locked_reg <= 0;
      m1_valid_reg <= 1'b0;
      res_valid_reg <= 1'b0;
    end else begin
      if (grp_l1_unlock) locked_reg <= 0;
      else if (lock_now) locked_reg[lock_short] <= 1'b1;
      m1_valid_reg <= snp_l1_valid && l1_snp_ready;
      res_valid_reg <= m1_valid_reg;
    end
    m1_replay_reg <= snp_l1_replay;
    m1_opcode_reg <= snp_l1_opcode;
    m1_line_reg <= snp_l1_line[LINE_BITS-1:0];
    m1_slot_reg <= snp_l1_slot;
    res_action_reg <= m1_action;
    res_replay_reg <= m1_replay_reg;
    res_opcode_reg <= m1_opcode_reg;
    res_line_reg <= m1_line_reg;
    res_slot_reg <= m1_slot_reg;
  end

  // abstract data channel: two beats per data result, sent in any later cycle
  reg [4:0] data_beats_reg;
  wire snoop_beat = beat_now && data_beats_reg != 0;

  always @(posedge clk) begin
    if (rst) data_beats_reg <= 0;
    else
      data_beats_reg <= data_beats_reg +
          (res_valid_reg && res_action_reg == `HSB_SACT_RESP_DATA ? 5'd2 : 5'd0) - {4'd0, snoop_beat};
  end

  hsb_snp #(
      .GROUP_LINES  (GROUP_LINES),
      .SNOOP_ID_BITS(LINE_BITS),
      .TXN_ID_BITS  (TXN_ID_BITS)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .m_snp_valid       (m_snp_valid),
      .m_snp_ready       (m_snp_ready),
      .m_snp_opcode      (m_snp_opcode),
      .m_snp_id          (m_snp_short),
      .m_snp_line        ({{(42 - LINE_BITS) {1'b0}}, m_snp_short}),
      .m_srsp_valid      (m_srsp_valid),
      .m_srsp_ready      (m_srsp_ready),
      .m_srsp_opcode     (m_srsp_opcode),
      .m_srsp_id         (m_srsp_id),
      .m_srsp_state      (),
      .snp_l1_valid      (snp_l1_valid),
      .snp_l1_replay     (snp_l1_replay),
      .snp_l1_opcode     (snp_l1_opcode),
      .snp_l1_line       (snp_l1_line),
      .snp_l1_id         (snp_l1_id),
      .snp_l1_slot       (snp_l1_slot),
      .l1_snp_ready      (l1_snp_ready),
      .l1_snp_res_valid  (res_valid_reg),
      .l1_snp_res_action (res_action_reg),
      .l1_snp_res_state  (`HSB_FINAL_I),
      .l1_snp_res_replay (res_replay_reg),
      .l1_snp_res_id     (res_line_reg),
      .l1_snp_res_opcode (res_opcode_reg),
      .l1_snp_res_line   ({{(42 - LINE_BITS) {1'b0}}, res_line_reg}),
      .l1_snp_res_slot   (res_slot_reg),
      .grp_l1_unlock     (grp_l1_unlock),
      .snp_park_empty    (snp_park_empty),
      .mshr_snp_ack_valid(mshr_snp_ack_valid),
      .mshr_snp_ack_id   (mshr_snp_ack_id),
      .snp_mshr_ack_ready(),
      .mshr_snp_obq_high (mshr_snp_obq_high),
      .mshr_snp_beat     (snoop_beat),
      .mshr_snp_wdat_stall(wdat_stall),
      .mshr_snp_wb_busy  (wb_busy),
      .snp_mshr_wb_hold  (),
      .l1_notice_valid   (1'b0),
      .l1_notice_line    (42'd0),
      .s_notice_valid    (),
      .s_notice_line     (),
      .snp_ev_park       (),
      .snp_ev_nack       (),
      .snp_err           ()
  );

  // home side: one snoop per line until its answer, the snoop id names the line
  reg started_reg = 1'b0;
  reg [LINES-1:0] snooped_reg;
  reg phase_reg;

  wire answer = m_srsp_valid && m_srsp_ready && m_srsp_opcode != `HSB_SRSP_COMP_ACK;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (rst) begin
      snooped_reg <= 0;
      phase_reg <= 1'b0;
    end else begin
      if (answer) snooped_reg[m_srsp_id] <= 1'b0;
      if (m_snp_valid && m_snp_ready) snooped_reg[m_snp_short] <= 1'b1;
      if (grp_l1_unlock) phase_reg <= 1'b0;
      else if (lock_now) phase_reg <= 1'b1;
    end
  end

  always @* begin
    if (!started_reg) assume (rst);
    assume (!m_snp_valid || !snooped_reg[m_snp_short]);
    assume (m_snp_opcode != 2'd3);

    // a lock phase takes at most a group of lines and starts with the parking buffer empty
    assume (!lock_now || $countones(locked_reg) < GROUP_LINES && (phase_reg || snp_park_empty));
    assume (!(lock_now && m1_valid_reg));
  end

  // responses drain at once
  always @* assume (m_srsp_ready && !mshr_snp_ack_valid);

  always @* begin
    if (!rst) begin
      snp_no_overflow : assert (!(res_valid_reg && res_action_reg == `HSB_SACT_PARK &&
                                  !res_replay_reg && !dut.free_any));
      snp_no_error : assert (!dut.result_error);
      snp_replay_first : assert (!(dut.replay_any && m_snp_ready));
      snp_accept_fits : assert (!dut.accept || dut.data_cost <= 7'd12 && dut.rsp_cost <= 6'd10);
      snp_owed_bound : assert (dut.owed_beats_reg <= 5'd12 && dut.outstanding_reg <= 4'd8);
    end
  end

  // Strengthening for the induction. Every outstanding snoop sits in exactly one place, on a
  // line that the home node holds, and in a lock phase every parked or parking snoop is on a
  // locked line, so the parked and parking snoops never outnumber the locks.
  localparam QUEUE_DEPTH = 4;
  localparam RSP_DEPTH = 8;

  reg [3:0] line_count[0:LINES-1];
  reg [LINE_BITS-1:0] item_line;
  reg [41:0] queued_line;
  reg [2:0] parking;
  reg [3:0] in_flight;
  reg invariant_ok;
  reg [5:0] wide_cost;
  integer item;
  integer line;

  always @* begin
    for (line = 0; line < LINES; line = line + 1) line_count[line] = 0;
    for (item = 0; item < QUEUE_DEPTH; item = item + 1) begin
      if (item < dut.queue_count_reg) begin
        item_line = dut.queue_line_reg[(dut.queue_head_reg+item)%QUEUE_DEPTH][LINE_BITS-1:0];
        line_count[item_line] = line_count[item_line] + 1;
      end
    end
    for (item = 0; item < GROUP_LINES; item = item + 1) begin
      if (dut.slot_state_reg[item] != 2'd0) begin
        item_line = dut.slot_line_reg[item][LINE_BITS-1:0];
        line_count[item_line] = line_count[item_line] + 1;
      end
    end
    if (m1_valid_reg && !m1_replay_reg) line_count[m1_line_reg] = line_count[m1_line_reg] + 1;
    if (res_valid_reg && !res_replay_reg) line_count[res_line_reg] = line_count[res_line_reg] + 1;
    for (item = 0; item < RSP_DEPTH; item = item + 1) begin
      if (item < dut.rsp_count_reg) begin
        item_line = dut.rsp_id_reg[(dut.rsp_head_reg+item)%RSP_DEPTH];
        line_count[item_line] = line_count[item_line] + 1;
      end
    end

    parking = (m1_valid_reg && !m1_replay_reg && locked_reg[m1_line_reg]) +
        (res_valid_reg && !res_replay_reg && res_action_reg == `HSB_SACT_PARK);
    for (item = 0; item < GROUP_LINES; item = item + 1)
      parking = parking + (dut.slot_state_reg[item] != 2'd0);
    in_flight = dut.queue_count_reg + m1_valid_reg + res_valid_reg + dut.rsp_count_reg +
        (dut.issue_hold_reg && dut.issue_hold_replay_reg);
  end

  always @* begin
    invariant_ok = 1'b1;

    // one place per snoop, and the line and id of each queued or parked snoop agree
    for (line = 0; line < LINES; line = line + 1)
      if (line_count[line] != {3'd0, snooped_reg[line]}) invariant_ok = 1'b0;
    for (item = 0; item < QUEUE_DEPTH; item = item + 1) begin
      queued_line = dut.queue_line_reg[(dut.queue_head_reg+item)%QUEUE_DEPTH];
      if (item < dut.queue_count_reg && (queued_line[41:LINE_BITS] != 0 ||
          dut.queue_id_reg[(dut.queue_head_reg+item)%QUEUE_DEPTH] != queued_line[LINE_BITS-1:0]))
        invariant_ok = 1'b0;
    end
    for (item = 0; item < GROUP_LINES; item = item + 1)
      if (dut.slot_state_reg[item] != 2'd0 && (dut.slot_line_reg[item][41:LINE_BITS] != 0 ||
          dut.slot_id_reg[item] != dut.slot_line_reg[item][LINE_BITS-1:0]))
        invariant_ok = 1'b0;

    // a replay on the port or in the pipeline belongs to its slot
    if (dut.issue_hold_reg && dut.issue_hold_replay_reg &&
        dut.slot_state_reg[dut.issue_hold_slot_reg] != 2'd2)
      invariant_ok = 1'b0;
    if (dut.issue_hold_reg && !dut.issue_hold_replay_reg && dut.queue_count_reg == 0)
      invariant_ok = 1'b0;
    if (m1_valid_reg && m1_replay_reg && (dut.slot_state_reg[m1_slot_reg] != 2'd3 ||
        dut.slot_line_reg[m1_slot_reg][LINE_BITS-1:0] != m1_line_reg))
      invariant_ok = 1'b0;
    if (res_valid_reg && res_replay_reg && (dut.slot_state_reg[res_slot_reg] != 2'd3 ||
        dut.slot_line_reg[res_slot_reg][LINE_BITS-1:0] != res_line_reg))
      invariant_ok = 1'b0;
    if (m1_valid_reg && m1_replay_reg && res_valid_reg && res_replay_reg &&
        m1_slot_reg == res_slot_reg)
      invariant_ok = 1'b0;
    for (item = 0; item < GROUP_LINES; item = item + 1)
      if (dut.slot_state_reg[item] == 2'd3 &&
          !(m1_valid_reg && m1_replay_reg && m1_slot_reg == item) &&
          !(res_valid_reg && res_replay_reg && res_slot_reg == item))
        invariant_ok = 1'b0;

    // counters and pointers
    if (dut.outstanding_reg != in_flight) invariant_ok = 1'b0;
    if (dut.pending_reg != dut.queue_count_reg + m1_valid_reg + res_valid_reg +
        (dut.issue_hold_reg && dut.issue_hold_replay_reg))
      invariant_ok = 1'b0;
    if (dut.owed_beats_reg != {dut.pending_reg, 1'b0} + data_beats_reg) invariant_ok = 1'b0;
    wide_cost = {dut.pending_reg, 1'b0};
    for (item = 0; item < 8; item = item + 1) begin
      if (item >= dut.pending_reg && dut.pending_wide_reg[item]) invariant_ok = 1'b0;
      if (item < dut.pending_reg && dut.pending_wide_reg[item]) wide_cost = wide_cost + 2;
    end
    if (dut.pending_cost_reg != wide_cost) invariant_ok = 1'b0;
    if (dut.pending_reg > 4'd8 || data_beats_reg > 5'd12 || dut.rsp_horizon_reg > 6'd10)
      invariant_ok = 1'b0;
    if (dut.queue_count_reg > QUEUE_DEPTH ||
        dut.queue_tail_reg != (dut.queue_head_reg + dut.queue_count_reg) % QUEUE_DEPTH)
      invariant_ok = 1'b0;
    if (dut.rsp_count_reg > 1 ||
        dut.rsp_tail_reg != (dut.rsp_head_reg + dut.rsp_count_reg) % RSP_DEPTH)
      invariant_ok = 1'b0;

    // locks and parking
    if (phase_reg != (locked_reg != 0) || $countones(locked_reg) > GROUP_LINES)
      invariant_ok = 1'b0;
    if (parking > GROUP_LINES || phase_reg && parking > $countones(locked_reg))
      invariant_ok = 1'b0;
    for (item = 0; item < GROUP_LINES; item = item + 1)
      if (phase_reg && dut.slot_state_reg[item] != 2'd0 && (dut.slot_state_reg[item] != 2'd1 ||
          !locked_reg[dut.slot_line_reg[item][LINE_BITS-1:0]]))
        invariant_ok = 1'b0;
    if (phase_reg && res_valid_reg && !res_replay_reg && res_action_reg == `HSB_SACT_PARK &&
        !locked_reg[res_line_reg])
      invariant_ok = 1'b0;
    if (phase_reg && (m1_valid_reg && m1_replay_reg || res_valid_reg && res_replay_reg ||
        dut.issue_hold_reg && dut.issue_hold_replay_reg))
      invariant_ok = 1'b0;
  end

  always @* begin
    if (!rst && started_reg) snp_invariant : assert (invariant_ok);
  end

endmodule
