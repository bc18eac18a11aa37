// Correlator refill port checker

`include "az_assert.svh"

module az_corr_refill_port_check
  import az_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned CONTEXTS = 13,
    localparam int unsigned NUM_CHANNELS = NUM_SLICES * CONTEXTS,
    localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        [NUM_SLICES-1:0] slice_valid_i,
    input logic        [NUM_SLICES-1:0] slice_ready_i,
    input refill_req_t [NUM_SLICES-1:0] slice_request_i,

    input logic        request_valid_i,
    input logic        request_ready_i,
    input refill_req_t request_i,

    input logic        response_valid_i,
    input refill_rsp_t response_i,

    input logic [NUM_SLICES-1:0] routed_valid_i,
    input logic [ CONTEXT_W-1:0] routed_context_i
);

  logic        [NUM_CHANNELS-1:0] in_merge_q;
  logic        [NUM_CHANNELS-1:0] at_memory_q;
  logic        [NUM_CHANNELS-1:0] routing_q;
  refill_req_t                    request_q     [NUM_CHANNELS];
  logic        [NUM_CHANNELS-1:0] entering;
  logic        [NUM_CHANNELS-1:0] leaving;
  logic        [NUM_CHANNELS-1:0] answered;
  logic        [NUM_CHANNELS-1:0] routed;
  logic                           merge_free;
  logic                           port_expected;
  logic                           route_exact;

  // Name the channel of each transfer
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
      entering[ch] = 1'b0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (slice_valid_i[s] && slice_ready_i[s] && 32'(slice_request_i[s].channel) == ch) begin
          entering[ch] = 1'b1;
        end
      end
      leaving[ch]  = request_valid_i && request_ready_i && 32'(request_i.channel) == ch;
      answered[ch] = response_valid_i && 32'(response_i.channel) == ch;
      routed[ch]   = routed_valid_i[ch/CONTEXTS] && 32'(routed_context_i) == ch % CONTEXTS;
    end
  end

  // Follow each request through the merge, the memory side and the response route
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_merge_q  <= '0;
      at_memory_q <= '0;
      routing_q   <= '0;
    end else begin
      in_merge_q  <= (in_merge_q & ~leaving) | entering;
      at_memory_q <= (at_memory_q & ~answered) | leaving;
      routing_q   <= answered;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (slice_valid_i[s] && slice_ready_i[s]) begin
        request_q[slice_request_i[s].channel] <= slice_request_i[s];
      end
    end
  end

  // Properties, each true in every cycle out of reset
  assign merge_free = ((in_merge_q | at_memory_q | routing_q) & entering) == '0;
  assign port_expected = !(request_valid_i && request_ready_i) ||
      (32'(request_i.channel) < NUM_CHANNELS && in_merge_q[request_i.channel] &&
       request_i == request_q[request_i.channel]);
  assign route_exact = routed == routing_q;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      refill_merge_free : assert (merge_free);
      refill_port_expected : assert (port_expected);
      refill_route_exact : assert (route_exact);
    end
  end
`else
  `AZ_ASSERT(refill_merge_free, clk_i, rst_ni,
             ((in_merge_q | at_memory_q | routing_q) & entering) == '0)

  `AZ_ASSERT(
      refill_port_expected, clk_i, rst_ni,
      request_valid_i && request_ready_i |-> 32'(request_i.channel) < NUM_CHANNELS && in_merge_q[request_i.channel] && request_i == request_q[request_i.channel])

  `AZ_ASSERT(refill_route_exact, clk_i, rst_ni, routed == routing_q)
`endif

endmodule
