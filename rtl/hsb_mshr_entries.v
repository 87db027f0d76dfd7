`include "hsb_defs.vh"

module hsb_mshr_entries #(
    parameter MSHRS        = 16,
    parameter WB_BUFFERS   = 8,
    parameter LOAD_ID_BITS = 8
) (
    input wire clk,
    input wire rst,

    // allocation and joins
    input wire [     2*LOAD_ID_BITS-1:0] port_id,
    input wire [                   11:0] port_offset,
    input wire [                    3:0] port_size,
    input wire [`HSB_LINE_ADDR_BITS-1:0] line0,
    input wire [`HSB_LINE_ADDR_BITS-1:0] line1,
    input wire [`HSB_LINE_ADDR_BITS-1:0] grp_mshr_pf_line,
    input wire [`HSB_LINE_ADDR_BITS-1:0] grp_mshr_ord_line,
    input wire                           grp_mshr_ord_upgrade,
    input wire                           new0,
    input wire [      $clog2(MSHRS)-1:0] new0_index,
    input wire                           new1,
    input wire [      $clog2(MSHRS)-1:0] new1_index,
    input wire                           share,
    input wire                           join0,
    input wire [      $clog2(MSHRS)-1:0] join0_index,
    input wire [                    1:0] join0_slot,
    input wire                           join1,
    input wire [      $clog2(MSHRS)-1:0] join1_index,
    input wire [                    1:0] join1_slot,
    input wire                           pf_alloc,
    input wire [      $clog2(MSHRS)-1:0] pf_index,
    input wire                           ord_alloc,
    input wire [         WB_BUFFERS-1:0] port0_wb_dep,
    input wire [         WB_BUFFERS-1:0] port1_wb_dep,

    // request, grant and fill progress
    input wire                          req_load,
    input wire                          req_pick_valid,
    input wire                          req_pick_wb,
    input wire [     $clog2(MSHRS)-1:0] req_pick_index,
    input wire                          rdat_hit,
    input wire [     $clog2(MSHRS)-1:0] rdat_mshr,
    input wire                          m_rdat_last,
    input wire                          m_rdat_state,
    input wire [    `HSB_BEAT_BITS-1:0] m_rdat_data,
    input wire                          rsp_grant,
    input wire                          rsp_nack,
    input wire [     $clog2(MSHRS)-1:0] rsp_mshr,
    input wire                          fill_load,
    input wire                          fill_pick_valid,
    input wire [     $clog2(MSHRS)-1:0] fill_pick_index,
    input wire                          fill_pick_ordered,
    input wire                          fill_buffer,
    input wire [$clog2(WB_BUFFERS)-1:0] wb_pick,
    input wire                          l1_mshr_fill_done_valid,
    input wire [     $clog2(MSHRS)-1:0] l1_mshr_fill_done_id,
    input wire                          ack_load,
    input wire                          ack_pick_valid,
    input wire [     $clog2(MSHRS)-1:0] ack_pick_index,
    input wire                          ack_done_valid,
    input wire [     $clog2(MSHRS)-1:0] ack_done_id,

    // write-back buffers and miss returns
    input wire                           victim_now,
    input wire [`HSB_LINE_ADDR_BITS-1:0] victim_line,
    input wire [         WB_BUFFERS-1:0] victim_onehot,
    input wire [         WB_BUFFERS-1:0] wb_active,
    input wire [            MSHRS*4-1:0] ret_pick_mask,

    // entry contents
    output wire [                  MSHRS*3-1:0] entry_kind,
    output wire [MSHRS*`HSB_LINE_ADDR_BITS-1:0] entry_line,
    output wire [                    MSHRS-1:0] entry_beat,
    output wire [                    MSHRS-1:0] entry_grant_e,
    output wire [                    MSHRS-1:0] entry_dataless,
    output wire [ MSHRS*$clog2(WB_BUFFERS)-1:0] entry_wb_index,
    output wire [                    MSHRS-1:0] entry_wb_held,
    output wire [                  MSHRS*4-1:0] entry_waiters,
    output wire [     MSHRS*4*LOAD_ID_BITS-1:0] entry_waiter_id,
    output wire [                MSHRS*4*6-1:0] entry_waiter_offset,
    output wire [                MSHRS*4*2-1:0] entry_waiter_size,
    output wire [MSHRS*`HSB_LINE_DATA_BITS-1:0] entry_data,

    // decoded entry state
    output wire [MSHRS-1:0] entry_free,
    output wire [MSHRS-1:0] entry_active,
    output wire [MSHRS-1:0] entry_open,
    output wire [MSHRS-1:0] entry_joinable,
    output wire [MSHRS-1:0] entry_return,
    output wire [MSHRS-1:0] entry_data_ok,
    output wire [MSHRS-1:0] entry_fill,
    output wire [MSHRS-1:0] entry_grant,
    output wire [MSHRS-1:0] entry_ack,
    output wire [MSHRS-1:0] entry_send
);

  localparam LINE_BITS = `HSB_LINE_ADDR_BITS;
  localparam MSHR_ID_BITS = $clog2(MSHRS);
  localparam WB_IDX_BITS = $clog2(WB_BUFFERS);
  localparam WAITERS = 4;
  localparam WAITER_BITS = 2;
  localparam STATE_BITS = 4;
  localparam KIND_BITS = 3;
  localparam [MSHR_ID_BITS-1:0] ORDERED = {MSHR_ID_BITS{1'b1}};
  localparam [WB_IDX_BITS-1:0] WB_RESERVED = {WB_IDX_BITS{1'b1}};

  // mshr states
  localparam [STATE_BITS-1:0] ST_FREE = 4'd0;
  localparam [STATE_BITS-1:0] ST_REQ = 4'd1;
  localparam [STATE_BITS-1:0] ST_GRANT = 4'd2;
  localparam [STATE_BITS-1:0] ST_RETURN = 4'd3;
  localparam [STATE_BITS-1:0] ST_FILL = 4'd4;
  localparam [STATE_BITS-1:0] ST_FILLING = 4'd5;
  localparam [STATE_BITS-1:0] ST_ACK = 4'd6;
  localparam [STATE_BITS-1:0] ST_ACK_OUT = 4'd7;
  localparam [STATE_BITS-1:0] ST_DROP = 4'd8;

  // entry registers
  reg [          MSHRS*STATE_BITS-1:0] state_reg;
  reg [           MSHRS*KIND_BITS-1:0] kind_reg;
  reg [           MSHRS*LINE_BITS-1:0] line_reg;
  reg [                     MSHRS-1:0] beat_reg;
  reg [                     MSHRS-1:0] grant_e_reg;
  reg [                     MSHRS-1:0] dataless_reg;
  reg [         MSHRS*WB_IDX_BITS-1:0] wb_index_reg;
  reg [                     MSHRS-1:0] wb_held_reg;
  reg [          MSHRS*WB_BUFFERS-1:0] dep_wb_reg;
  reg [             MSHRS*WAITERS-1:0] waiter_valid_reg;
  reg [MSHRS*WAITERS*LOAD_ID_BITS-1:0] waiter_id_reg;
  reg [           MSHRS*WAITERS*6-1:0] waiter_offset_reg;
  reg [           MSHRS*WAITERS*2-1:0] waiter_size_reg;
  reg [ MSHRS*`HSB_LINE_DATA_BITS-1:0] data_reg;

  assign entry_kind = kind_reg;
  assign entry_line = line_reg;
  assign entry_beat = beat_reg;
  assign entry_grant_e = grant_e_reg;
  assign entry_dataless = dataless_reg;
  assign entry_wb_index = wb_index_reg;
  assign entry_wb_held = wb_held_reg;
  assign entry_waiters = waiter_valid_reg;
  assign entry_waiter_id = waiter_id_reg;
  assign entry_waiter_offset = waiter_offset_reg;
  assign entry_waiter_size = waiter_size_reg;
  assign entry_data = data_reg;

  genvar i;
  genvar w;

  generate
    for (i = 0; i < MSHRS; i = i + 1) begin : g_decode
      wire [STATE_BITS-1:0] state = state_reg[i*STATE_BITS+:STATE_BITS];
      wire [WAITERS-1:0] waiters = waiter_valid_reg[i*WAITERS+:WAITERS];
      assign entry_free[i] = state == ST_FREE;
      assign entry_active[i] = (state != ST_FREE) && (state != ST_DROP);
      assign entry_open[i] = (state != ST_FREE) && (state != ST_REQ) && (state != ST_DROP);
      assign entry_joinable[i] = (state == ST_REQ) || (state == ST_GRANT)
          || ((state == ST_RETURN) && !dataless_reg[i]);
      assign entry_return[i] = ((state == ST_RETURN) || (state == ST_DROP)) && (waiters != 4'b0000);
      assign entry_data_ok[i] = (state == ST_RETURN) && !dataless_reg[i];
      assign entry_fill[i] = state == ST_FILL;
      assign entry_grant[i] = state == ST_GRANT;
      assign entry_ack[i] = state == ST_ACK;
      assign entry_send[i] = (state == ST_REQ)
          && (dep_wb_reg[i*WB_BUFFERS+:WB_BUFFERS] == {WB_BUFFERS{1'b0}});
    end
  endgenerate

  // entry updates
  generate
    for (i = 0; i < MSHRS; i = i + 1) begin : g_entry
      localparam [MSHR_ID_BITS-1:0] INDEX = i;
      wire [STATE_BITS-1:0] state = state_reg[i*STATE_BITS+:STATE_BITS];
      wire alloc0 = new0 && (new0_index == INDEX);
      wire alloc1 = new1 && (new1_index == INDEX);
      wire alloc_pf = pf_alloc && (pf_index == INDEX);
      wire alloc_ord = ord_alloc && (INDEX == ORDERED);
      wire req_take = req_load && req_pick_valid && !req_pick_wb
          && (req_pick_index[MSHR_ID_BITS-1:0] == INDEX);
      wire data_in = rdat_hit && (rdat_mshr == INDEX);
      wire grant_data = data_in && m_rdat_last;
      wire grant_dataless = rsp_grant && (rsp_mshr == INDEX);
      wire nack = rsp_nack && (rsp_mshr == INDEX);
      wire fill_take = fill_load && fill_pick_valid && (fill_pick_index == INDEX);
      wire fill_done = l1_mshr_fill_done_valid && (l1_mshr_fill_done_id == INDEX)
          && (state == ST_FILLING);
      wire ack_take = ack_load && ack_pick_valid && (ack_pick_index == INDEX);
      wire ack_done = ack_done_valid && (ack_done_id == INDEX);
      wire victim_dep = victim_now && (state == ST_REQ)
          && (line_reg[i*LINE_BITS+:LINE_BITS] == victim_line);
      wire [WAITERS-1:0] set_port0;
      wire [WAITERS-1:0] set_port1;
      wire [WAITERS-1:0] waiters_next = (waiter_valid_reg[i*WAITERS+:WAITERS]
          & ~ret_pick_mask[i*WAITERS+:WAITERS]) | set_port0 | set_port1;

      for (w = 0; w < WAITERS; w = w + 1) begin : g_slot
        localparam [WAITER_BITS-1:0] SLOT = w;
        assign set_port0[w] = (join0 && (join0_index == INDEX) && (join0_slot == SLOT))
            || (alloc0 && (SLOT == 2'd0));
        assign set_port1[w] = (join1 && (join1_index == INDEX) && (join1_slot == SLOT))
            || (share && (new0_index == INDEX) && (SLOT == 2'd1))
            || (alloc1 && (SLOT == 2'd0));

        always @(posedge clk) begin
          if (set_port0[w]) begin
            waiter_id_reg[(i*WAITERS+w)*LOAD_ID_BITS+:LOAD_ID_BITS] <= port_id[LOAD_ID_BITS-1:0];
            waiter_offset_reg[(i*WAITERS+w)*6+:6] <= port_offset[5:0];
            waiter_size_reg[(i*WAITERS+w)*2+:2] <= port_size[1:0];
          end else if (set_port1[w]) begin
            waiter_id_reg[(i*WAITERS+w)*LOAD_ID_BITS+:LOAD_ID_BITS] <=
                port_id[2*LOAD_ID_BITS-1:LOAD_ID_BITS];
            waiter_offset_reg[(i*WAITERS+w)*6+:6] <= port_offset[11:6];
            waiter_size_reg[(i*WAITERS+w)*2+:2] <= port_size[3:2];
          end
        end
      end

      // control state
      always @(posedge clk) begin
        if (rst) begin
          state_reg[i*STATE_BITS+:STATE_BITS] <= ST_FREE;
          waiter_valid_reg[i*WAITERS+:WAITERS] <= {WAITERS{1'b0}};
          dep_wb_reg[i*WB_BUFFERS+:WB_BUFFERS] <= {WB_BUFFERS{1'b0}};
          beat_reg[i] <= 1'b0;
          dataless_reg[i] <= 1'b0;
          grant_e_reg[i] <= 1'b0;
          wb_held_reg[i] <= 1'b0;
        end else begin
          waiter_valid_reg[i*WAITERS+:WAITERS] <= waiters_next;
          if (fill_take) begin
            wb_held_reg[i] <= fill_pick_ordered || fill_buffer;
          end
          dep_wb_reg[i*WB_BUFFERS+:WB_BUFFERS] <= (dep_wb_reg[i*WB_BUFFERS+:WB_BUFFERS] & wb_active)
              | (victim_dep ? victim_onehot : {WB_BUFFERS{1'b0}});
          case (state)
            ST_FREE: begin
              beat_reg[i] <= 1'b0;
              dataless_reg[i] <= 1'b0;
              if (alloc0 || alloc1 || alloc_pf || alloc_ord) begin
                state_reg[i*STATE_BITS+:STATE_BITS] <= ST_REQ;
              end
              if (alloc0) begin
                dep_wb_reg[i*WB_BUFFERS+:WB_BUFFERS] <= port0_wb_dep;
              end else if (alloc1) begin
                dep_wb_reg[i*WB_BUFFERS+:WB_BUFFERS] <= port1_wb_dep;
              end else begin
                dep_wb_reg[i*WB_BUFFERS+:WB_BUFFERS] <= {WB_BUFFERS{1'b0}};
              end
            end
            ST_REQ: begin
              if (req_take) begin
                state_reg[i*STATE_BITS+:STATE_BITS] <= ST_GRANT;
              end
            end
            ST_GRANT: begin
              if (data_in) begin
                beat_reg[i] <= !beat_reg[i];
              end
              if (grant_data) begin
                grant_e_reg[i] <= m_rdat_state;
                state_reg[i*STATE_BITS+:STATE_BITS] <= ST_RETURN;
              end else if (grant_dataless) begin
                grant_e_reg[i] <= `HSB_GRANT_E;
                dataless_reg[i] <= 1'b1;
                state_reg[i*STATE_BITS+:STATE_BITS] <= ST_RETURN;
              end else if (nack) begin
                state_reg[i*STATE_BITS+:STATE_BITS] <=
                    (waiters_next != {WAITERS{1'b0}}) ? ST_DROP : ST_FREE;
              end
            end
            ST_RETURN: begin
              if (waiters_next == {WAITERS{1'b0}}) begin
                state_reg[i*STATE_BITS+:STATE_BITS] <= ST_FILL;
              end
            end
            ST_DROP: begin
              if (waiters_next == {WAITERS{1'b0}}) begin
                state_reg[i*STATE_BITS+:STATE_BITS] <= ST_FREE;
              end
            end
            ST_FILL: begin
              if (fill_take) begin
                state_reg[i*STATE_BITS+:STATE_BITS] <= ST_FILLING;
              end
            end
            ST_FILLING: begin
              if (fill_done) begin
                state_reg[i*STATE_BITS+:STATE_BITS] <= ST_ACK;
              end
            end
            ST_ACK: begin
              if (ack_take) begin
                state_reg[i*STATE_BITS+:STATE_BITS] <= ST_ACK_OUT;
              end
            end
            ST_ACK_OUT: begin
              if (ack_done) begin
                state_reg[i*STATE_BITS+:STATE_BITS] <= ST_FREE;
              end
            end
            default: begin
              state_reg[i*STATE_BITS+:STATE_BITS] <= ST_FREE;
            end
          endcase
        end
      end

      // request payload and line data
      always @(posedge clk) begin
        if (alloc0) begin
          line_reg[i*LINE_BITS+:LINE_BITS] <= line0;
          kind_reg[i*KIND_BITS+:KIND_BITS] <= `HSB_REQ_READ_SHARED;
        end else if (alloc1) begin
          line_reg[i*LINE_BITS+:LINE_BITS] <= line1;
          kind_reg[i*KIND_BITS+:KIND_BITS] <= `HSB_REQ_READ_SHARED;
        end else if (alloc_pf) begin
          line_reg[i*LINE_BITS+:LINE_BITS] <= grp_mshr_pf_line;
          kind_reg[i*KIND_BITS+:KIND_BITS] <= `HSB_REQ_READ_UNIQUE_PREFETCH;
        end else if (alloc_ord) begin
          line_reg[i*LINE_BITS+:LINE_BITS] <= grp_mshr_ord_line;
          kind_reg[i*KIND_BITS+:KIND_BITS] <= grp_mshr_ord_upgrade ?
              `HSB_REQ_UPGRADE : `HSB_REQ_READ_UNIQUE;
        end
        if (data_in && !beat_reg[i]) begin
          data_reg[i*`HSB_LINE_DATA_BITS+:`HSB_BEAT_BITS] <= m_rdat_data;
        end
        if (data_in && beat_reg[i]) begin
          data_reg[i*`HSB_LINE_DATA_BITS+`HSB_BEAT_BITS+:`HSB_BEAT_BITS] <= m_rdat_data;
        end
        if (fill_take) begin
          wb_index_reg[i*WB_IDX_BITS+:WB_IDX_BITS] <= fill_pick_ordered ? WB_RESERVED : wb_pick;
        end
      end
    end
  endgenerate

endmodule
