// Single-bit synchronizer

`include "az_assert.svh"

module az_sync #(
    parameter int unsigned STAGES = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  logic [STAGES-1:0] stage_q;

  // Shift the input through the flop chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = stage_q[STAGES-1];

  // Check parameters
  if (STAGES < 2) begin : gen_stages_check
    $error("az_sync needs at least two stages");
  end

  `AZ_ASSERT(known_output, clk_i, rst_ni, !$isunknown(q_o))

endmodule
