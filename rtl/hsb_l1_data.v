`include "hsb_defs.vh"

module hsb_l1_data #(
    parameter LOAD_PORTS = 2,
    parameter L1_SETS    = 128,
    parameter L1_WAYS    = 8,
    parameter BULK_PORTS = 4,
    parameter SET_BITS   = $clog2(L1_SETS),
    parameter WAY_BITS   = $clog2(L1_WAYS),
    parameter COUNT_BITS = $clog2(BULK_PORTS + 1)
) (
    input wire clk,
    input wire rst,

    // maintenance access, read in m2 or fill write in m3
    input  wire                           maint_valid,
    input  wire                           maint_write,
    input  wire [           SET_BITS-1:0] maint_set,
    input  wire [           WAY_BITS-1:0] maint_way,
    input  wire [`HSB_LINE_DATA_BITS-1:0] maint_wdata,
    output wire [`HSB_LINE_DATA_BITS-1:0] maint_rdata,

    // bulk writes
    input  wire [                    BULK_PORTS-1:0] grp_l1_bw_valid,
    input  wire [           BULK_PORTS*SET_BITS-1:0] grp_l1_bw_set,
    input  wire [           BULK_PORTS*WAY_BITS-1:0] grp_l1_bw_way,
    input  wire [BULK_PORTS*`HSB_LINE_DATA_BITS-1:0] grp_l1_bw_data,
    output reg  [                    BULK_PORTS-1:0] l1_grp_bw_grant,
    output reg  [                    COUNT_BITS-1:0] l1_ev_write,

    // load reads
    input  wire [               LOAD_PORTS-1:0] fwd_l1_data_valid,
    input  wire [      LOAD_PORTS*SET_BITS-1:0] fwd_l1_data_set,
    input  wire [      LOAD_PORTS*WAY_BITS-1:0] fwd_l1_data_way,
    input  wire [               LOAD_PORTS-1:0] fwd_l1_data_half,
    output reg  [               LOAD_PORTS-1:0] l1_fwd_data_grant,
    output wire [LOAD_PORTS*`HSB_BEAT_BITS-1:0] l1_fwd_data
);

  localparam BANKS = 8;
  localparam PAIRS = BANKS / 2;
  localparam BANK_BITS = 3;
  localparam PAIR_BITS = 2;
  localparam HALF_BITS = `HSB_BEAT_BITS;
  localparam ROWS = L1_SETS / PAIRS * L1_WAYS;
  localparam ROW_BITS = SET_BITS - PAIR_BITS + WAY_BITS;

  reg     [               PAIRS-1:0] pair_taken;
  reg     [               BANKS-1:0] bank_taken;
  reg     [           PAIR_BITS-1:0] bulk_pair;
  reg     [           BANK_BITS-1:0] load_bank;
  reg     [          COUNT_BITS-1:0] write_count;

  reg     [               BANKS-1:0] bank_en;
  reg     [               BANKS-1:0] bank_we;
  reg     [      BANKS*ROW_BITS-1:0] bank_addr;
  reg     [     BANKS*HALF_BITS-1:0] bank_wdata;
  wire    [     BANKS*HALF_BITS-1:0] bank_rdata;

  reg     [LOAD_PORTS*BANK_BITS-1:0] load_bank_reg;
  reg     [           PAIR_BITS-1:0] maint_pair_reg;

  integer                            port;
  integer                            bank;
  integer                            source;
  integer                            target;
  integer                            lane;

  wire    [           PAIR_BITS-1:0] maint_pair = maint_set[PAIR_BITS-1:0];
  wire    [            ROW_BITS-1:0] maint_row = {maint_set[SET_BITS-1:PAIR_BITS], maint_way};

  // grants: maintenance, then bulk writes, then loads, lower port first
  always @* begin
    pair_taken  = {PAIRS{1'b0}};
    bank_taken  = {BANKS{1'b0}};
    bulk_pair   = {PAIR_BITS{1'b0}};
    load_bank   = {BANK_BITS{1'b0}};
    write_count = {COUNT_BITS{1'b0}};
    if (maint_valid) begin
      pair_taken[maint_pair] = 1'b1;
    end

    for (port = 0; port < BULK_PORTS; port = port + 1) begin
      bulk_pair = grp_l1_bw_set[port*SET_BITS+:PAIR_BITS];
      l1_grp_bw_grant[port] = ~rst & grp_l1_bw_valid[port] & ~pair_taken[bulk_pair];
      write_count = write_count + {{(COUNT_BITS - 1) {1'b0}}, l1_grp_bw_grant[port]};
      if (grp_l1_bw_valid[port]) begin
        pair_taken[bulk_pair] = 1'b1;
      end
    end

    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_taken[bank] = pair_taken[bank/2];
    end
    for (port = 0; port < LOAD_PORTS; port = port + 1) begin
      load_bank = {fwd_l1_data_set[port*SET_BITS+:PAIR_BITS], fwd_l1_data_half[port]};
      l1_fwd_data_grant[port] = ~rst & fwd_l1_data_valid[port] & ~bank_taken[load_bank];
      if (fwd_l1_data_valid[port]) begin
        bank_taken[load_bank] = 1'b1;
      end
    end
  end

  // bank inputs from the granted requester
  always @* begin
    bank_en    = {BANKS{1'b0}};
    bank_we    = {BANKS{1'b0}};
    bank_addr  = {BANKS * ROW_BITS{1'b0}};
    bank_wdata = {BANKS * HALF_BITS{1'b0}};
    for (target = 0; target < BANKS; target = target + 1) begin
      for (source = 0; source < LOAD_PORTS; source = source + 1) begin
        if (l1_fwd_data_grant[source] &&
            {fwd_l1_data_set[source*SET_BITS+:PAIR_BITS], fwd_l1_data_half[source]} == target[BANK_BITS-1:0]) begin
          bank_en[target] = 1'b1;
          bank_addr[target*ROW_BITS+:ROW_BITS] = {
            fwd_l1_data_set[source*SET_BITS+PAIR_BITS+:SET_BITS-PAIR_BITS],
            fwd_l1_data_way[source*WAY_BITS+:WAY_BITS]
          };
        end
      end
      for (source = 0; source < BULK_PORTS; source = source + 1) begin
        if (l1_grp_bw_grant[source] && grp_l1_bw_set[source*SET_BITS+:PAIR_BITS] == target[BANK_BITS-1:1]) begin
          bank_en[target] = 1'b1;
          bank_we[target] = 1'b1;
          bank_addr[target*ROW_BITS+:ROW_BITS] = {
            grp_l1_bw_set[source*SET_BITS+PAIR_BITS+:SET_BITS-PAIR_BITS],
            grp_l1_bw_way[source*WAY_BITS+:WAY_BITS]
          };
          bank_wdata[target*HALF_BITS+:HALF_BITS] = grp_l1_bw_data[source*`HSB_LINE_DATA_BITS+target[0]*HALF_BITS+:HALF_BITS];
        end
      end
      if (maint_valid && maint_pair == target[BANK_BITS-1:1]) begin
        bank_en[target] = 1'b1;
        bank_we[target] = maint_write;
        bank_addr[target*ROW_BITS+:ROW_BITS] = maint_row;
        bank_wdata[target*HALF_BITS+:HALF_BITS] = maint_wdata[target[0]*HALF_BITS+:HALF_BITS];
      end
    end
  end

  genvar index;
  generate
    for (index = 0; index < BANKS; index = index + 1) begin : g_bank
      hsb_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(HALF_BITS)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en[index]),
          .we   (bank_we[index]),
          .addr (bank_addr[index*ROW_BITS+:ROW_BITS]),
          .wdata(bank_wdata[index*HALF_BITS+:HALF_BITS]),
          .rdata(bank_rdata[index*HALF_BITS+:HALF_BITS])
      );
    end
  endgenerate

  // read data one cycle after the access
  always @(posedge clk) begin
    for (lane = 0; lane < LOAD_PORTS; lane = lane + 1) begin
      load_bank_reg[lane*BANK_BITS+:BANK_BITS] <= {
        fwd_l1_data_set[lane*SET_BITS+:PAIR_BITS], fwd_l1_data_half[lane]
      };
    end
    if (maint_valid && !maint_write) begin
      maint_pair_reg <= maint_pair;
    end
  end

  generate
    for (index = 0; index < LOAD_PORTS; index = index + 1) begin : g_load_data
      assign l1_fwd_data[index*HALF_BITS+:HALF_BITS] =
          bank_rdata[load_bank_reg[index*BANK_BITS+:BANK_BITS]*HALF_BITS+:HALF_BITS];
    end
  endgenerate

  assign maint_rdata = bank_rdata[maint_pair_reg*2*HALF_BITS+:2*HALF_BITS];

  always @(posedge clk) begin
    if (rst) begin
      l1_ev_write <= {COUNT_BITS{1'b0}};
    end else begin
      l1_ev_write <= write_count;
    end
  end

endmodule
