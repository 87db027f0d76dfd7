`include "hsb_defs.vh"

module hsb_mshr_wb #(
    parameter MSHRS         = 16,
    parameter WB_BUFFERS    = 8,
    parameter SNOOP_ID_BITS = 8
) (
    input  wire                                      clk,
    input  wire                                      rst,
    input  wire                                      reserve_valid,
    input  wire [            $clog2(WB_BUFFERS)-1:0] reserve_index,
    input  wire                                      walk_claim,
    input  wire                                      walk_hold_valid,
    input  wire [            $clog2(WB_BUFFERS)-1:0] walk_hold_index,
    input  wire                                      ord_reserve,
    input  wire                                      fill_done_valid,
    input  wire [            $clog2(WB_BUFFERS)-1:0] fill_done_index,
    input  wire                                      fill_done_victim,
    input  wire [           `HSB_LINE_ADDR_BITS-1:0] fill_done_line,
    input  wire                                      walk_done_valid,
    input  wire [            $clog2(WB_BUFFERS)-1:0] walk_done_index,
    input  wire                                      walk_done_victim,
    input  wire [           `HSB_LINE_ADDR_BITS-1:0] walk_done_line,
    input  wire [                         MSHRS-1:0] victim_open,
    input  wire [                         MSHRS-1:0] entry_open,
    input  wire                                      req_take_valid,
    input  wire [            $clog2(WB_BUFFERS)-1:0] req_take_index,
    input  wire                                      go_valid,
    input  wire [            $clog2(WB_BUFFERS)-1:0] go_index,
    input  wire                                      victim_data_valid,
    input  wire [            $clog2(WB_BUFFERS)-1:0] victim_data_index,
    input  wire [           `HSB_LINE_DATA_BITS-1:0] victim_data,
    input  wire                                      take_valid,
    input  wire [            $clog2(WB_BUFFERS)-1:0] take_index,
    input  wire [                 SNOOP_ID_BITS-1:0] take_id,
    output wire [                    WB_BUFFERS-1:0] buffer_free,
    output wire [                    WB_BUFFERS-1:0] buffer_active,
    output wire [                    WB_BUFFERS-1:0] buffer_request,
    output wire [                    WB_BUFFERS-1:0] buffer_wait_go,
    output wire [WB_BUFFERS*`HSB_LINE_ADDR_BITS-1:0] buffer_line,
    output wire [                    WB_BUFFERS-1:0] buffer_taken,
    output wire                                      spare_valid,
    output reg  [            $clog2(WB_BUFFERS)-1:0] spare_index,
    output wire                                      walk_spare_valid,
    output reg  [            $clog2(WB_BUFFERS)-1:0] walk_spare_index,
    output wire                                      take_late_valid,
    output wire [                 SNOOP_ID_BITS-1:0] take_late_id,
    output wire                                      take_push_valid,
    output wire [                 SNOOP_ID_BITS-1:0] take_push_id,
    output wire [           `HSB_LINE_DATA_BITS-1:0] take_push_data,
    output wire                                      send_valid,
    output wire [                 SNOOP_ID_BITS-1:0] send_id,
    output wire                                      send_cancel,
    output wire [           `HSB_LINE_DATA_BITS-1:0] send_data,
    input  wire                                      send_done,
    input  wire                                      end_valid,
    input  wire [                 SNOOP_ID_BITS-1:0] end_id
);

  localparam LINE_BITS = `HSB_LINE_ADDR_BITS;
  localparam INDEX_BITS = $clog2(WB_BUFFERS);
  localparam STATE_BITS = 3;
  localparam [INDEX_BITS-1:0] RESERVED_INDEX = {INDEX_BITS{1'b1}};
  localparam ID_BITS = $clog2(MSHRS + WB_BUFFERS);
  localparam [ID_BITS-1:0] ID_BASE = MSHRS[ID_BITS-1:0];

  // A write-back's transaction id leaves on the snoop id field. With a SNOOP_ID_BITS too narrow
  // for the last buffer's id, this padding has a negative width and the design does not elaborate.
  localparam PAD_BITS = SNOOP_ID_BITS - ID_BITS;

  // buffer states
  localparam [STATE_BITS-1:0] ST_FREE = 3'd0;
  localparam [STATE_BITS-1:0] ST_RESERVED = 3'd1;
  localparam [STATE_BITS-1:0] ST_VICTIM = 3'd2;
  localparam [STATE_BITS-1:0] ST_WAIT_GO = 3'd3;
  localparam [STATE_BITS-1:0] ST_SEND = 3'd4;
  localparam [STATE_BITS-1:0] ST_DRAIN = 3'd5;

  reg [WB_BUFFERS*STATE_BITS-1:0] state_reg;
  reg [WB_BUFFERS*LINE_BITS-1:0] line_reg;
  reg [WB_BUFFERS*`HSB_LINE_DATA_BITS-1:0] data_reg;
  reg [WB_BUFFERS-1:0] data_valid_reg;
  reg [WB_BUFFERS-1:0] taken_reg;
  reg [WB_BUFFERS-1:0] take_wait_reg;
  reg [WB_BUFFERS*SNOOP_ID_BITS-1:0] take_id_reg;
  reg [WB_BUFFERS*MSHRS-1:0] wait_mshr_reg;

  reg sending_reg;
  reg [INDEX_BITS-1:0] sending_index_reg;
  wire [WB_BUFFERS-1:0] send_ready;
  wire send_pick_valid;
  wire [INDEX_BITS-1:0] send_pick_index;
  wire send_load;

  // The walk takes only from the low WB_BUFFERS - 3 ordinary buffers, so fills always keep the
  // last two. Fills may also use a free buffer of the walk share, except the one that a walk
  // waiting for a buffer picks in the same cycle, so the drain is not held to two buffers.
  localparam [WB_BUFFERS-1:0] ORDINARY = {1'b0, {(WB_BUFFERS - 1) {1'b1}}};
  localparam [WB_BUFFERS-1:0] WALK_SHARE = {3'b000, {(WB_BUFFERS - 3) {1'b1}}};
  wire [WB_BUFFERS-1:0] walk_spare = buffer_free & WALK_SHARE;
  reg [WB_BUFFERS-1:0] walk_pick;
  reg [WB_BUFFERS-1:0] spare;
  reg spare_found;
  integer n;

  assign walk_spare_valid = walk_spare != {WB_BUFFERS{1'b0}};
  assign spare_valid = spare != {WB_BUFFERS{1'b0}};

  // last free buffer of the walk share, then the first free one left for a fill
  always @* begin
    walk_pick = {WB_BUFFERS{1'b0}};
    walk_spare_index = {INDEX_BITS{1'b0}};
    for (n = 0; n < WB_BUFFERS; n = n + 1) begin
      if (walk_spare[n]) begin
        walk_pick = {{(WB_BUFFERS - 1) {1'b0}}, 1'b1} << n;
        walk_spare_index = n[INDEX_BITS-1:0];
      end
    end
    spare = buffer_free & ORDINARY & ~(walk_claim ? walk_pick : {WB_BUFFERS{1'b0}});
    spare_found = 1'b0;
    spare_index = {INDEX_BITS{1'b0}};
    for (n = 0; n < WB_BUFFERS; n = n + 1) begin
      if (spare[n] && !spare_found) begin
        spare_found = 1'b1;
        spare_index = n[INDEX_BITS-1:0];
      end
    end
  end

  // snoop takes
  wire [WB_BUFFERS-1:0] data_ready = data_valid_reg & buffer_active;

  assign take_late_valid = victim_data_valid
      && (take_wait_reg[victim_data_index] || (take_valid && (take_index == victim_data_index)));
  assign take_late_id = take_wait_reg[victim_data_index] ?
      take_id_reg[victim_data_index*SNOOP_ID_BITS+:SNOOP_ID_BITS] : take_id;
  assign take_push_valid = take_valid && data_ready[take_index];
  assign take_push_id = take_id;
  assign take_push_data = data_reg[take_index*`HSB_LINE_DATA_BITS+:`HSB_LINE_DATA_BITS];

  // data send selection, held until both beats are out
  assign send_load = !sending_reg || send_done;

  hsb_mshr_arb #(
      .COUNT     (WB_BUFFERS),
      .INDEX_BITS(INDEX_BITS)
  ) u_send_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (send_ready),
      .advance    (send_load),
      .grant_valid(send_pick_valid),
      .grant_index(send_pick_index)
  );

  always @(posedge clk) begin
    if (rst) begin
      sending_reg       <= 1'b0;
      sending_index_reg <= {INDEX_BITS{1'b0}};
    end else if (send_load) begin
      sending_reg       <= send_pick_valid;
      sending_index_reg <= send_pick_index;
    end
  end

  wire [ID_BITS-1:0] sending_txn = ID_BASE + {{(ID_BITS - INDEX_BITS) {1'b0}}, sending_index_reg};

  assign buffer_taken = taken_reg;

  assign send_valid  = sending_reg;
  assign send_id     = {{PAD_BITS{1'b0}}, sending_txn};
  assign send_cancel = taken_reg[sending_index_reg];
  assign send_data   = data_reg[sending_index_reg*`HSB_LINE_DATA_BITS+:`HSB_LINE_DATA_BITS];

  genvar k;
  generate
    for (k = 0; k < WB_BUFFERS; k = k + 1) begin : g_buffer
      localparam [INDEX_BITS-1:0] INDEX = k;
      localparam integer TXN_NUMBER = MSHRS + k;
      localparam [ID_BITS-1:0] TXN = TXN_NUMBER[ID_BITS-1:0];
      wire [STATE_BITS-1:0] state = state_reg[k*STATE_BITS+:STATE_BITS];
      wire reserve = (reserve_valid && (reserve_index == INDEX))
          || (walk_hold_valid && (walk_hold_index == INDEX))
          || (ord_reserve && (INDEX == RESERVED_INDEX));
      wire fill_done = fill_done_valid && (fill_done_index == INDEX);
      wire walk_done = walk_done_valid && (walk_done_index == INDEX);
      wire done = fill_done || walk_done;
      wire done_victim = walk_done ? walk_done_victim : fill_done_victim;
      wire data_in = victim_data_valid && (victim_data_index == INDEX);
      wire take = take_valid && (take_index == INDEX);
      wire sent = sending_reg && send_done && (sending_index_reg == INDEX);
      wire ended = end_valid && (end_id == {{PAD_BITS{1'b0}}, TXN});

      assign buffer_free[k] = state == ST_FREE;
      assign buffer_active[k] = (state == ST_VICTIM) || (state == ST_WAIT_GO) || (state == ST_SEND)
          || (state == ST_DRAIN);
      assign buffer_request[k] = (state == ST_VICTIM)
          && (wait_mshr_reg[k*MSHRS+:MSHRS] == {MSHRS{1'b0}});
      assign buffer_wait_go[k] = state == ST_WAIT_GO;
      assign buffer_line[k*LINE_BITS+:LINE_BITS] = line_reg[k*LINE_BITS+:LINE_BITS];
      assign send_ready[k] = (state == ST_SEND) && data_valid_reg[k]
          && !(sending_reg && (sending_index_reg == INDEX));

      always @(posedge clk) begin
        if (rst) begin
          state_reg[k*STATE_BITS+:STATE_BITS] <= ST_FREE;
          data_valid_reg[k] <= 1'b0;
          taken_reg[k] <= 1'b0;
          take_wait_reg[k] <= 1'b0;
          wait_mshr_reg[k*MSHRS+:MSHRS] <= {MSHRS{1'b0}};
        end else begin
          case (state)
            ST_FREE: begin
              if (reserve) begin
                state_reg[k*STATE_BITS+:STATE_BITS] <= ST_RESERVED;
              end
            end
            ST_RESERVED: begin
              if (done) begin
                state_reg[k*STATE_BITS+:STATE_BITS] <= done_victim ? ST_VICTIM : ST_FREE;
              end
            end
            ST_VICTIM: begin
              if (req_take_valid && (req_take_index == INDEX)) begin
                state_reg[k*STATE_BITS+:STATE_BITS] <= ST_WAIT_GO;
              end
            end
            ST_WAIT_GO: begin
              if (go_valid && (go_index == INDEX)) begin
                state_reg[k*STATE_BITS+:STATE_BITS] <= ST_SEND;
              end
            end
            ST_SEND: begin
              if (sent) begin
                state_reg[k*STATE_BITS+:STATE_BITS] <= ST_DRAIN;
              end
            end
            ST_DRAIN: begin
              if (ended) begin
                state_reg[k*STATE_BITS+:STATE_BITS] <= ST_FREE;
              end
            end
            default: begin
              state_reg[k*STATE_BITS+:STATE_BITS] <= ST_FREE;
            end
          endcase

          // A victim can still have its own fill's MSHR open until the completion acknowledgement
          // leaves, so its WriteBack waits for that MSHR to close to keep one transaction a line.
          if (done && done_victim) begin
            wait_mshr_reg[k*MSHRS+:MSHRS] <= victim_open;
          end else begin
            wait_mshr_reg[k*MSHRS+:MSHRS] <= wait_mshr_reg[k*MSHRS+:MSHRS] & entry_open;
          end

          // a snoop can take a walk victim in the cycle that the buffer receives its line
          if (done && done_victim) begin
            data_valid_reg[k] <= 1'b0;
            taken_reg[k] <= take;
            take_wait_reg[k] <= take;
          end else begin
            if (data_in) begin
              data_valid_reg[k] <= 1'b1;
              take_wait_reg[k]  <= 1'b0;
            end else if (take && !data_valid_reg[k]) begin
              take_wait_reg[k] <= 1'b1;
            end
            if (take) begin
              taken_reg[k] <= 1'b1;
            end
          end
        end
      end

      // line and data
      always @(posedge clk) begin
        if (done && done_victim) begin
          line_reg[k*LINE_BITS+:LINE_BITS] <= walk_done ? walk_done_line : fill_done_line;
        end
        if (data_in) begin
          data_reg[k*`HSB_LINE_DATA_BITS+:`HSB_LINE_DATA_BITS] <= victim_data;
        end
        if (take) begin
          take_id_reg[k*SNOOP_ID_BITS+:SNOOP_ID_BITS] <= take_id;
        end
      end
    end
  endgenerate

endmodule
