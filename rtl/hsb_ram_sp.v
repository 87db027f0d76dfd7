module hsb_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  wire                                       clk,
    input  wire                                       en,
    input  wire                                       we,
    input  wire [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] addr,
    input  wire [                          WIDTH-1:0] wdata,
    output wire [                          WIDTH-1:0] rdata
);

`ifdef HSB_ASAP7_MACROS

  localparam ADDR_BITS = DEPTH > 1 ? $clog2(DEPTH) : 1;

  // macro choice: 256-bit rows in 256x256 or 64x256 macros, anything else in 128x64 tiles
  localparam WIDE = WIDTH % 256 == 0;
  localparam MACRO_DEPTH = !WIDE ? 128 : (DEPTH % 256 == 0 ? 256 : 64);
  localparam MACRO_WIDTH = WIDE ? 256 : 64;
  localparam MACRO_ADDR_BITS = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam SELECT_BITS = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam PAD_BITS = COLUMNS * MACRO_WIDTH;

  reg  [MACRO_ADDR_BITS+SELECT_BITS-1:0] full_addr;
  reg  [                   PAD_BITS-1:0] pad_wdata;
  wire [              ROWS*PAD_BITS-1:0] row_rdata;
  reg  [                SELECT_BITS-1:0] select_reg;
  reg                                    read_last_reg;
  reg  [                      WIDTH-1:0] hold_reg;
  wire [                      WIDTH-1:0] macro_rdata;

  wire [            MACRO_ADDR_BITS-1:0] macro_addr = full_addr[MACRO_ADDR_BITS-1:0];
  wire [                SELECT_BITS-1:0] select = full_addr[MACRO_ADDR_BITS+:SELECT_BITS];

  always @* begin
    full_addr = {(MACRO_ADDR_BITS + SELECT_BITS) {1'b0}};
    full_addr[ADDR_BITS-1:0] = addr;
    pad_wdata = {PAD_BITS{1'b0}};
    pad_wdata[WIDTH-1:0] = wdata;
  end

  genvar row;
  genvar column;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        if (WIDE && MACRO_DEPTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (en && select == row),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row*PAD_BITS+column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (WIDE) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (en && select == row),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row*PAD_BITS+column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (en && select == row),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row*PAD_BITS+column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

  // the macros change rd_out on every enabled cycle, writes included, so the row
  // read last is kept here to hold rdata until the next read
  always @(posedge clk) begin
    read_last_reg <= en && !we;
    if (en && !we) begin
      select_reg <= select;
    end
    if (read_last_reg) begin
      hold_reg <= macro_rdata;
    end
  end

  assign macro_rdata = row_rdata[select_reg*PAD_BITS+:WIDTH];
  assign rdata = read_last_reg ? macro_rdata : hold_reg;

`else

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // behavioural model
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem_reg[addr] <= wdata;
      end else begin
        rdata_reg <= mem_reg[addr];
      end
    end
  end

  assign rdata = rdata_reg;

`endif

endmodule
