module fakeram7_model #(
    parameter WIDTH     = 256,
    parameter DEPTH     = 256,
    parameter ADDR_BITS = $clog2(DEPTH)
) (
    output reg  [    WIDTH-1:0] rd_out,
    input  wire [ADDR_BITS-1:0] addr_in,
    input  wire                 we_in,
    input  wire [    WIDTH-1:0] wd_in,
    input  wire                 clk,
    input  wire                 ce_in
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  integer row;

  // an unknown enable or address on a possible write corrupts every row, and
  // rd_out is unknown after a write and on an idle cycle, because the macro
  // does not specify it there and the wrapper must not depend on it
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem_reg[addr_in] <= wd_in;
      rd_out <= {WIDTH{1'bx}};
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        mem_reg[row] <= {WIDTH{1'bx}};
      end
      rd_out <= {WIDTH{1'bx}};
    end else if (ce_in === 1'b1) begin
      rd_out <= mem_reg[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
