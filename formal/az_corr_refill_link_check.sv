// Refill checker link

`include "az_assert.svh"

`ifndef AZ_REFILL_LAYERED
`ifndef AZ_REFILL_TIMING_CHECK
`define AZ_REFILL_TIMING_CHECK assert
`endif
`endif

module az_corr_refill_link_check #(
    parameter int unsigned NUM_SLICES = 2,
    parameter int unsigned CONTEXTS = 2,
    parameter int unsigned ISSUE_BOUND = 10,
    parameter int unsigned BEYOND_BOUND = 14,
    localparam int unsigned NUM_CHANNELS = NUM_SLICES * CONTEXTS
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [  NUM_SLICES*32-1:0] slice_hold_i,
    input logic [   NUM_CHANNELS-1:0] slice_after_i,
    input logic [NUM_CHANNELS*32-1:0] slice_age_i,
    input logic [  NUM_SLICES*32-1:0] port_hold_i,
    input logic [   NUM_CHANNELS-1:0] port_after_i,
    input logic [NUM_CHANNELS*32-1:0] port_age_i
);

  logic [  NUM_SLICES-1:0] hold_link;
  logic [NUM_CHANNELS-1:0] beyond_link;

  // Compare each pair of counts up to the smaller of their limits
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      logic [31:0] slice_hold;
      logic [31:0] port_hold;
      slice_hold = slice_hold_i[s*32+:32];
      port_hold = port_hold_i[s*32+:32];
      hold_link[s] = slice_hold == port_hold ||
          (slice_hold >= ISSUE_BOUND && port_hold >= ISSUE_BOUND);
    end
    for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
      logic [31:0] slice_age;
      logic [31:0] port_age;
      slice_age = slice_age_i[ch*32+:32];
      port_age = port_age_i[ch*32+:32];
      beyond_link[ch] = slice_after_i[ch] == port_after_i[ch] && (!slice_after_i[ch] ||
          slice_age == port_age || (slice_age > BEYOND_BOUND && port_age > BEYOND_BOUND));
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
`ifdef AZ_REFILL_TIMING_CHECK
      refill_hold_link : `AZ_REFILL_TIMING_CHECK (&hold_link);
      refill_beyond_link : `AZ_REFILL_TIMING_CHECK (&beyond_link);
`endif
    end
  end
`else
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice
    `AZ_ASSERT(refill_hold_link, clk_i, rst_ni, hold_link[s])
  end

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : gen_channel
    `AZ_ASSERT(refill_beyond_link, clk_i, rst_ni, beyond_link[ch])
  end
`endif

endmodule
