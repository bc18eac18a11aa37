// Slice band select checker

`include "az_assert.svh"

module az_corr_band_check
  import az_pkg::*;
#(
    parameter int unsigned CONTEXTS = 13,
    parameter int unsigned NUM_BANDS = 3,
    localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [CONTEXT_W-1:0] select_context_i,
    input logic [   BAND_W-1:0] select_band_i,
    input logic                 sample_valid_i,
    input logic                 sum_write_i
);

  // Stages from the band select to the sample that enters the datapath, and to the write of the
  // sums that it adds to
  localparam int unsigned SAMPLE_LATENCY = 3;
  localparam int unsigned SUM_LATENCY = 7;

  logic [BAND_W-1:0] band_q[SUM_LATENCY];
  logic              entry_in_range;
  logic              sample_in_build;
  logic              sum_in_build;

  // Follow the band code of every select down the sample pipeline
  always_ff @(posedge clk_i) begin
    band_q[0] <= select_band_i;
    for (int unsigned s = 1; s < SUM_LATENCY; s++) begin
      band_q[s] <= band_q[s-1];
    end
  end

  // Properties, each true in every cycle out of reset
  assign entry_in_range = 32'(select_context_i) < CONTEXTS;
  assign sample_in_build = !sample_valid_i || 32'(band_q[SAMPLE_LATENCY-1]) < NUM_BANDS;
  assign sum_in_build = !sum_write_i || 32'(band_q[SUM_LATENCY-1]) < NUM_BANDS;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      band_entry_in_range : assert (entry_in_range);
      band_sample_in_build : assert (sample_in_build);
      band_sum_in_build : assert (sum_in_build);
    end
  end
`else
  `AZ_ASSERT(band_entry_in_range, clk_i, rst_ni, 32'(select_context_i) < CONTEXTS)

  `AZ_ASSERT(band_sample_in_build, clk_i, rst_ni,
             sample_valid_i |-> 32'(band_q[SAMPLE_LATENCY-1]) < NUM_BANDS)

  `AZ_ASSERT(band_sum_in_build, clk_i, rst_ni,
             sum_write_i |-> 32'(band_q[SUM_LATENCY-1]) < NUM_BANDS)
`endif

endmodule
