module hsb_l1_keep_formal (
    input wire clk,
    input wire rst,
    input wire is_fill,
    input wire fill_dataless,
    input wire fill_keep,
    input wire fill_writes,
    input wire update_state_write,
    input wire tag_row_same,
    input wire l1_err
);

  reg started_reg = 1'b0;
  reg keep_last_reg;

  always @(posedge clk) begin
    started_reg   <= 1'b1;
    keep_last_reg <= !rst && is_fill && !fill_dataless && fill_keep;
  end

  // a data grant that meets a dirty or locked copy raises the error and changes nothing
  always @* begin
    if (started_reg && !rst) begin
      l1_keep_error : assert (l1_err == keep_last_reg);
      l1_keep_copy :
      assert (!(is_fill && fill_keep) || (!fill_writes && !update_state_write && tag_row_same));
    end
  end

endmodule

bind hsb_l1_pipe hsb_l1_keep_formal u_keep (
    .clk               (clk),
    .rst               (rst),
    .is_fill           (is_fill),
    .fill_dataless     (m1_fill_dataless_reg),
    .fill_keep         (fill_keep),
    .fill_writes       (fill_writes),
    .update_state_write(update_state_write),
    .tag_row_same      (tag_write_row == tag_read_row),
    .l1_err            (l1_err)
);
