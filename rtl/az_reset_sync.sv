// Reset synchronizer

`include "az_assert.svh"

module az_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [STAGES-2:0] stage_q;
  logic rst_q;

  // Assert at once and release after STAGES clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      rst_q   <= 1'b0;
    end else begin
      stage_q <= (STAGES - 1)'({stage_q, 1'b1});
      rst_q   <= stage_q[STAGES-2];
    end
  end

  assign rst_no = rst_q;

  // Check parameters
  if (STAGES < 2) begin : gen_stages_check
    $error("az_reset_sync needs at least two stages");
  end

  `AZ_ASSERT(known_output, clk_i, rst_ni, !$isunknown(rst_no))

endmodule
