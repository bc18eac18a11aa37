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
    input  logic        refill_req_ready_i
);

  localparam int unsigned CHANNEL_BASE = SLICE_INDEX * CONTEXTS;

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

  `AZ_ASSERT(request_held, clk_i, rst_ni,
             refill_req_valid_o && !refill_req_ready_i |=> refill_req_valid_o && $stable
             (refill_req_o))

endmodule
