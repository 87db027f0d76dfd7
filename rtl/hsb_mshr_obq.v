`include "hsb_defs.vh"

module hsb_mshr_obq #(
    parameter SNOOP_ID_BITS = 8,
    parameter LINES         = 12,
    parameter THRESHOLD     = 8
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           push_a_valid,
    input  wire [      SNOOP_ID_BITS-1:0] push_a_id,
    input  wire [`HSB_LINE_DATA_BITS-1:0] push_a_data,
    input  wire                           push_b_valid,
    input  wire [      SNOOP_ID_BITS-1:0] push_b_id,
    input  wire [`HSB_LINE_DATA_BITS-1:0] push_b_data,
    input  wire                           wb_valid,
    input  wire [      SNOOP_ID_BITS-1:0] wb_id,
    input  wire                           wb_cancel,
    input  wire [`HSB_LINE_DATA_BITS-1:0] wb_data,
    output reg                            wb_done,
    output wire                           wb_end,
    output wire [      SNOOP_ID_BITS-1:0] wb_end_id,
    output wire                           high,
    input  wire                           wb_hold,
    output wire                           wb_busy,
    output wire                           m_wdat_valid,
    input  wire                           m_wdat_ready,
    output wire                           m_wdat_kind,
    output wire [      SNOOP_ID_BITS-1:0] m_wdat_id,
    output wire                           m_wdat_cancel,
    output wire                           m_wdat_last,
    output wire [     `HSB_BEAT_BITS-1:0] m_wdat_data
);

  localparam INDEX_BITS = $clog2(LINES);
  localparam COUNT_BITS = $clog2(LINES + 1);
  localparam LEVEL_BITS = COUNT_BITS + 1;
  localparam [INDEX_BITS-1:0] LAST_INDEX = LINES - 1;
  localparam [LEVEL_BITS-1:0] THRESHOLD_BEATS = THRESHOLD;

  // snoop line queue
  reg  [               INDEX_BITS-1:0] head_reg;
  reg  [               INDEX_BITS-1:0] tail_reg;
  reg  [               COUNT_BITS-1:0] count_reg;
  reg                                  half_reg;
  reg  [               COUNT_BITS-1:0] passed_reg;
  reg  [      LINES*SNOOP_ID_BITS-1:0] id_reg;
  reg  [LINES*`HSB_LINE_DATA_BITS-1:0] data_reg;
  wire [               INDEX_BITS-1:0] tail_plus_one;
  wire [               INDEX_BITS-1:0] tail_plus_two;
  wire [               INDEX_BITS-1:0] head_plus_one;
  wire [               INDEX_BITS-1:0] slot_b;
  wire [               LEVEL_BITS-1:0] level;

  // write-back transfer in progress
  reg                                  wb_half_reg;
  reg                                  wb_cancel_reg;
  reg                                  wb_turn_reg;
  wire                                 wb_first;
  wire                                 wb_start;
  wire                                 wb_passing;
  wire [               COUNT_BITS-1:0] count_next;

  // output stage
  reg                                  out_valid_reg;
  reg                                  out_kind_reg;
  reg  [            SNOOP_ID_BITS-1:0] out_id_reg;
  reg                                  out_cancel_reg;
  reg                                  out_last_reg;
  reg  [           `HSB_BEAT_BITS-1:0] out_data_reg;

  wire                                 load;
  reg                                  pop;
  wire [      `HSB_LINE_DATA_BITS-1:0] head_data;
  wire [            SNOOP_ID_BITS-1:0] head_id;

  assign tail_plus_one = (tail_reg == LAST_INDEX) ? {INDEX_BITS{1'b0}} : tail_reg + 1'b1;
  assign tail_plus_two = (tail_plus_one == LAST_INDEX) ? {INDEX_BITS{1'b0}} : tail_plus_one + 1'b1;
  assign head_plus_one = (head_reg == LAST_INDEX) ? {INDEX_BITS{1'b0}} : head_reg + 1'b1;
  assign slot_b = push_a_valid ? tail_plus_one : tail_reg;

  assign head_data = data_reg[head_reg*`HSB_LINE_DATA_BITS+:`HSB_LINE_DATA_BITS];
  assign head_id = id_reg[head_reg*SNOOP_ID_BITS+:SNOOP_ID_BITS];

  // beats held, the half-sent head line counted as one
  assign level = {count_reg, 1'b0} - {{(LEVEL_BITS - 1) {1'b0}}, half_reg};
  assign high = level > THRESHOLD_BEATS;

  assign load = !out_valid_reg || m_wdat_ready;

  // A started write-back finishes first so that beats never interleave. Snoop data then goes
  // ahead of a new write-back, except that a waiting write-back gets the turn after a snoop
  // line, so that a walk keeps draining under a snoop storm. passed_reg counts the head lines
  // that a write-back has already gone ahead of, and no second write-back may pass them, so at
  // most two write-back beats ever go ahead of a queued snoop line.
  assign wb_first = wb_turn_reg && wb_valid && !wb_hold && !half_reg &&
      passed_reg == {COUNT_BITS{1'b0}};
  assign wb_start = wb_valid && !wb_hold;
  assign wb_busy = wb_half_reg || (out_valid_reg && out_kind_reg == `HSB_WDAT_WRITE_BACK);

  always @* begin
    pop     = 1'b0;
    wb_done = 1'b0;
    if (load && !wb_half_reg && (count_reg != {COUNT_BITS{1'b0}}) && !wb_first) begin
      pop = half_reg;
    end
    if (load && wb_half_reg) begin
      wb_done = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg  <= 1'b0;
      out_kind_reg   <= `HSB_WDAT_SNOOP;
      out_id_reg     <= {SNOOP_ID_BITS{1'b0}};
      out_cancel_reg <= 1'b0;
      out_last_reg   <= 1'b0;
      wb_half_reg    <= 1'b0;
      wb_cancel_reg  <= 1'b0;
      half_reg       <= 1'b0;
      wb_turn_reg    <= 1'b0;
    end else if (load) begin
      if (wb_half_reg) begin
        out_valid_reg  <= 1'b1;
        out_kind_reg   <= `HSB_WDAT_WRITE_BACK;
        out_id_reg     <= wb_id;
        out_cancel_reg <= wb_cancel_reg;
        out_last_reg   <= 1'b1;
        wb_half_reg    <= 1'b0;
      end else if ((count_reg != {COUNT_BITS{1'b0}}) && !wb_first) begin
        out_valid_reg  <= 1'b1;
        out_kind_reg   <= `HSB_WDAT_SNOOP;
        out_id_reg     <= head_id;
        out_cancel_reg <= 1'b0;
        out_last_reg   <= half_reg;
        half_reg       <= !half_reg;
        wb_turn_reg    <= half_reg;
      end else if (wb_start) begin
        out_valid_reg  <= 1'b1;
        out_kind_reg   <= `HSB_WDAT_WRITE_BACK;
        out_id_reg     <= wb_id;
        out_cancel_reg <= wb_cancel;
        out_last_reg   <= 1'b0;
        wb_half_reg    <= 1'b1;
        wb_cancel_reg  <= wb_cancel;
        wb_turn_reg    <= 1'b0;
      end else begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  // output beat data
  always @(posedge clk) begin
    if (load) begin
      if (wb_half_reg) begin
        out_data_reg <= wb_data[`HSB_LINE_DATA_BITS-1:`HSB_BEAT_BITS];
      end else if ((count_reg != {COUNT_BITS{1'b0}}) && !wb_first) begin
        out_data_reg <= half_reg ? head_data[`HSB_LINE_DATA_BITS-1:`HSB_BEAT_BITS] : head_data[`HSB_BEAT_BITS-1:0];
      end else begin
        out_data_reg <= wb_data[`HSB_BEAT_BITS-1:0];
      end
    end
  end

  // queue pointers
  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {INDEX_BITS{1'b0}};
      tail_reg  <= {INDEX_BITS{1'b0}};
      count_reg <= {COUNT_BITS{1'b0}};
    end else begin
      if (pop) begin
        head_reg <= head_plus_one;
      end
      if (push_a_valid && push_b_valid) begin
        tail_reg <= tail_plus_two;
      end else if (push_a_valid || push_b_valid) begin
        tail_reg <= tail_plus_one;
      end
      count_reg <= count_next;
    end
  end

  // lines passed by a write-back
  assign count_next = count_reg + {{(COUNT_BITS - 1) {1'b0}}, push_a_valid}
      + {{(COUNT_BITS - 1) {1'b0}}, push_b_valid} - {{(COUNT_BITS - 1) {1'b0}}, pop};
  assign wb_passing = wb_busy || (load && wb_start && !pop &&
      (count_reg == {COUNT_BITS{1'b0}} || wb_first));

  always @(posedge clk) begin
    if (rst) begin
      passed_reg <= {COUNT_BITS{1'b0}};
    end else if (wb_passing) begin
      passed_reg <= count_next;
    end else if (pop && passed_reg != {COUNT_BITS{1'b0}}) begin
      passed_reg <= passed_reg - 1'b1;
    end
  end

  // queue contents
  genvar i;
  generate
    for (i = 0; i < LINES; i = i + 1) begin : g_line
      localparam [INDEX_BITS-1:0] SLOT = i;
      always @(posedge clk) begin
        if (push_b_valid && (slot_b == SLOT)) begin
          data_reg[i*`HSB_LINE_DATA_BITS+:`HSB_LINE_DATA_BITS] <= push_b_data;
          id_reg[i*SNOOP_ID_BITS+:SNOOP_ID_BITS] <= push_b_id;
        end else if (push_a_valid && (tail_reg == SLOT)) begin
          data_reg[i*`HSB_LINE_DATA_BITS+:`HSB_LINE_DATA_BITS] <= push_a_data;
          id_reg[i*SNOOP_ID_BITS+:SNOOP_ID_BITS] <= push_a_id;
        end
      end
    end
  endgenerate

  // last write-back beat accepted
  assign wb_end = out_valid_reg && m_wdat_ready && (out_kind_reg == `HSB_WDAT_WRITE_BACK)
      && out_last_reg;
  assign wb_end_id = out_id_reg;

  assign m_wdat_valid = out_valid_reg;
  assign m_wdat_kind = out_kind_reg;
  assign m_wdat_id = out_id_reg;
  assign m_wdat_cancel = out_cancel_reg;
  assign m_wdat_last = out_last_reg;
  assign m_wdat_data = out_data_reg;

endmodule
