// Lock and C/N0 publishing

`include "az_assert.svh"

module az_loop_lock
  import az_pkg::*;
  import az_loop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       in_valid_i,
    input logic                       in_clear_i,
    input logic                       in_last_i,
    input logic       [CHANNEL_W-1:0] in_channel_i,
    input logic       [    GEN_W-1:0] in_gen_i,
    input logic       [  COUNT_W-1:0] in_count_i,
    input loop_lock_t                 in_lock_i,

    output logic [NUM_CHANNELS-1:0]            phase_lock_o,
    output logic [NUM_CHANNELS-1:0]            code_lock_o,
    output logic [NUM_CHANNELS-1:0][CN0_W-1:0] cn0_o,

    output logic   ev_valid_o,
    output event_t ev_o
);

  logic   [NUM_CHANNELS-1:0]            phase_lock_q;
  logic   [NUM_CHANNELS-1:0]            code_lock_q;
  logic   [NUM_CHANNELS-1:0][CN0_W-1:0] cn0_q;
  logic   [2**CHANNEL_W-1:0]            phase_lock_read;
  logic   [2**CHANNEL_W-1:0]            code_lock_read;
  logic                                 ev_valid_q;
  event_t                               ev_q;

  // Read the old bits from copies padded with zeros to 128 channels, so that no read by channel
  // number can pass the end of the arrays
  assign phase_lock_read = {{(2 ** CHANNEL_W - NUM_CHANNELS) {1'b0}}, phase_lock_q};
  assign code_lock_read  = {{(2 ** CHANNEL_W - NUM_CHANNELS) {1'b0}}, code_lock_q};

  // Clear at start and stop, publish at the end of a window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_lock_q <= '0;
      code_lock_q  <= '0;
      cn0_q        <= '0;
      ev_valid_q   <= 1'b0;
    end else begin
      ev_valid_q <= 1'b0;
      if (in_valid_i) begin
        if (in_clear_i) begin
          phase_lock_q[in_channel_i] <= 1'b0;
          code_lock_q[in_channel_i]  <= 1'b0;
          cn0_q[in_channel_i]        <= '0;
        end else if (in_last_i) begin
          phase_lock_q[in_channel_i] <= in_lock_i.phase_lock;
          code_lock_q[in_channel_i] <= in_lock_i.code_lock;
          cn0_q[in_channel_i] <= in_lock_i.cn0;
          ev_valid_q <= in_lock_i.phase_lock != phase_lock_read[in_channel_i] ||
              in_lock_i.code_lock != code_lock_read[in_channel_i];
        end
      end
    end
  end

  // Form the lock event
  always_ff @(posedge clk_i) begin
    ev_q.event_type <= EV_LOCK;
    ev_q.channel <= in_channel_i;
    ev_q.word1 <= {24'd0, in_gen_i, 2'b00, in_lock_i.code_lock, in_lock_i.phase_lock};
    ev_q.words23 <= in_count_i;
  end

  assign phase_lock_o = phase_lock_q;
  assign code_lock_o  = code_lock_q;
  assign cn0_o        = cn0_q;
  assign ev_valid_o   = ev_valid_q;
  assign ev_o         = ev_q;

  `AZ_ASSERT(channel_in_range, clk_i, rst_ni, in_valid_i |-> 32'(in_channel_i) < NUM_CHANNELS)

  `AZ_ASSERT(event_on_change, clk_i, rst_ni, ev_valid_o |-> $past
                                             (in_valid_i && !in_clear_i && in_last_i))

  `AZ_ASSERT(cleared_after_stop, clk_i, rst_ni,
             $past(in_valid_i && in_clear_i) |-> !phase_lock_q[$past(in_channel_i)
             ] && !code_lock_q[$past(in_channel_i)] && !ev_valid_o)

  `AZ_COVER(lock_event, clk_i, rst_ni, ev_valid_o)

endmodule
