// One-deep slots for the block's own events

`include "az_assert.svh"

module az_dma_event_slots
  import az_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic   [NUM_SLOTS-1:0] raise_i,
    input event_t [NUM_SLOTS-1:0] raise_event_i,

    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output event_t                 out_o,
    output logic   [NUM_SLOTS-1:0] lost_o
);

  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);

  logic   [NUM_SLOTS-1:0] pending_q;
  event_t [NUM_SLOTS-1:0] slot_q;
  event_t [2**SLOT_W-1:0] read_slots;
  logic   [NUM_SLOTS-1:0] store;
  logic   [NUM_SLOTS-1:0] taken;
  logic   [   SLOT_W-1:0] first_pending;
  logic   [   SLOT_W-1:0] selected;
  logic   [   SLOT_W-1:0] locked_index_q;
  logic                   locked_q;

  // Find the lowest pending slot
  always_comb begin
    first_pending = '0;
    for (int k = NUM_SLOTS - 1; k >= 0; k--) begin
      if (pending_q[k]) begin
        first_pending = SLOT_W'(k);
      end
    end
  end

  // Keep offering one slot until it is taken
  assign selected = locked_q ? locked_index_q : first_pending;
  assign out_valid_o = pending_q != '0;
  assign out_o = read_slots[selected];

  // Read zero past the last slot rather than an undefined event
  for (genvar k = 0; k < 2 ** SLOT_W; k++) begin : gen_read_slot
    if (k < NUM_SLOTS) begin : gen_stored
      assign read_slots[k] = slot_q[k];
    end else begin : gen_past_end
      assign read_slots[k] = '0;
    end
  end

  for (genvar k = 0; k < NUM_SLOTS; k++) begin : gen_slot
    assign taken[k]  = out_valid_o && out_ready_i && selected == SLOT_W'(k);
    assign store[k]  = raise_i[k] && (!pending_q[k] || taken[k]);
    assign lost_o[k] = raise_i[k] && !store[k];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      locked_q <= 1'b0;
      locked_index_q <= '0;
    end else begin
      locked_q <= out_valid_o && !out_ready_i;
      locked_index_q <= selected;
      pending_q <= (pending_q & ~taken) | store;
    end
  end

  // Store the raised events
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (store[k]) begin
        slot_q[k] <= raise_event_i[k];
      end
    end
  end

  `AZ_ASSERT(output_held, clk_i, rst_ni, out_valid_o && !out_ready_i |=> out_valid_o && $stable
                                         (out_o))

  `AZ_ASSERT(offer_pending, clk_i, rst_ni, out_valid_o |-> pending_q[selected])

  `AZ_COVER(slot_lost, clk_i, rst_ni, lost_o != '0)

endmodule
