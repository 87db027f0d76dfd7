function automatic [7:0] byte_mask;
  input [1:0] size;
  input [2:0] offset;
  begin
    case (size)
      2'd0: byte_mask = 8'h01;
      2'd1: byte_mask = 8'h03;
      2'd2: byte_mask = 8'h0f;
      default: byte_mask = 8'hff;
    endcase
    byte_mask = byte_mask << offset;
  end
endfunction
