// Slice window refill checker

`include "az_assert.svh"

module az_corr_refill_check
  import az_pkg::*;
#(
    parameter int unsigned SLICE_INDEX = 0,
    parameter int unsigned CONTEXTS = 13,
    parameter int unsigned REFILL_BOUND = 64,
    localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [   GEN_W-1:0] gen_i        [CONTEXTS],
    input logic [         1:0] need_i       [CONTEXTS],
    input logic [         1:0] loaded_i     [CONTEXTS],
    input logic [CONTEXTS-1:0] outstanding_i,

    input logic                 issue_i,
    input logic [CONTEXT_W-1:0] issue_context_i,
    input logic                 issue_half_i,

    input logic        request_valid_i,
    input logic        request_ready_i,
    input refill_req_t request_i,

    input logic                 response_valid_i,
    input logic [CONTEXT_W-1:0] response_context_i,

    input logic                 tap_read_i,
    input logic [CONTEXT_W-1:0] tap_context_i,
    input logic                 leading_half_i,
    input logic                 trailing_half_i
);

  localparam int unsigned CHANNEL_BASE = SLICE_INDEX * CONTEXTS;
  localparam int AGE_W = $clog2(REFILL_BOUND + 1);

  logic [ CONTEXTS-1:0] at_slice_q;
  logic [ CONTEXTS-1:0] beyond_q;
  logic [ CONTEXTS-1:0] half_q;
  logic [    GEN_W-1:0] gen_q             [CONTEXTS];
  logic [ CONTEXTS-1:0] cleared_q;
  logic [    AGE_W-1:0] age_q             [CONTEXTS];
  logic [ CONTEXTS-1:0] issuing;
  logic [ CONTEXTS-1:0] handing;
  logic [ CONTEXTS-1:0] answering;
  logic [CONTEXT_W-1:0] request_context;
  logic                 handshake;
  logic                 one_outstanding;
  logic                 tracked;
  logic                 response_clears;
  logic                 response_expected;
  logic                 request_expected;
  logic                 freed_half;
  logic                 within_bound;
  logic                 taps_loaded;

  assign handshake = request_valid_i && request_ready_i;
  assign request_context = CONTEXT_W'(request_i.channel - CHANNEL_W'(CHANNEL_BASE));

  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      issuing[c]   = issue_i && issue_context_i == CONTEXT_W'(c);
      handing[c]   = handshake && request_context == CONTEXT_W'(c);
      answering[c] = response_valid_i && response_context_i == CONTEXT_W'(c);
    end
  end

  // Follow each request from its issue to its response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_slice_q <= '0;
      beyond_q   <= '0;
      cleared_q  <= '0;
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        age_q[c] <= '0;
      end
    end else begin
      at_slice_q <= (at_slice_q & ~handing) | issuing;
      beyond_q   <= (beyond_q & ~answering) | handing;
      cleared_q  <= answering;
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        if (need_i[c] == '0 && !outstanding_i[c]) begin
          age_q[c] <= '0;
        end else if (age_q[c] != AGE_W'(REFILL_BOUND)) begin
          age_q[c] <= age_q[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      if (issuing[c]) begin
        half_q[c] <= issue_half_i;
        gen_q[c]  <= gen_i[c];
      end
    end
  end

  // Properties, each true in every cycle out of reset
  always_comb begin
    one_outstanding = 1'b1;
    tracked = 1'b1;
    response_clears = 1'b1;
    within_bound = 1'b1;
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      if (issuing[c] && (at_slice_q[c] || beyond_q[c])) begin
        one_outstanding = 1'b0;
      end
      if (outstanding_i[c] != (at_slice_q[c] || beyond_q[c]) || (at_slice_q[c] && beyond_q[c])) begin
        tracked = 1'b0;
      end
      if (cleared_q[c] && outstanding_i[c]) begin
        response_clears = 1'b0;
      end
      if (age_q[c] == AGE_W'(REFILL_BOUND)) begin
        within_bound = 1'b0;
      end
    end
  end

  assign response_expected = !response_valid_i || beyond_q[response_context_i];
  assign request_expected = !handshake || (32'(request_context) < CONTEXTS &&
      at_slice_q[request_context] && request_i.half == half_q[request_context] &&
      request_i.gen == gen_q[request_context]);
  assign freed_half = !issue_i || (need_i[issue_context_i][issue_half_i] &&
      !loaded_i[issue_context_i][issue_half_i]);
  assign taps_loaded = !tap_read_i ||
      (loaded_i[tap_context_i][leading_half_i] && loaded_i[tap_context_i][trailing_half_i]);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      refill_one_outstanding : assert (one_outstanding);
      refill_tracked : assert (tracked);
      refill_response_clears : assert (response_clears);
      refill_response_expected : assert (response_expected);
      refill_request_expected : assert (request_expected);
      refill_freed_half : assert (freed_half);
      refill_within_bound : assert (within_bound);
`ifndef NO_TAPS
      refill_taps_loaded : assert (taps_loaded);
`endif
    end
  end
`else
  for (genvar c = 0; c < CONTEXTS; c++) begin : gen_context
    `AZ_ASSERT(refill_one_outstanding, clk_i, rst_ni, issuing[c] |-> !at_slice_q[c] && !beyond_q[c])

    `AZ_ASSERT(
        refill_tracked, clk_i, rst_ni,
        outstanding_i[c] == (at_slice_q[c] || beyond_q[c]) && !(at_slice_q[c] && beyond_q[c]))

    `AZ_ASSERT(refill_response_clears, clk_i, rst_ni, answering[c] |=> !outstanding_i[c])

    `AZ_ASSERT(refill_within_bound, clk_i, rst_ni, age_q[c] != AGE_W'(REFILL_BOUND))
  end

  `AZ_ASSERT(refill_response_expected, clk_i, rst_ni,
             response_valid_i |-> beyond_q[response_context_i])

  `AZ_ASSERT(
      refill_request_expected, clk_i, rst_ni,
      handshake |-> 32'(request_context) < CONTEXTS && at_slice_q[request_context] && request_i.half == half_q[request_context] && request_i.gen == gen_q[request_context])

  `AZ_ASSERT(
      refill_freed_half, clk_i, rst_ni,
      issue_i |-> need_i[issue_context_i][issue_half_i] && !loaded_i[issue_context_i][issue_half_i])

  `AZ_ASSERT(
      refill_taps_loaded, clk_i, rst_ni,
      tap_read_i |-> loaded_i[tap_context_i][leading_half_i] && loaded_i[tap_context_i][trailing_half_i])
`endif

endmodule
