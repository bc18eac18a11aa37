// Correlator refill port checker

`include "az_assert.svh"

`ifndef AZ_REFILL_LAYERED
`define AZ_REFILL_PORT_CHECK assert
`endif

module az_corr_refill_port_check
  import az_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned CONTEXTS = 13,
    parameter int unsigned REQUEST_WAIT = 4,
    parameter int unsigned RESPONSE_LATENCY = 8,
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

  localparam int unsigned HOLD = REQUEST_WAIT + 1;
  localparam int unsigned HOLD_LIMIT = (NUM_SLICES - 1) * HOLD + REQUEST_WAIT;
  localparam int unsigned BEYOND_LIMIT = HOLD + RESPONSE_LATENCY + 1;
  localparam int HOLD_W = $clog2(HOLD_LIMIT + 2);
  localparam int BEYOND_W = $clog2(BEYOND_LIMIT + 2);
  localparam int WAIT_W = $clog2(REQUEST_WAIT + 2);
  localparam int LATENCY_W = $clog2(RESPONSE_LATENCY + 2);
  localparam int PASSED_W = $clog2(NUM_SLICES + 1);

  logic        [NUM_CHANNELS-1:0] in_merge_q;
  logic        [NUM_CHANNELS-1:0] at_memory_q;
  logic        [NUM_CHANNELS-1:0] routing_q;
  refill_req_t                    request_q     [NUM_CHANNELS];
  logic        [  HOLD_W-1:0]     hold_q        [NUM_SLICES];
  logic        [PASSED_W-1:0]     passed_q      [NUM_SLICES];
  logic        [BEYOND_W-1:0]     beyond_q      [NUM_CHANNELS];
  logic        [LATENCY_W-1:0]    latency_q     [NUM_CHANNELS];
  logic        [  WAIT_W-1:0]     wait_q;
  logic        [NUM_CHANNELS-1:0] entering;
  logic        [NUM_CHANNELS-1:0] leaving;
  logic        [NUM_CHANNELS-1:0] answered;
  logic        [NUM_CHANNELS-1:0] routed;
  logic        [  NUM_SLICES-1:0] passing;
  logic                           merge_free;
  logic                           port_expected;
  logic                           route_exact;
  logic                           answer_expected;
  logic                           port_wait;
  logic                           port_single;
  logic        [NUM_CHANNELS-1:0] presented;
  logic        [  NUM_SLICES-1:0] hold_bound;
  logic        [NUM_CHANNELS-1:0] beyond_bound;

  // Show the waits and the times after the slice for the link to the slice checkers
  logic [  NUM_SLICES*32-1:0] holds;
  logic [NUM_CHANNELS*32-1:0] beyond_ages;
  logic [   NUM_CHANNELS-1:0] after_slice;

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
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      passing[s] = 1'b0;
      for (int unsigned other = 0; other < NUM_SLICES; other++) begin
        if (other != s && slice_valid_i[other] && slice_ready_i[other]) begin
          passing[s] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      holds[s*32+:32] = 32'(hold_q[s]);
    end
    for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
      beyond_ages[ch*32+:32] = 32'(beyond_q[ch]);
    end
  end

  assign after_slice = in_merge_q | at_memory_q | routing_q;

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

  // Time each slice's waiting request, the merge's request and each request after its slice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        hold_q[s] <= '0;
        passed_q[s] <= '0;
      end
      for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
        beyond_q[ch] <= '0;
        latency_q[ch] <= '0;
      end
    end else begin
      if (!request_valid_i || request_ready_i) begin
        wait_q <= '0;
      end else if (wait_q < WAIT_W'(REQUEST_WAIT + 1)) begin
        wait_q <= wait_q + 1'b1;
      end

      // Count the other slices' requests that the merge takes ahead of a waiting one
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (!slice_valid_i[s] || slice_ready_i[s]) begin
          hold_q[s]   <= '0;
          passed_q[s] <= '0;
        end else begin
          if (hold_q[s] < HOLD_W'(HOLD_LIMIT + 1)) begin
            hold_q[s] <= hold_q[s] + 1'b1;
          end
          if (passing[s] && passed_q[s] < PASSED_W'(NUM_SLICES)) begin
            passed_q[s] <= passed_q[s] + 1'b1;
          end
        end
      end

      for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (entering[ch] || !(in_merge_q[ch] || at_memory_q[ch] || routing_q[ch])) begin
          beyond_q[ch] <= '0;
        end else if (beyond_q[ch] < BEYOND_W'(BEYOND_LIMIT + 1)) begin
          beyond_q[ch] <= beyond_q[ch] + 1'b1;
        end

        if (leaving[ch] || !at_memory_q[ch]) begin
          latency_q[ch] <= '0;
        end else if (latency_q[ch] < LATENCY_W'(RESPONSE_LATENCY + 1)) begin
          latency_q[ch] <= latency_q[ch] + 1'b1;
        end
      end
    end
  end

  // Properties, each true in every cycle out of reset
  assign merge_free = ((in_merge_q | at_memory_q | routing_q) & entering) == '0;
  assign port_expected = !(request_valid_i && request_ready_i) ||
      (32'(request_i.channel) < NUM_CHANNELS && in_merge_q[request_i.channel] &&
       request_i == request_q[request_i.channel]);
  assign route_exact = routed == routing_q;
  assign answer_expected = !response_valid_i || (32'(response_i.channel) < NUM_CHANNELS &&
      at_memory_q[response_i.channel] && response_i.gen == request_q[response_i.channel].gen &&
      response_i.half == request_q[response_i.channel].half);
  assign port_wait = wait_q <= WAIT_W'(REQUEST_WAIT);
  assign port_single = (in_merge_q & at_memory_q) == '0 && (in_merge_q & routing_q) == '0 &&
      (at_memory_q & routing_q) == '0;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
      presented[ch] = in_merge_q[ch] == (request_valid_i && 32'(request_i.channel) == ch);
    end
  end

  // Bound a slice's wait by the merge's current request and those that it lets pass
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (!slice_valid_i[s]) begin
        hold_bound[s] = 1'b1;
      end else if (!request_valid_i) begin
        hold_bound[s] = hold_q[s] == '0 && passed_q[s] == '0;
      end else begin
        hold_bound[s] = 32'(passed_q[s]) < NUM_SLICES &&
            32'(hold_q[s]) <= HOLD * 32'(passed_q[s]) + 32'(wait_q);
      end
    end
  end

  // Bound each request's time after its slice by its place
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (in_merge_q[ch]) begin
        beyond_bound[ch] = beyond_q[ch] <= BEYOND_W'(wait_q);
      end else if (at_memory_q[ch]) begin
        beyond_bound[ch] = latency_q[ch] <= LATENCY_W'(RESPONSE_LATENCY) &&
            32'(beyond_q[ch]) <= HOLD + 32'(latency_q[ch]);
      end else if (routing_q[ch]) begin
        beyond_bound[ch] = beyond_q[ch] <= BEYOND_W'(BEYOND_LIMIT);
      end else begin
        beyond_bound[ch] = 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
`ifdef AZ_REFILL_PORT_CHECK
      refill_merge_free : `AZ_REFILL_PORT_CHECK (merge_free);
      refill_port_expected : `AZ_REFILL_PORT_CHECK (port_expected);
      refill_route_exact : `AZ_REFILL_PORT_CHECK (route_exact);
      refill_answer_expected : `AZ_REFILL_PORT_CHECK (answer_expected);
      refill_port_wait : `AZ_REFILL_PORT_CHECK (port_wait);
      refill_port_single : `AZ_REFILL_PORT_CHECK (port_single);
      refill_port_presented : `AZ_REFILL_PORT_CHECK (&presented);
      refill_port_hold : `AZ_REFILL_PORT_CHECK (&hold_bound);
      refill_port_beyond : `AZ_REFILL_PORT_CHECK (&beyond_bound);
`endif
    end
  end
`else
  `AZ_ASSERT(refill_merge_free, clk_i, rst_ni,
             ((in_merge_q | at_memory_q | routing_q) & entering) == '0)

  `AZ_ASSERT(
      refill_port_expected, clk_i, rst_ni,
      request_valid_i && request_ready_i |-> 32'(request_i.channel) < NUM_CHANNELS && in_merge_q[request_i.channel] && request_i == request_q[request_i.channel])

  `AZ_ASSERT(refill_route_exact, clk_i, rst_ni, routed == routing_q)

  `AZ_ASSERT(refill_answer_expected, clk_i, rst_ni, answer_expected)

  `AZ_ASSERT(refill_port_wait, clk_i, rst_ni, wait_q <= WAIT_W'(REQUEST_WAIT))

  `AZ_ASSERT(refill_port_single, clk_i, rst_ni, port_single)

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : gen_presented
    `AZ_ASSERT(refill_port_presented, clk_i, rst_ni, presented[ch])
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice
    `AZ_ASSERT(refill_port_hold, clk_i, rst_ni, hold_bound[s])
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : gen_channel
    `AZ_ASSERT(refill_port_beyond, clk_i, rst_ni, beyond_bound[ch])
  end
`endif

endmodule
