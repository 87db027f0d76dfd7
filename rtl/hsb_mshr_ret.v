`include "hsb_defs.vh"

module hsb_mshr_ret #(
    parameter MSHRS        = 16,
    parameter LOAD_ID_BITS = 8
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire [                    MSHRS-1:0] entry_return,
    input  wire [                    MSHRS-1:0] entry_data_ok,
    input  wire [                  MSHRS*4-1:0] waiter_valid,
    input  wire [     MSHRS*4*LOAD_ID_BITS-1:0] waiter_id,
    input  wire [                MSHRS*4*6-1:0] waiter_offset,
    input  wire [                MSHRS*4*2-1:0] waiter_size,
    input  wire [MSHRS*`HSB_LINE_DATA_BITS-1:0] line_data,
    output wire [                  MSHRS*4-1:0] pick_mask,
    output wire                                 s_mret_valid,
    output wire [             LOAD_ID_BITS-1:0] s_mret_id,
    output wire [                          2:0] s_mret_reason,
    output wire [                         63:0] s_mret_data
);

  localparam MSHR_ID_BITS = $clog2(MSHRS);
  localparam WAITERS = 4;
  localparam WAITER_BITS = 2;
  localparam PICK_BITS = MSHR_ID_BITS + WAITER_BITS;

  wire                    pick_valid;
  wire [MSHR_ID_BITS-1:0] pick_mshr;
  reg  [ WAITER_BITS-1:0] pick_slot;
  wire [   PICK_BITS-1:0] pick_waiter;
  wire [     WAITERS-1:0] pick_waiters;

  // pick stage
  reg                     pick_valid_reg;
  reg  [MSHR_ID_BITS-1:0] pick_mshr_reg;
  reg  [LOAD_ID_BITS-1:0] pick_id_reg;
  reg  [             5:0] pick_offset_reg;
  reg  [             1:0] pick_size_reg;
  reg                     pick_ok_reg;

  // response stage
  reg                     mret_valid_reg;
  reg  [LOAD_ID_BITS-1:0] mret_id_reg;
  reg  [             2:0] mret_reason_reg;
  reg  [            63:0] mret_data_reg;

  hsb_mshr_arb #(
      .COUNT     (MSHRS),
      .INDEX_BITS(MSHR_ID_BITS)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (entry_return),
      .advance    (1'b1),
      .grant_valid(pick_valid),
      .grant_index(pick_mshr)
  );

  assign pick_waiters = waiter_valid[pick_mshr*WAITERS+:WAITERS];

  always @* begin
    casez (pick_waiters)
      4'b???1: pick_slot = 2'd0;
      4'b??10: pick_slot = 2'd1;
      4'b?100: pick_slot = 2'd2;
      default: pick_slot = 2'd3;
    endcase
  end

  assign pick_waiter = {pick_mshr, pick_slot};
  assign pick_mask   = {{(MSHRS * WAITERS - 1) {1'b0}}, pick_valid} << pick_waiter;

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg <= 1'b0;
    end else begin
      pick_valid_reg <= pick_valid;
    end
  end

  always @(posedge clk) begin
    if (pick_valid) begin
      pick_mshr_reg   <= pick_mshr;
      pick_id_reg     <= waiter_id[pick_waiter*LOAD_ID_BITS+:LOAD_ID_BITS];
      pick_offset_reg <= waiter_offset[pick_waiter*6+:6];
      pick_size_reg   <= waiter_size[pick_waiter*2+:2];
      pick_ok_reg     <= entry_data_ok[pick_mshr];
    end
  end

  // load value from the line
  wire [`HSB_LINE_DATA_BITS-1:0] line = line_data[pick_mshr_reg*`HSB_LINE_DATA_BITS+: `HSB_LINE_DATA_BITS];
  wire [63:0] word = line[pick_offset_reg[5:3]*64+:64];
  wire [63:0] shifted = word >> {pick_offset_reg[2:0], 3'b000};
  reg [63:0] value;

  always @* begin
    case (pick_size_reg)
      2'd0: value = {56'd0, shifted[7:0]};
      2'd1: value = {48'd0, shifted[15:0]};
      2'd2: value = {32'd0, shifted[31:0]};
      default: value = shifted;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      mret_valid_reg  <= 1'b0;
      mret_id_reg     <= {LOAD_ID_BITS{1'b0}};
      mret_reason_reg <= `HSB_LD_OK;
      mret_data_reg   <= 64'd0;
    end else begin
      mret_valid_reg  <= pick_valid_reg;
      mret_id_reg     <= pick_id_reg;
      mret_reason_reg <= pick_ok_reg ? `HSB_LD_OK : `HSB_LD_RETRY;
      mret_data_reg   <= pick_ok_reg ? value : 64'd0;
    end
  end

  assign s_mret_valid  = mret_valid_reg;
  assign s_mret_id     = mret_id_reg;
  assign s_mret_reason = mret_reason_reg;
  assign s_mret_data   = mret_data_reg;

endmodule
