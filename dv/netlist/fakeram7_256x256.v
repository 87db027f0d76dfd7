module fakeram7_256x256 (
    output reg  [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  reg [255:0] mem_reg[0:255];
  integer row;

  // an unknown enable or address on a possible write corrupts every row, and
  // rd_out is unknown after a write and on an idle cycle, because the macro
  // does not specify it there and the wrapper must not depend on it
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem_reg[addr_in] <= wd_in;
      rd_out <= {256{1'bx}};
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (row = 0; row < 256; row = row + 1) begin
        mem_reg[row] <= {256{1'bx}};
      end
      rd_out <= {256{1'bx}};
    end else if (ce_in === 1'b1) begin
      rd_out <= mem_reg[addr_in];
    end else begin
      rd_out <= {256{1'bx}};
    end
  end

endmodule
