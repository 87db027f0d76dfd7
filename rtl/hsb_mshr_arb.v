module hsb_mshr_arb #(
    parameter COUNT      = 4,
    parameter INDEX_BITS = 2
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [     COUNT-1:0] request,
    input  wire                  advance,
    output wire                  grant_valid,
    output reg  [INDEX_BITS-1:0] grant_index
);

  reg     [INDEX_BITS-1:0] last_reg;
  wire    [     COUNT-1:0] upper_mask;
  wire    [     COUNT-1:0] upper_request;
  reg                      upper_found;
  reg     [INDEX_BITS-1:0] upper_index;
  reg                      lower_found;
  reg     [INDEX_BITS-1:0] lower_index;
  integer                  k;

  wire    [     COUNT-1:0] last_bit;
  wire    [     COUNT-1:0] at_or_below;

  // requests above the last grant go first
  assign last_bit      = {{(COUNT - 1) {1'b0}}, 1'b1} << last_reg;
  assign at_or_below   = last_bit | (last_bit - 1'b1);
  assign upper_mask    = ~at_or_below;
  assign upper_request = request & upper_mask;
  assign grant_valid   = |request;

  always @* begin
    upper_found = 1'b0;
    upper_index = {INDEX_BITS{1'b0}};
    lower_found = 1'b0;
    lower_index = {INDEX_BITS{1'b0}};
    for (k = 0; k < COUNT; k = k + 1) begin
      if (upper_request[k] && !upper_found) begin
        upper_found = 1'b1;
        upper_index = k[INDEX_BITS-1:0];
      end
      if (request[k] && !lower_found) begin
        lower_found = 1'b1;
        lower_index = k[INDEX_BITS-1:0];
      end
    end
    grant_index = upper_found ? upper_index : lower_index;
  end

  always @(posedge clk) begin
    if (rst) begin
      last_reg <= {INDEX_BITS{1'b1}};
    end else if (advance && grant_valid) begin
      last_reg <= grant_index;
    end
  end

endmodule
