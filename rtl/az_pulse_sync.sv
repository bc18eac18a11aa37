// Toggle pulse synchronizer

`include "az_assert.svh"

module az_pulse_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  logic pulse_i,
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic pulse_o
);

  logic toggle_q;
  logic toggle_sync;
  logic toggle_seen_q;

  // Flip the toggle on every source pulse
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      toggle_q <= 1'b0;
    end else if (pulse_i) begin
      toggle_q <= ~toggle_q;
    end
  end

  // Carry the toggle into the destination clock
  az_sync #(
      .STAGES(STAGES)
  ) u_toggle_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (toggle_q),
      .q_o   (toggle_sync)
  );

  // Detect each change as one pulse
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      toggle_seen_q <= 1'b0;
    end else begin
      toggle_seen_q <= toggle_sync;
    end
  end

  assign pulse_o = toggle_sync ^ toggle_seen_q;

  // Two pulses in a row mean the source pulses came closer than the crossing resolves
  `AZ_ASSERT(pulses_spaced, dst_clk_i, dst_rst_ni, pulse_o |=> !pulse_o)

endmodule
