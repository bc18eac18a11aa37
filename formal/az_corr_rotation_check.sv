// Slice rotation checker

`include "az_assert.svh"

module az_corr_rotation_check #(
    parameter int unsigned CONTEXTS = 13,
    localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 slot_start_i,
    input logic                 read_i,
    input logic [CONTEXT_W-1:0] read_context_i,
    input logic                 keep_i,
    input logic [CONTEXT_W-1:0] keep_context_i,
    input logic                 write_back_valid_i,
    input logic [CONTEXT_W-1:0] write_back_context_i,
    input logic                 state_write_i,
    input logic [CONTEXT_W-1:0] state_write_context_i
);

  // Cycles from the state read to the stage that keeps or drops it, and to the write-back stage
  localparam int unsigned KEEP_LATENCY = 2;
  localparam int unsigned WRITE_LATENCY = 5;
  localparam int AGE_W = $clog2(WRITE_LATENCY + 1);

  logic [CONTEXTS-1:0] read_mask_q;
  logic                slot_seen_q;
  logic                slot_start_q;
  logic [   AGE_W-1:0] age_q          [CONTEXTS];
  logic [CONTEXTS-1:0] reading;
  logic [CONTEXTS-1:0] keeping;
  logic [CONTEXTS-1:0] read_before;
  logic [CONTEXTS-1:0] all_read;
  logic [CONTEXTS-1:0] in_flight;
  logic [CONTEXTS-1:0] at_write_back;
  logic                first_read;
  logic                in_order;
  logic                once;
  logic                none_missed;
  logic                no_overlap;
  logic                keep_matches;
  logic                write_matches;
  logic                write_in_place;

  assign all_read = '1;

  // Mark the contexts read since the slot began
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_mask_q  <= '0;
      slot_seen_q  <= 1'b0;
      slot_start_q <= 1'b0;
    end else begin
      slot_start_q <= slot_start_i;
      if (slot_start_i) begin
        read_mask_q <= '0;
        slot_seen_q <= 1'b1;
      end else if (read_i) begin
        read_mask_q <= read_mask_q | reading;
      end
    end
  end

  // Age every read-modify-write until its write-back stage, or until an idle context drops it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        age_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        if (reading[c]) begin
          age_q[c] <= AGE_W'(1);
        end else if (age_q[c] == AGE_W'(KEEP_LATENCY) && !keeping[c]) begin
          age_q[c] <= '0;
        end else if (age_q[c] == AGE_W'(WRITE_LATENCY)) begin
          age_q[c] <= '0;
        end else if (age_q[c] != '0) begin
          age_q[c] <= age_q[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      reading[c] = read_i && read_context_i == CONTEXT_W'(c);
      keeping[c] = keep_i && keep_context_i == CONTEXT_W'(c);
      read_before[c] = c < 32'(read_context_i);
      in_flight[c] = age_q[c] != '0;
      at_write_back[c] = age_q[c] == AGE_W'(WRITE_LATENCY);
    end
  end

  // Properties, each true in every cycle out of reset
  assign first_read = !slot_start_q || (read_i && read_context_i == '0);
  assign in_order = !read_i || (32'(read_context_i) < CONTEXTS && read_mask_q == read_before);
  assign once = !read_i || (reading & read_mask_q) == '0;
  assign none_missed = !slot_start_i || !slot_seen_q || read_mask_q == all_read;
  assign no_overlap = (reading & in_flight) == '0;
  assign keep_matches = !keep_i || age_q[keep_context_i] == AGE_W'(KEEP_LATENCY);
  assign write_matches = write_back_valid_i == (at_write_back != '0) &&
      (!write_back_valid_i || at_write_back[write_back_context_i]);
  assign write_in_place = !state_write_i || at_write_back[state_write_context_i];

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      rotation_first_read : assert (first_read);
      rotation_in_order : assert (in_order);
      rotation_once : assert (once);
      rotation_none_missed : assert (none_missed);
      rotation_no_overlap : assert (no_overlap);
      rotation_keep_matches : assert (keep_matches);
      rotation_write_matches : assert (write_matches);
      rotation_write_in_place : assert (write_in_place);
    end
  end
`else
  `AZ_ASSERT(rotation_first_read, clk_i, rst_ni, slot_start_i |=> read_i && read_context_i == '0)

  `AZ_ASSERT(rotation_in_order, clk_i, rst_ni,
             read_i |-> 32'(read_context_i) < CONTEXTS && read_mask_q == read_before)

  `AZ_ASSERT(rotation_once, clk_i, rst_ni, read_i |-> (reading & read_mask_q) == '0)

  `AZ_ASSERT(rotation_none_missed, clk_i, rst_ni,
             slot_start_i && slot_seen_q |-> read_mask_q == all_read)

  `AZ_ASSERT(rotation_no_overlap, clk_i, rst_ni, read_i |-> !in_flight[read_context_i])

  `AZ_ASSERT(rotation_keep_matches, clk_i, rst_ni,
             keep_i |-> age_q[keep_context_i] == AGE_W'(KEEP_LATENCY))

  `AZ_ASSERT(
      rotation_write_matches, clk_i, rst_ni,
      write_back_valid_i == (at_write_back != '0) && (!write_back_valid_i || at_write_back[write_back_context_i]))

  `AZ_ASSERT(rotation_write_in_place, clk_i, rst_ni,
             state_write_i |-> at_write_back[state_write_context_i])
`endif

endmodule
