// Correlator slice refill requests

`include "az_assert.svh"

module az_corr_refill
  import az_pkg::*;
  import az_corr_pkg::*;
#(
    parameter int unsigned SLICE_INDEX = 0,
    parameter int unsigned CONTEXTS = 13,
    localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int unsigned CONTEXT_ENTRIES = context_entries(CONTEXTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [         1:0] need_i       [CONTEXT_ENTRIES],
    input logic [CONTEXTS-1:0] outstanding_i,
    input logic [   GEN_W-1:0] gen_i        [CONTEXT_ENTRIES],

    output logic                 issue_o,
    output logic [CONTEXT_W-1:0] issue_context_o,
    output logic                 issue_half_o,

    output logic        refill_req_valid_o,
    output refill_req_t refill_req_o,
    input  logic        refill_req_ready_i,

    input logic                 response_valid_i,
    input logic [CONTEXT_W-1:0] response_context_i,

    output logic                        latency_valid_o,
    output logic [REFILL_LATENCY_W-1:0] latency_o
);

  localparam int unsigned CHANNEL_BASE = SLICE_INDEX * CONTEXTS;
  localparam int unsigned WRAPS_W = 2;

  logic        [ CONTEXTS-1:0] request;
  logic                        any;
  logic        [CONTEXT_W-1:0] pick;
  logic                        load;
  logic                        valid_q;
  refill_req_t                 req_q;

  // Offer every context with a free half and no refill in flight
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      request[c] = (|need_i[c]) && !outstanding_i[c];
    end
  end

  az_corr_rr #(
      .COUNT(CONTEXTS)
  ) u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(request),
      .take_i   (load),
      .any_o    (any),
      .index_o  (pick)
  );

  assign load = !valid_q || refill_req_ready_i;
  assign issue_o = load && any;
  assign issue_context_o = pick;

  // The older half goes first when both are free
  assign issue_half_o = !need_i[pick][0];

  // Hold the request until it is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (load) begin
      valid_q <= any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_o) begin
      req_q.channel <= CHANNEL_W'(CHANNEL_BASE) + CHANNEL_W'(pick);
      req_q.gen <= gen_i[pick];
      req_q.half <= issue_half_o;
    end
  end

  assign refill_req_valid_o = valid_q;
  assign refill_req_o = req_q;

  // Time each refill from the first cycle its request is presented to its response
  //
  // A free-running cycle count stamps the request. Each context also counts the count's wraps
  // (up to two) while it waits, so a refill of 2^16 cycles or more saturates instead of aliasing.
  logic [REFILL_LATENCY_W-1:0] now_q;
  logic [REFILL_LATENCY_W-1:0] now_next;
  logic now_wraps;
  logic [REFILL_LATENCY_W-1:0] stamp_q[CONTEXT_ENTRIES];
  logic [WRAPS_W-1:0] wraps_q[CONTEXT_ENTRIES];
  logic timed_valid_q;
  logic [REFILL_LATENCY_W-1:0] timed_now_q;
  logic [REFILL_LATENCY_W-1:0] timed_stamp_q;
  logic [WRAPS_W-1:0] timed_wraps_q;
  logic [REFILL_LATENCY_W:0] elapsed;
  logic saturated;
  logic latency_valid_q;
  logic [REFILL_LATENCY_W-1:0] latency_q;

  assign now_next  = now_q + 1'b1;
  assign now_wraps = now_q == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_next;
    end
  end

  // Stamp the cycle after the issue, the first in which the request is presented
  for (genvar c = 0; c < CONTEXT_ENTRIES; c++) begin : gen_stamp
    if (c < CONTEXTS) begin : gen_context
      always_ff @(posedge clk_i) begin
        if (issue_o && pick == CONTEXT_W'(c)) begin
          stamp_q[c] <= now_next;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wraps_q[c] <= '0;
        end else if (issue_o && pick == CONTEXT_W'(c)) begin
          wraps_q[c] <= '0;
        end else if (now_wraps && wraps_q[c] != WRAPS_W'(2)) begin
          wraps_q[c] <= wraps_q[c] + 1'b1;
        end
      end
    end else begin : gen_unused
      // Tie the entries past the last context to zero
      assign stamp_q[c] = '0;
      assign wraps_q[c] = '0;
    end
  end

  // Register the response's stamp, then subtract
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timed_valid_q <= 1'b0;
      timed_now_q   <= '0;
      timed_stamp_q <= '0;
      timed_wraps_q <= '0;
    end else begin
      timed_valid_q <= response_valid_i;
      if (response_valid_i) begin
        timed_now_q   <= now_q;
        timed_stamp_q <= stamp_q[response_context_i];
        timed_wraps_q <= wraps_q[response_context_i];
      end
    end
  end

  assign elapsed = {1'b0, timed_now_q} - {1'b0, timed_stamp_q};
  assign saturated = timed_wraps_q == WRAPS_W'(2) ||
      (timed_wraps_q == WRAPS_W'(1) && !elapsed[REFILL_LATENCY_W]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_valid_q <= 1'b0;
      latency_q <= '0;
    end else begin
      latency_valid_q <= timed_valid_q;
      if (timed_valid_q) begin
        latency_q <= saturated ? '1 : elapsed[REFILL_LATENCY_W-1:0];
      end
    end
  end

  assign latency_valid_o = latency_valid_q;
  assign latency_o = latency_q;

  `AZ_ASSERT(response_context_in_range, clk_i, rst_ni,
             response_valid_i |-> 32'(response_context_i) < CONTEXTS)

  `AZ_ASSERT(latency_follows_response, clk_i, rst_ni, latency_valid_o |-> $past(response_valid_i, 2
                                                                                   ))

  `AZ_COVER(latency_saturated, clk_i, rst_ni, timed_valid_q && saturated)

  `AZ_ASSERT(request_held, clk_i, rst_ni,
             refill_req_valid_o && !refill_req_ready_i |=> refill_req_valid_o && $stable
             (refill_req_o))

endmodule
