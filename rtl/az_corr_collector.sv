// Dump collector and fork

`include "az_assert.svh"

module az_corr_collector
  import az_pkg::*;
#(
    parameter int unsigned COUNT = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  [COUNT-1:0] in_valid_i,
    output logic  [COUNT-1:0] in_ready_o,
    input  dump_t [COUNT-1:0] in_dump_i,

    output logic  loop_valid_o,
    input  logic  loop_ready_i,
    output logic  bsync_valid_o,
    input  logic  bsync_ready_i,
    output logic  ring_valid_o,
    input  logic  ring_ready_i,
    output dump_t dump_o
);

  localparam int INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1;
  localparam int unsigned BRANCHES = 3;

  logic  [BRANCHES-1:0] pending_q;
  logic  [BRANCHES-1:0] ready;
  dump_t                dump_q;
  logic                 load;
  logic                 any;
  logic  [ INDEX_W-1:0] pick;

  // Take the next dump once every branch has its copy
  assign ready = {ring_ready_i, bsync_ready_i, loop_ready_i};
  assign load  = (pending_q & ~ready) == '0;

  az_corr_rr #(
      .COUNT(COUNT)
  ) u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(in_valid_i),
      .take_i   (load),
      .any_o    (any),
      .index_o  (pick)
  );

  always_comb begin
    in_ready_o = '0;
    if (load && any) begin
      in_ready_o[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (load) begin
      pending_q <= any ? '1 : '0;
    end else begin
      pending_q <= pending_q & ~ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && any) begin
      dump_q <= in_dump_i[pick];
    end
  end

  // Offer the dump to each branch until it takes it
  assign loop_valid_o  = pending_q[0];
  assign bsync_valid_o = pending_q[1];
  assign ring_valid_o  = pending_q[2];
  assign dump_o        = dump_q;

  `AZ_ASSERT(dump_held, clk_i, rst_ni, (|pending_q) && !load |=> $stable(dump_o))

  `AZ_ASSERT(loop_valid_held, clk_i, rst_ni, loop_valid_o && !loop_ready_i |=> loop_valid_o)

  `AZ_ASSERT(bsync_valid_held, clk_i, rst_ni, bsync_valid_o && !bsync_ready_i |=> bsync_valid_o)

  `AZ_ASSERT(ring_valid_held, clk_i, rst_ni, ring_valid_o && !ring_ready_i |=> ring_valid_o)

  `AZ_COVER(ring_backpressure, clk_i, rst_ni, ring_valid_o && !ring_ready_i && !loop_valid_o)

endmodule
