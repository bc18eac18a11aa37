// Round-robin arbiter

`include "az_assert.svh"

module az_dma_arbiter #(
    parameter int unsigned WIDTH = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] request_i,
    input  logic             advance_i,
    output logic [WIDTH-1:0] grant_o
);

  logic [WIDTH-1:0] priority_q;
  logic [WIDTH-1:0] masked;
  logic [WIDTH-1:0] masked_first;
  logic [WIDTH-1:0] request_first;

  // Pick the first request at or above the pointer, else the first one
  assign masked = request_i & priority_q;
  assign masked_first = masked & (~masked + 1'b1);
  assign request_first = request_i & (~request_i + 1'b1);
  assign grant_o = (masked != '0) ? masked_first : request_first;

  // Move the pointer past the granted requester
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '1;
    end else if (advance_i && grant_o != '0) begin
      priority_q <= ~((grant_o << 1) - 1'b1);
    end
  end

  `AZ_ASSERT(grant_one_hot, clk_i, rst_ni, $onehot0(grant_o))

  `AZ_ASSERT(grant_requested, clk_i, rst_ni, (grant_o & ~request_i) == '0)

  `AZ_ASSERT(grant_when_requested, clk_i, rst_ni, (request_i != '0) |-> (grant_o != '0))

endmodule
