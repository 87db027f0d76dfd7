// youngest set bit, where the entries below the tail are the younger segment
function automatic [N-1:0] youngest;
  input [N-1:0] candidates;
  input [IDX_BITS-1:0] tail_index;
  reg [N-1:0] below;
  reg [N-1:0] part;
  reg [N-1:0] higher;
  integer step;
  begin
    below  = ~({N{1'b1}} << tail_index);
    part   = ((candidates & below) != {N{1'b0}}) ? (candidates & below) : (candidates & ~below);
    higher = part >> 1;
    for (step = 1; step < N; step = step * 2) higher = higher | (higher >> step);
    youngest = part & ~higher;
  end
endfunction
