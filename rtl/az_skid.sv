// Two-entry skid buffer

`include "az_assert.svh"

module az_skid #(
    parameter int unsigned WIDTH = 32,
    parameter bit RESET_DATA = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic out_valid_q;
  logic out_valid_d;
  logic [WIDTH-1:0] out_data_q;
  logic [WIDTH-1:0] out_data_d;
  logic skid_valid_q;
  logic skid_valid_d;
  logic [WIDTH-1:0] skid_data_q;
  logic [WIDTH-1:0] skid_data_d;
  logic in_ready_q;
  logic accept;
  logic output_free;

  assign accept = in_valid_i && in_ready_q;
  assign output_free = !out_valid_q || out_ready_i;

  // Move words forward or park the incoming one
  always_comb begin
    out_valid_d  = out_valid_q;
    skid_valid_d = skid_valid_q;
    if (output_free) begin
      out_valid_d  = skid_valid_q || accept;
      skid_valid_d = 1'b0;
    end else if (accept) begin
      skid_valid_d = 1'b1;
    end
  end

  // Register the control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
      in_ready_q   <= !skid_valid_d;
    end
  end

  // Move the data
  always_comb begin
    out_data_d  = out_data_q;
    skid_data_d = skid_data_q;
    if (output_free) begin
      if (skid_valid_q) begin
        out_data_d = skid_data_q;
      end else if (accept) begin
        out_data_d = in_data_i;
      end
    end else if (accept) begin
      skid_data_d = in_data_i;
    end
  end

  // Register the data, with a reset only where the outputs must be known after reset
  if (RESET_DATA) begin : gen_reset_data
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_data_q  <= '0;
        skid_data_q <= '0;
      end else begin
        out_data_q  <= out_data_d;
        skid_data_q <= skid_data_d;
      end
    end
  end else begin : gen_data
    always_ff @(posedge clk_i) begin
      out_data_q  <= out_data_d;
      skid_data_q <= skid_data_d;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  `AZ_ASSERT(refuse_when_parked, clk_i, rst_ni, skid_valid_q |-> !in_ready_o)

  `AZ_ASSERT(parked_behind_output, clk_i, rst_ni, skid_valid_q |-> out_valid_q)

  `AZ_ASSERT(output_held, clk_i, rst_ni, out_valid_o && !out_ready_i |=> out_valid_o && $stable
                                         (out_data_o))

  `AZ_ASSERT(known_handshake, clk_i, rst_ni, !$isunknown({in_valid_i, out_ready_i}))

  `AZ_COVER(parked, clk_i, rst_ni, skid_valid_q)

endmodule
