`include "hsb_defs.vh"

module hsb_fwd_checker #(
    parameter LOAD_PORTS   = 2,
    parameter LOAD_ID_BITS = 8
) (
    input wire clk,
    input wire rst,

    input wire [LOAD_PORTS-1:0] s_load_valid,
    input wire [LOAD_PORTS-1:0] s_load_ready,
    input wire [LOAD_PORTS*LOAD_ID_BITS-1:0] s_load_id,
    input wire [48*LOAD_PORTS-1:0] s_load_addr,
    input wire [2*LOAD_PORTS-1:0] s_load_size,
    input wire [LOAD_PORTS-1:0] s_load_resp_valid,
    input wire [LOAD_PORTS*LOAD_ID_BITS-1:0] s_load_resp_id,
    input wire [3*LOAD_PORTS-1:0] s_load_resp_reason,
    input wire [64*LOAD_PORTS-1:0] s_load_resp_data,
    input wire [LOAD_PORTS-1:0] fwd_sq_valid,
    input wire [8*LOAD_PORTS-1:0] sq_fwd_mask,
    input wire [8*LOAD_PORTS-1:0] sb_fwd_mask,
    input wire [LOAD_PORTS-1:0] fwd_l1_tag_valid,
    input wire [LOAD_PORTS-1:0] l1_fwd_tag_grant,
    input wire [LOAD_PORTS-1:0] l1_fwd_hit,
    input wire [LOAD_PORTS-1:0] fwd_l1_data_valid,
    input wire [LOAD_PORTS-1:0] l1_fwd_data_grant,
    input wire [LOAD_PORTS-1:0] fwd_mshr_valid,
    input wire [LOAD_PORTS*LOAD_ID_BITS-1:0] fwd_mshr_id,
    input wire [LOAD_PORTS-1:0] mshr_fwd_accept,
    input wire l1_notice_valid,
    input wire [41:0] l1_notice_line
);

  localparam P = LOAD_PORTS;
  localparam ID_BITS = LOAD_ID_BITS;
  localparam IDS = 1 << LOAD_ID_BITS;
  localparam LATENCY = 3;

  default clocking cb @(posedge clk);
  endclocking

  function automatic logic [7:0] load_bytes(input logic [2:0] offset, input logic [1:0] size);
    for (int b = 0; b < 8; b++) load_bytes[b] = (b >> size) == (int'(offset) >> size);
  endfunction

  // loads in flight, by id
  logic in_flight[IDS];
  logic notice_seen[IDS];
  logic [41:0] line[IDS];
  int port_of[IDS];
  logic [1:0] size_of[IDS];

  logic [P-1:0] accept;
  logic [P-1:0] handoff;
  assign accept  = s_load_valid & s_load_ready;
  assign handoff = fwd_mshr_valid & mshr_fwd_accept;

  function automatic logic released(input int id);
    released = 1'b0;
    for (int p = 0; p < P; p++) begin
      if (s_load_resp_valid[p] && int'(s_load_resp_id[ID_BITS*p+:ID_BITS]) == id) released = 1'b1;
      if (handoff[p] && int'(fwd_mshr_id[ID_BITS*p+:ID_BITS]) == id) released = 1'b1;
    end
  endfunction

  // a notice in the cycle of the response itself reaches the core a cycle
  // after the response, so it is not counted against that response
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int id = 0; id < IDS; id++) begin
        in_flight[id]   <= 1'b0;
        notice_seen[id] <= 1'b0;
      end
    end else begin
      for (int p = 0; p < P; p++) begin
        int id;
        id = int'(s_load_resp_id[ID_BITS*p+:ID_BITS]);
        if (s_load_resp_valid[p]) begin
          if (!in_flight[id]) $error("response for load %0d that is not in flight", id);
          else if (port_of[id] != p) $error("response for load %0d on the wrong port", id);
          if (s_load_resp_reason[3*p+:3] == `HSB_LD_OK && notice_seen[id])
            $error("load %0d returned data after a notice to its line", id);
          if (s_load_resp_reason[3*p+:3] == `HSB_LD_OK &&
              (s_load_resp_data[64*p+:64] >> (8 << size_of[id])) != 64'h0 && size_of[id] != 2'd3)
            $error("load %0d data not zero above its size", id);
          in_flight[id] <= 1'b0;
        end
        id = int'(fwd_mshr_id[ID_BITS*p+:ID_BITS]);
        if (handoff[p]) begin
          if (!in_flight[id]) $error("miss hand-off for load %0d that is not in flight", id);
          if (notice_seen[id] || (l1_notice_valid && l1_notice_line == line[id]))
            $error("miss hand-off for load %0d after a notice to its line", id);
          in_flight[id] <= 1'b0;
        end
      end
      for (int id = 0; id < IDS; id++)
      if (in_flight[id] && l1_notice_valid && l1_notice_line == line[id]) notice_seen[id] <= 1'b1;
      for (int p = 0; p < P; p++) begin
        int id;
        id = int'(s_load_id[ID_BITS*p+:ID_BITS]);
        if (accept[p]) begin
          if (in_flight[id] && !released(id)) $error("load id %0d reused while in flight", id);
          for (int q = 0; q < p; q++)
          if (accept[q] && s_load_id[ID_BITS*q+:ID_BITS] == s_load_id[ID_BITS*p+:ID_BITS])
            $error("load id %0d accepted on two ports at once", id);
          in_flight[id] <= 1'b1;
          line[id] <= s_load_addr[48*p+6+:42];
          port_of[id] <= p;
          size_of[id] <= s_load_size[2*p+:2];
          notice_seen[id] <= l1_notice_valid && l1_notice_line == s_load_addr[48*p+6+:42];
        end
      end
    end
  end

  generate
    genvar port;
    for (port = 0; port < P; port = port + 1) begin : g_port
      logic [ID_BITS-1:0] id;
      logic [ID_BITS-1:0] resp_id;
      logic [2:0] reason;
      assign id = s_load_id[ID_BITS*port+:ID_BITS];
      assign resp_id = s_load_resp_id[ID_BITS*port+:ID_BITS];
      assign reason = s_load_resp_reason[3*port+:3];

      // history of this port, by cycles since the event
      logic [LATENCY:1] accept_q;
      logic [ID_BITS-1:0] id_q[LATENCY:1];
      logic [LATENCY:1] handoff_q;
      logic [LATENCY:1] mshr_refused_q;
      logic [LATENCY:1] bank_refused_q;
      logic [LATENCY:1] tag_refused_q;
      logic search_q;
      logic [7:0] bytes_q;

      always_ff @(posedge clk) begin
        accept_q <= {accept_q[LATENCY-1:1], accept[port]};
        handoff_q <= {handoff_q[LATENCY-1:1], handoff[port]};
        mshr_refused_q <= {
          mshr_refused_q[LATENCY-1:1], fwd_mshr_valid[port] & ~mshr_fwd_accept[port]
        };
        bank_refused_q <= {
          bank_refused_q[LATENCY-1:1], fwd_l1_data_valid[port] & ~l1_fwd_data_grant[port]
        };
        tag_refused_q <= {
          tag_refused_q[LATENCY-1:1], fwd_l1_tag_valid[port] & ~l1_fwd_tag_grant[port]
        };
        id_q[1] <= id;
        for (int k = 2; k <= LATENCY; k++) id_q[k] <= id_q[k-1];
        search_q <= fwd_sq_valid[port];
        bytes_q  <= load_bytes(s_load_addr[48*port+:3], s_load_size[2*port+:2]);
      end

      // one response per load: on the port three cycles later, or a hand-off in s1
      assert property (disable iff (rst) accept[port] |-> ##LATENCY
          ((s_load_resp_valid[port] && resp_id == id_q[LATENCY]) || handoff_q[LATENCY-1]))
      else $error("accepted load without a response (port %0d)", port);

      assert property (disable iff (rst) handoff[port] |-> accept_q[1] &&
          fwd_mshr_id[ID_BITS*port+:ID_BITS] == id_q[1])
      else $error("miss hand-off without a load in s1 (port %0d)", port);

      // The notice leaves the L1 a cycle after the change, so a hand-off in that M1 cycle
      // would see it only in the next cycle.
      logic [41:0] handoff_line_q;
      always_ff @(posedge clk) handoff_line_q <= line[fwd_mshr_id[ID_BITS*port+:ID_BITS]];

      assert property (disable iff (rst) handoff_q[1] && l1_notice_valid |->
          l1_notice_line != handoff_line_q)
      else $error("miss hand-off in the cycle before a notice to its line (port %0d)", port);

      assert property (disable iff (rst) handoff[port] |-> ##(LATENCY-1) !s_load_resp_valid[port])
      else $error("load answered after its miss hand-off (port %0d)", port);

      assert property (disable iff (rst) s_load_resp_valid[port] |-> accept_q[LATENCY])
      else $error("response without an accepted load (port %0d)", port);

      // reasons
      assert property (disable iff (rst) s_load_resp_valid[port] |-> !$isunknown(
          reason
      ) && (reason != `HSB_LD_OK || !$isunknown(
          s_load_resp_data[64*port+:64]
      )))
      else $error("response reason or data unknown (port %0d)", port);

      assert property (disable iff (rst) s_load_resp_valid[port] && reason == `HSB_LD_NO_MSHR |->
          mshr_refused_q[LATENCY-1])
      else $error("reason 6 without a refused miss (port %0d)", port);

      assert property (disable iff (rst) s_load_resp_valid[port] && reason == `HSB_LD_BANK |->
          bank_refused_q[LATENCY-1] || tag_refused_q[LATENCY])
      else $error("reason 5 without a refused bank (port %0d)", port);

      assert property (disable iff (rst) s_load_resp_valid[port] && reason != `HSB_LD_OK |->
          s_load_resp_data[64*port+:64] == 64'h0)
      else $error("replay with data (port %0d)", port);

      // l1 requests only for loads that no store covers
      assert property (disable iff (rst) fwd_l1_data_valid[port] |->
          l1_fwd_hit[port] && sq_fwd_mask[8*port+:8] == 8'h00 && sb_fwd_mask[8*port+:8] == 8'h00)
      else $error("data bank request for a covered load or a miss (port %0d)", port);

      assert property (disable iff (rst) fwd_mshr_valid[port] |->
          !l1_fwd_hit[port] && sq_fwd_mask[8*port+:8] == 8'h00 && sb_fwd_mask[8*port+:8] == 8'h00)
      else $error("miss request for a covered load or a hit (port %0d)", port);

      // searches report only the load's own bytes
      assert property (disable iff (rst) search_q |->
          ((sq_fwd_mask[8*port+:8] | sb_fwd_mask[8*port+:8]) & ~bytes_q) == 8'h00)
      else $error("search reports bytes outside the load (port %0d)", port);

      c_partial_queue_and_buffer :
      cover property (disable iff (rst) search_q && sq_fwd_mask[8*port+:8] != 8'h00 &&
          (sb_fwd_mask[8*port+:8] & ~sq_fwd_mask[8*port+:8]) != 8'h00 &&
          (sq_fwd_mask[8*port+:8] | sb_fwd_mask[8*port+:8]) != bytes_q);
    end
  endgenerate

endmodule

bind hsb_fwd hsb_fwd_checker #(
    .LOAD_PORTS  (LOAD_PORTS),
    .LOAD_ID_BITS(LOAD_ID_BITS)
) u_hsb_fwd_checker (
    .clk               (clk),
    .rst               (rst),
    .s_load_valid      (s_load_valid),
    .s_load_ready      (s_load_ready),
    .s_load_id         (s_load_id),
    .s_load_addr       (s_load_addr),
    .s_load_size       (s_load_size),
    .s_load_resp_valid (s_load_resp_valid),
    .s_load_resp_id    (s_load_resp_id),
    .s_load_resp_reason(s_load_resp_reason),
    .s_load_resp_data  (s_load_resp_data),
    .fwd_sq_valid      (fwd_sq_valid),
    .sq_fwd_mask       (sq_fwd_mask),
    .sb_fwd_mask       (sb_fwd_mask),
    .fwd_l1_tag_valid  (fwd_l1_tag_valid),
    .l1_fwd_tag_grant  (l1_fwd_tag_grant),
    .l1_fwd_hit        (l1_fwd_hit),
    .fwd_l1_data_valid (fwd_l1_data_valid),
    .l1_fwd_data_grant (l1_fwd_data_grant),
    .fwd_mshr_valid    (fwd_mshr_valid),
    .fwd_mshr_id       (fwd_mshr_id),
    .mshr_fwd_accept   (mshr_fwd_accept),
    .l1_notice_valid   (l1_notice_valid),
    .l1_notice_line    (l1_notice_line)
);
