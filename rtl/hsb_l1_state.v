`include "hsb_defs.vh"

module hsb_l1_state #(
    parameter L1_SETS    = 128,
    parameter L1_WAYS    = 8,
    parameter BULK_PORTS = 4,
    parameter SET_BITS   = $clog2(L1_SETS),
    parameter WAY_BITS   = $clog2(L1_WAYS)
) (
    input wire clk,
    input wire rst,

    // maintenance pipeline update
    input wire                update_valid,
    input wire [SET_BITS-1:0] update_set,
    input wire [WAY_BITS-1:0] update_way,
    input wire                update_state_write,
    input wire [         1:0] update_state,
    input wire                update_lock,
    input wire                update_pin_set,
    input wire                update_pin_clear,

    // bulk writes and unlock
    input wire [         BULK_PORTS-1:0] bulk_grant,
    input wire [BULK_PORTS*SET_BITS-1:0] bulk_set,
    input wire [BULK_PORTS*WAY_BITS-1:0] bulk_way,
    input wire                           unlock,

    output wire [2*L1_SETS*L1_WAYS-1:0] state_vec,
    output wire [  L1_SETS*L1_WAYS-1:0] lock_vec,
    output wire [  L1_SETS*L1_WAYS-1:0] pin_vec
);

  localparam ENTRIES = L1_SETS * L1_WAYS;
  localparam ENTRY_BITS = SET_BITS + WAY_BITS;
  localparam STATE_BITS = 2;

  reg     [STATE_BITS*ENTRIES-1:0] state_reg;
  reg     [STATE_BITS*ENTRIES-1:0] state_next;
  reg     [           ENTRIES-1:0] lock_reg;
  reg     [           ENTRIES-1:0] lock_next;
  reg     [           ENTRIES-1:0] pin_reg;
  reg     [           ENTRIES-1:0] pin_next;

  wire    [        ENTRY_BITS-1:0] update_entry = {update_set, update_way};
  reg     [        ENTRY_BITS-1:0] bulk_entry;
  integer                          port;

  // a lock or pin taken in the cycle of an unlock belongs to the next lock phase and stays
  always @* begin
    state_next = state_reg;
    lock_next  = unlock ? {ENTRIES{1'b0}} : lock_reg;
    pin_next   = unlock ? {ENTRIES{1'b0}} : pin_reg;
    bulk_entry = {ENTRY_BITS{1'b0}};

    if (update_valid) begin
      if (update_state_write) begin
        state_next[update_entry*STATE_BITS+:STATE_BITS] = update_state;
      end
      if (update_lock) begin
        lock_next[update_entry] = 1'b1;
      end
      if (update_pin_set) begin
        pin_next[update_entry] = 1'b1;
      end
      if (update_pin_clear) begin
        pin_next[update_entry] = 1'b0;
      end
    end

    // bulk-written lines become dirty
    for (port = 0; port < BULK_PORTS; port = port + 1) begin
      if (bulk_grant[port]) begin
        bulk_entry = {bulk_set[port*SET_BITS+:SET_BITS], bulk_way[port*WAY_BITS+:WAY_BITS]};
        state_next[bulk_entry*STATE_BITS+:STATE_BITS] = `HSB_ST_M;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= {STATE_BITS * ENTRIES{1'b0}};
      lock_reg  <= {ENTRIES{1'b0}};
      pin_reg   <= {ENTRIES{1'b0}};
    end else begin
      state_reg <= state_next;
      lock_reg  <= lock_next;
      pin_reg   <= pin_next;
    end
  end

  assign state_vec = state_reg;
  assign lock_vec  = lock_reg;
  assign pin_vec   = pin_reg;

endmodule
