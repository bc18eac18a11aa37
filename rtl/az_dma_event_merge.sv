// Event sources into the events ring

`include "az_assert.svh"

module az_dma_event_merge
  import az_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = NUM_EVENT_SOURCES,
    parameter logic [NUM_SOURCES-1:0] CAN_WAIT = '1,
    parameter int unsigned NUM_EXTRA_LOST = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic   [NUM_SOURCES-1:0] ev_valid_i,
    input  event_t [NUM_SOURCES-1:0] ev_i,
    output logic   [NUM_SOURCES-1:0] ev_ready_o,

    input logic [NUM_EXTRA_LOST-1:0] extra_lost_i,

    output logic   out_valid_o,
    input  logic   out_ready_i,
    output event_t out_o,

    output logic lost_o
);

  localparam int unsigned LOST_W = 32;

  logic   [   NUM_SOURCES-1:0] buffer_valid;
  event_t [   NUM_SOURCES-1:0] buffer_data;
  logic   [   NUM_SOURCES-1:0] grant;
  logic                        merged_ready;
  logic                        merged_valid;
  event_t                      merged;
  logic   [   NUM_SOURCES-1:0] lost_source;
  logic   [        LOST_W-1:0] lost_now;
  logic   [   NUM_SOURCES-1:0] lost_source_q;
  logic   [NUM_EXTRA_LOST-1:0] extra_lost_q;
  logic   [        LOST_W-1:0] lost_pending_q;
  logic   [          LOST_W:0] lost_sum;

  // Buffer each source
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : gen_source
    az_skid #(
        .WIDTH($bits(event_t))
    ) u_buffer (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (ev_valid_i[s]),
        .in_ready_o (ev_ready_o[s]),
        .in_data_i  (ev_i[s]),
        .out_valid_o(buffer_valid[s]),
        .out_ready_i(grant[s] && merged_ready),
        .out_data_o (buffer_data[s])
    );

    assign lost_source[s] = !CAN_WAIT[s] && ev_valid_i[s] && !ev_ready_o[s];

    if (CAN_WAIT[s]) begin : gen_wait
      `AZ_ASSERT(source_held, clk_i, rst_ni,
                 ev_valid_i[s] && !ev_ready_o[s] |=> ev_valid_i[s] && $stable(ev_i[s]))
    end
  end

  // Pick one source per cycle
  az_dma_arbiter #(
      .WIDTH(NUM_SOURCES)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(buffer_valid),
      .advance_i(merged_ready),
      .grant_o  (grant)
  );

  always_comb begin
    merged = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (grant[s]) begin
        merged = buffer_data[s];
      end
    end
  end

  assign merged_valid = buffer_valid != '0;

  az_skid #(
      .WIDTH($bits(event_t))
  ) u_output (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (merged_valid),
      .in_ready_o (merged_ready),
      .in_data_i  (merged),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o)
  );

  // Count lost events and pulse once for each
  always_comb begin
    lost_now = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      lost_now = lost_now + LOST_W'(lost_source_q[s]);
    end
    for (int e = 0; e < NUM_EXTRA_LOST; e++) begin
      lost_now = lost_now + LOST_W'(extra_lost_q[e]);
    end
  end

  assign lost_sum = {1'b0, lost_pending_q} - (LOST_W + 1)'(lost_pending_q != '0) + {1'b0, lost_now};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_source_q <= '0;
      extra_lost_q  <= '0;
    end else begin
      lost_source_q <= lost_source;
      extra_lost_q  <= extra_lost_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_pending_q <= '0;
    end else if (lost_sum[LOST_W]) begin
      lost_pending_q <= '1;
    end else begin
      lost_pending_q <= lost_sum[LOST_W-1:0];
    end
  end

  assign lost_o = lost_pending_q != '0;

  `AZ_ASSERT(output_held, clk_i, rst_ni, out_valid_o && !out_ready_i |=> out_valid_o && $stable
                                         (out_o))

  `AZ_COVER(source_lost, clk_i, rst_ni, lost_source != '0)

  `AZ_COVER(sources_meet, clk_i, rst_ni, !$onehot0(buffer_valid))

endmodule
