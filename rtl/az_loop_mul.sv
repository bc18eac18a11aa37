// Two-stage signed multiplier

`include "az_assert.svh"

module az_loop_mul #(
    parameter  int unsigned A_W   = 24,
    parameter  int unsigned B_W   = 16,
    parameter  int unsigned LOW_W = 8,
    localparam int unsigned P_W   = A_W + B_W
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic signed [A_W-1:0] a_i,
    input  logic signed [B_W-1:0] b_i,
    output logic signed [P_W-1:0] p_o
);

  localparam int unsigned HIGH_W = B_W - LOW_W;

  logic signed [   A_W+LOW_W:0] low_q;
  logic signed [A_W+HIGH_W-1:0] high_q;
  logic signed [       P_W-1:0] product_q;

  // Split the multiplier into an unsigned low part and a signed high part
  always_ff @(posedge clk_i) begin
    low_q  <= a_i * $signed({1'b0, b_i[LOW_W-1:0]});
    high_q <= a_i * $signed(b_i[B_W-1:LOW_W]);
  end

  // Add the partial products
  always_ff @(posedge clk_i) begin
    product_q <= (P_W'(high_q) <<< LOW_W) + P_W'(low_q);
  end

  assign p_o = product_q;

  `AZ_ASSERT(product_exact, clk_i, rst_ni, !$isunknown({$past(a_i, 2), $past(b_i, 2)})
                                           |-> p_o == P_W'($past(a_i, 2)) * P_W'($past(b_i, 2)))

endmodule
