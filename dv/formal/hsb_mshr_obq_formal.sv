`include "hsb_defs.vh"

module hsb_mshr_obq_formal #(
    parameter SNOOP_ID_BITS = 3,
    parameter LINES         = 4,
    parameter THRESHOLD     = 4
) (
    input wire clk,
    input wire rst,
    input wire push_a_valid,
    input wire push_b_valid,
    input wire wb_valid,
    input wire [SNOOP_ID_BITS-1:0] wb_id,
    input wire wb_cancel,
    input wire m_wdat_ready,
    input wire wb_hold,
    input wire [SNOOP_ID_BITS-1:0] watch_id
);

  // pushes are numbered in order, and each line carries its number in both halves
  reg [SNOOP_ID_BITS-1:0] push_seq_reg;
  wire [SNOOP_ID_BITS-1:0] push_a_id = push_seq_reg;
  wire [SNOOP_ID_BITS-1:0] push_b_id = push_seq_reg + {{(SNOOP_ID_BITS - 1) {1'b0}}, push_a_valid};

  function automatic [511:0] line_of;
    input [SNOOP_ID_BITS-1:0] id;
    begin
      line_of = {{(255 - SNOOP_ID_BITS) {1'b0}}, 1'b1, id, {(255 - SNOOP_ID_BITS) {1'b0}}, 1'b0, id};
    end
  endfunction

  wire wb_done;
  wire m_wdat_valid;
  wire m_wdat_kind;
  wire [SNOOP_ID_BITS-1:0] m_wdat_id;
  wire m_wdat_cancel;
  wire m_wdat_last;
  wire [255:0] m_wdat_data;

  hsb_mshr_obq #(
      .SNOOP_ID_BITS(SNOOP_ID_BITS),
      .LINES        (LINES),
      .THRESHOLD    (THRESHOLD)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .push_a_valid (push_a_valid),
      .push_a_id    (push_a_id),
      .push_a_data  (line_of(push_a_id)),
      .push_b_valid (push_b_valid),
      .push_b_id    (push_b_id),
      .push_b_data  (line_of(push_b_id)),
      .wb_valid     (wb_valid),
      .wb_id        (wb_id),
      .wb_cancel    (wb_cancel),
      .wb_data      (512'd0),
      .wb_done      (wb_done),
      .wb_end       (),
      .wb_end_id    (),
      .high         (),
      .wb_hold      (wb_hold),
      .wb_busy      (),
      .m_wdat_valid (m_wdat_valid),
      .m_wdat_ready (m_wdat_ready),
      .m_wdat_kind  (m_wdat_kind),
      .m_wdat_id    (m_wdat_id),
      .m_wdat_cancel(m_wdat_cancel),
      .m_wdat_last  (m_wdat_last),
      .m_wdat_data  (m_wdat_data)
  );

  wire beat = m_wdat_valid && m_wdat_ready;
  wire snoop_beat = beat && m_wdat_kind == `HSB_WDAT_SNOOP;

  reg started_reg = 1'b0;
  reg [SNOOP_ID_BITS-1:0] pop_seq_reg;
  reg [SNOOP_ID_BITS:0] held_reg;
  reg open_reg;
  reg open_kind_reg;
  reg [SNOOP_ID_BITS-1:0] open_id_reg;
  reg wb_open_reg;
  reg [SNOOP_ID_BITS:0] wb_request_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    wb_request_reg <= {wb_cancel, wb_id};
    if (rst) begin
      push_seq_reg <= 0;
      pop_seq_reg <= 0;
      held_reg <= 0;
      open_reg <= 1'b0;
      wb_open_reg <= 1'b0;
    end else begin
      push_seq_reg <= push_seq_reg + push_a_valid + push_b_valid;
      held_reg <= held_reg + push_a_valid + push_b_valid - (snoop_beat && m_wdat_last);
      if (snoop_beat && m_wdat_last) pop_seq_reg <= pop_seq_reg + 1'b1;
      if (beat) begin
        open_reg <= !m_wdat_last;
        open_kind_reg <= m_wdat_kind;
        open_id_reg <= m_wdat_id;
      end
      if (wb_done) wb_open_reg <= 1'b0;
      else if (wb_valid) wb_open_reg <= 1'b1;
    end
  end

  // producers: lines pushed only with room, a write-back held until done
  always @* begin
    if (!started_reg) assume (rst);
    assume (!push_b_valid || push_a_valid);
    assume (held_reg + push_a_valid + push_b_valid <= LINES);
    if (started_reg && !rst && wb_open_reg) assume (wb_valid && {wb_cancel, wb_id} == wb_request_reg);
  end

  // one watched line, chosen freely, counts the write-back beats sent after its push
  reg [SNOOP_ID_BITS-1:0] watch_reg;
  reg watching_reg;
  reg [2:0] wb_ahead_reg;
  wire watch_push = push_a_valid && push_a_id == watch_id || push_b_valid && push_b_id == watch_id;
  wire watch_done = snoop_beat && m_wdat_last && m_wdat_id == watch_reg;

  always @(posedge clk) begin
    watch_reg <= watch_id;
    if (rst) begin
      watching_reg <= 1'b0;
      wb_ahead_reg <= 0;
    end else if (watching_reg) begin
      if (watch_done) watching_reg <= 1'b0;
      if (beat && m_wdat_kind == `HSB_WDAT_WRITE_BACK && wb_ahead_reg != 3'd7)
        wb_ahead_reg <= wb_ahead_reg + 1'b1;
    end else if (watch_push) begin
      watching_reg <= 1'b1;
      wb_ahead_reg <= 0;
    end
  end

  always @* begin
    if (started_reg && !rst) assume (watch_id == watch_reg);
  end

  always @* begin
    if (!rst) begin
      obq_wb_ahead : assert (!watching_reg || wb_ahead_reg <= 3'd2);
      obq_order : assert (!snoop_beat || m_wdat_id == pop_seq_reg);
      obq_data : assert (!snoop_beat || m_wdat_data[SNOOP_ID_BITS:0] == {m_wdat_last, pop_seq_reg});
      obq_whole_line : assert (!(beat && open_reg) ||
                               m_wdat_last && m_wdat_kind == open_kind_reg && m_wdat_id == open_id_reg);
    end
  end

endmodule
