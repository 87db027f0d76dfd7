module hsb_l1_repl_formal #(
    parameter L1_SETS = 2,
    parameter L1_WAYS = 8
) (
    input wire clk,
    input wire rst,
    input wire [$clog2(L1_SETS)-1:0] set,
    input wire [L1_WAYS-1:0] candidate,
    input wire [L1_WAYS-1:0] invalid,
    input wire touch_valid,
    input wire [$clog2(L1_WAYS)-1:0] touch_way
);

  wire [$clog2(L1_WAYS)-1:0] victim_way;
  wire victim_found;

  hsb_l1_repl #(
      .L1_SETS(L1_SETS),
      .L1_WAYS(L1_WAYS)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .set         (set),
      .candidate   (candidate),
      .invalid     (invalid),
      .victim_way  (victim_way),
      .victim_found(victim_found),
      .touch_valid (touch_valid),
      .touch_way   (touch_way)
  );

  // the pipeline builds candidate from enabled ways that are neither locked nor pinned
  always @* begin
    if (!rst) begin
      repl_candidate : assert (!victim_found || candidate[victim_way]);
      repl_found : assert (victim_found == |candidate);
      repl_invalid_first : assert (!victim_found || !(|(candidate & invalid)) || invalid[victim_way]);
    end
  end

endmodule
