// Round-robin arbiter

`include "az_assert.svh"

module az_corr_rr #(
    parameter int unsigned COUNT = 4,
    localparam int INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [  COUNT-1:0] request_i,
    input  logic               take_i,
    output logic               any_o,
    output logic [INDEX_W-1:0] index_o
);

  logic [INDEX_W-1:0] last_q;
  logic [  COUNT-1:0] above_last;
  logic [  COUNT-1:0] masked;
  logic [INDEX_W-1:0] first_any;
  logic [INDEX_W-1:0] first_masked;

  // Mark requesters after the last grant
  always_comb begin
    for (int unsigned i = 0; i < COUNT; i++) begin
      above_last[i] = INDEX_W'(i) > last_q;
    end
  end

  assign masked = request_i & above_last;

  // Find the lowest requester in each set
  always_comb begin
    first_any = '0;
    first_masked = '0;
    for (int i = COUNT - 1; i >= 0; i--) begin
      if (request_i[i]) begin
        first_any = INDEX_W'(i);
      end
      if (masked[i]) begin
        first_masked = INDEX_W'(i);
      end
    end
  end

  assign any_o   = |request_i;
  assign index_o = (|masked) ? first_masked : first_any;

  // Remember the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= INDEX_W'(COUNT - 1);
    end else if (take_i && any_o) begin
      last_q <= index_o;
    end
  end

  `AZ_ASSERT(grant_is_requested, clk_i, rst_ni, any_o |-> request_i[index_o])

  `AZ_ASSERT(pointer_in_range, clk_i, rst_ni, 32'(last_q) < COUNT)

endmodule
