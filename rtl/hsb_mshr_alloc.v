`include "hsb_defs.vh"

module hsb_mshr_alloc #(
    parameter MSHRS      = 16,
    parameter WB_BUFFERS = 8
) (
    input  wire                                      rst,
    input  wire [                               1:0] port_valid,
    input  wire [           `HSB_LINE_ADDR_BITS-1:0] line0,
    input  wire [           `HSB_LINE_ADDR_BITS-1:0] line1,
    input  wire [     MSHRS*`HSB_LINE_ADDR_BITS-1:0] entry_line,
    input  wire [                         MSHRS-1:0] entry_active,
    input  wire [                         MSHRS-1:0] entry_free,
    input  wire [                         MSHRS-1:0] entry_joinable,
    input  wire [                       MSHRS*4-1:0] entry_waiters,
    input  wire [WB_BUFFERS*`HSB_LINE_ADDR_BITS-1:0] wb_line,
    input  wire [                    WB_BUFFERS-1:0] wb_active,
    input  wire                                      wb_reserved_free,
    input  wire                                      victim_valid,
    input  wire [           `HSB_LINE_ADDR_BITS-1:0] victim_line,
    input  wire [                    WB_BUFFERS-1:0] victim_onehot,
    input  wire                                      pf_valid,
    input  wire [           `HSB_LINE_ADDR_BITS-1:0] pf_line,
    input  wire                                      ord_valid,
    input  wire [           `HSB_LINE_ADDR_BITS-1:0] ord_line,
    output wire [                    WB_BUFFERS-1:0] port0_wb_dep,
    output wire [                    WB_BUFFERS-1:0] port1_wb_dep,
    output wire                                      join0,
    output wire [                 $clog2(MSHRS)-1:0] join0_index,
    output wire [                               1:0] join0_slot,
    output wire                                      new0,
    output wire [                 $clog2(MSHRS)-1:0] new0_index,
    output wire                                      share,
    output wire                                      join1,
    output wire [                 $clog2(MSHRS)-1:0] join1_index,
    output wire [                               1:0] join1_slot,
    output wire                                      new1,
    output wire [                 $clog2(MSHRS)-1:0] new1_index,
    output wire                                      pf_ready,
    output wire                                      pf_alloc,
    output wire [                 $clog2(MSHRS)-1:0] pf_index,
    output wire                                      ord_ready
);

  localparam LINE_BITS = `HSB_LINE_ADDR_BITS;
  localparam MSHR_ID_BITS = $clog2(MSHRS);
  localparam WAITERS = 4;
  localparam WAITER_BITS = 2;
  localparam ORDINARY = MSHRS - 1;
  localparam [MSHRS-1:0] ORDINARY_MASK = {1'b0, {ORDINARY{1'b1}}};
  localparam [MSHR_ID_BITS+2:0] PF_FLOOR = ORDINARY[MSHR_ID_BITS+2:0];

  function [MSHR_ID_BITS-1:0] first_mshr;
    input [MSHRS-1:0] bits;
    integer n;
    reg found;
    begin
      first_mshr = {MSHR_ID_BITS{1'b0}};
      found = 1'b0;
      for (n = 0; n < MSHRS; n = n + 1) begin
        if (bits[n] && !found) begin
          found = 1'b1;
          first_mshr = n[MSHR_ID_BITS-1:0];
        end
      end
    end
  endfunction

  function [MSHR_ID_BITS-1:0] last_mshr;
    input [MSHRS-1:0] bits;
    integer n;
    begin
      last_mshr = {MSHR_ID_BITS{1'b0}};
      for (n = 0; n < MSHRS; n = n + 1) begin
        if (bits[n]) begin
          last_mshr = n[MSHR_ID_BITS-1:0];
        end
      end
    end
  endfunction

  function [MSHR_ID_BITS:0] count_mshr;
    input [MSHRS-1:0] bits;
    integer n;
    begin
      count_mshr = {(MSHR_ID_BITS + 1) {1'b0}};
      for (n = 0; n < MSHRS; n = n + 1) begin
        count_mshr = count_mshr + {{MSHR_ID_BITS{1'b0}}, bits[n]};
      end
    end
  endfunction

  function [WAITER_BITS-1:0] first_slot;
    input [WAITERS-1:0] bits;
    begin
      casez (bits)
        4'b???1: first_slot = 2'd0;
        4'b??10: first_slot = 2'd1;
        4'b?100: first_slot = 2'd2;
        default: first_slot = 2'd3;
      endcase
    end
  endfunction

  // line matches
  wire [     MSHRS-1:0] match_port0;
  wire [     MSHRS-1:0] match_port1;
  wire [     MSHRS-1:0] match_pf;
  wire [     MSHRS-1:0] match_ord;
  wire [     MSHRS-1:0] has_slot;
  wire [     MSHRS-1:0] has_two;
  wire [WB_BUFFERS-1:0] wb_match_port0;
  wire [WB_BUFFERS-1:0] wb_match_port1;
  wire [WB_BUFFERS-1:0] wb_match_pf;
  wire [WB_BUFFERS-1:0] wb_match_ord;

  genvar i;
  generate
    for (i = 0; i < MSHRS; i = i + 1) begin : g_mshr
      wire [LINE_BITS-1:0] line = entry_line[i*LINE_BITS+:LINE_BITS];
      wire [  WAITERS-1:0] waiters = entry_waiters[i*WAITERS+:WAITERS];
      assign match_port0[i] = entry_active[i] && (line == line0);
      assign match_port1[i] = entry_active[i] && (line == line1);
      assign match_pf[i] = entry_active[i] && (line == pf_line);
      assign match_ord[i] = entry_active[i] && (line == ord_line);
      assign has_slot[i] = waiters != 4'b1111;
      assign has_two[i] = (waiters == 4'b0000) || (waiters == 4'b0001) || (waiters == 4'b0010)
          || (waiters == 4'b0100) || (waiters == 4'b1000) || (waiters == 4'b0011)
          || (waiters == 4'b0101) || (waiters == 4'b0110) || (waiters == 4'b1001)
          || (waiters == 4'b1010) || (waiters == 4'b1100);
    end

    for (i = 0; i < WB_BUFFERS; i = i + 1) begin : g_wb
      wire [LINE_BITS-1:0] line = wb_line[i*LINE_BITS+:LINE_BITS];
      assign wb_match_port0[i] = wb_active[i] && (line == line0);
      assign wb_match_port1[i] = wb_active[i] && (line == line1);
      assign wb_match_pf[i] = wb_active[i] && (line == pf_line);
      assign wb_match_ord[i] = wb_active[i] && (line == ord_line);
    end
  endgenerate

  // a new entry waits for a write-back of its line
  assign port0_wb_dep = wb_match_port0
      | ((victim_valid && (victim_line == line0)) ? victim_onehot : {WB_BUFFERS{1'b0}});
  assign port1_wb_dep = wb_match_port1
      | ((victim_valid && (victim_line == line1)) ? victim_onehot : {WB_BUFFERS{1'b0}});

  // free ordinary entries
  wire [       MSHRS-1:0] free_ordinary = entry_free & ORDINARY_MASK;
  wire [MSHR_ID_BITS-1:0] free_first = first_mshr(free_ordinary);
  wire [       MSHRS-1:0] free_rest = free_ordinary & ~({{(MSHRS - 1) {1'b0}}, 1'b1} << free_first);
  wire [MSHR_ID_BITS-1:0] free_second = first_mshr(free_rest);
  wire [  MSHR_ID_BITS:0] free_count = count_mshr(free_ordinary);

  // port 0
  wire [       MSHRS-1:0] join0_candidates = match_port0 & entry_joinable & has_slot;
  assign join0 = port_valid[0] && (join0_candidates != {MSHRS{1'b0}});
  assign join0_index = first_mshr(join0_candidates);
  assign join0_slot = first_slot(~entry_waiters[join0_index*WAITERS+:WAITERS]);
  // a load that cannot join the transaction on its line replays instead of queueing a second
  // request, whose clean grant would land after that transaction had installed the line and a
  // group had written it
  assign new0 = port_valid[0] && !join0 && (match_port0 == {MSHRS{1'b0}})
      && (free_ordinary != {MSHRS{1'b0}});
  assign new0_index = free_first;

  // port 1, sharing the entry that port 0 opens on the same line
  wire [MSHRS-1:0] join0_exclude = (join0 && !has_two[join0_index]) ?
      ({{(MSHRS - 1) {1'b0}}, 1'b1} << join0_index) : {MSHRS{1'b0}};
  wire [MSHRS-1:0] join1_candidates = match_port1 & entry_joinable & has_slot & ~join0_exclude;
  wire [WAITERS-1:0] join1_open = ~entry_waiters[join1_index*WAITERS+:WAITERS]
      & ~((join0 && (join0_index == join1_index)) ? (4'b0001 << join0_slot) : 4'b0000);
  assign share = port_valid[1] && new0 && (line0 == line1);
  assign join1 = port_valid[1] && !share && (join1_candidates != {MSHRS{1'b0}});
  assign join1_index = first_mshr(join1_candidates);
  assign join1_slot = first_slot(join1_open);
  assign new1 = port_valid[1] && !share && !join1 && (match_port1 == {MSHRS{1'b0}})
      && (new0 ? (free_rest != {MSHRS{1'b0}}) : (free_ordinary != {MSHRS{1'b0}}));
  assign new1_index = new0 ? free_second : free_first;

  // prefetches keep more than a quarter of the ordinary entries for loads
  wire pf_busy = (match_pf != {MSHRS{1'b0}}) || (wb_match_pf != {WB_BUFFERS{1'b0}})
      || (victim_valid && (victim_line == pf_line))
      || (port_valid[0] && (line0 == pf_line))
      || (port_valid[1] && (line1 == pf_line))
      || (ord_valid && (ord_line == pf_line));
  wire [1:0] loads_new = {1'b0, new0} + {1'b0, new1};
  wire [1:0] loads_after = loads_new + 2'd1;
  wire [MSHR_ID_BITS+2:0] pf_left = {free_count, 2'b00};
  wire [MSHR_ID_BITS+2:0] pf_need = PF_FLOOR + {{(MSHR_ID_BITS - 1) {1'b0}}, loads_after, 2'b00};
  assign pf_ready = !rst && !pf_busy && (pf_left > pf_need);
  assign pf_alloc = pf_valid && pf_ready;
  assign pf_index = last_mshr(free_ordinary);

  // ordered requests
  wire ord_busy = (match_ord != {MSHRS{1'b0}}) || (wb_match_ord != {WB_BUFFERS{1'b0}})
      || (victim_valid && (victim_line == ord_line))
      || (port_valid[0] && (line0 == ord_line))
      || (port_valid[1] && (line1 == ord_line));
  assign ord_ready = !rst && entry_free[MSHRS-1] && wb_reserved_free && !ord_busy;

endmodule
