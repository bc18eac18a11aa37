// Channel status and loss registers

`include "az_assert.svh"

module az_regs_chan
  import az_pkg::*;
#(
    localparam int unsigned WORD_ADDR_W = AXIL_ADDR_W - 2
) (
    input logic core_clk_i,
    input logic core_rst_ni,

    input  logic                   read_i,
    input  logic [WORD_ADDR_W-1:0] read_word_i,
    output logic                   hit_o,
    output logic [AXIL_DATA_W-1:0] value_o,

    input chan_status_t [NUM_CHANNELS-1:0]       chan_status_i,
    input logic         [NUM_CHANNELS-1:0]       phase_lock_i,
    input logic         [NUM_CHANNELS-1:0]       code_lock_i,
    input logic         [NUM_CHANNELS-1:0]       bsync_running_i,
    input logic         [NUM_CHANNELS-1:0][15:0] cn0_i,

    input logic                    dump_loss_valid_i,
    input logic [   CHANNEL_W-1:0] dump_loss_channel_i,
    input logic [LOSS_COUNT_W-1:0] dump_loss_count_i,
    input logic                    copy_loss_valid_i,
    input logic [   CHANNEL_W-1:0] copy_loss_channel_i
);

  localparam int unsigned LOSS_W = 16;
  localparam logic [LOSS_W-1:0] LOSS_MAX = '1;
  localparam int unsigned BLOCK_SHIFT = 7;
  localparam int unsigned CHANNEL_ENTRIES = 2 ** CHANNEL_W;

  logic [LOSS_W-1:0] dump_loss_q[NUM_CHANNELS];
  logic [LOSS_W-1:0] copy_loss_q[NUM_CHANNELS];
  logic dump_loss_valid_q;
  logic [CHANNEL_W-1:0] dump_loss_channel_q;
  logic [LOSS_COUNT_W-1:0] dump_loss_count_q;
  logic copy_loss_valid_q;
  logic [CHANNEL_W-1:0] copy_loss_channel_q;
  logic [CHANNEL_W-1:0] channel;
  logic channel_in_range;
  logic status_hit;
  logic loss_hit;
  logic read_loss;

  // Decode the two channel blocks
  assign channel = read_word_i[CHANNEL_W-1:0];
  assign channel_in_range = 32'(channel) < NUM_CHANNELS;
  assign status_hit = channel_in_range
      && {read_word_i[WORD_ADDR_W-1:BLOCK_SHIFT], 9'd0} == REG_CHAN_STATUS0;
  assign loss_hit = channel_in_range
      && {read_word_i[WORD_ADDR_W-1:BLOCK_SHIFT], 9'd0} == REG_CHAN_LOSS0;
  assign read_loss = read_i && loss_hit;
  assign hit_o = status_hit || loss_hit;

  // Register the loss reports
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      dump_loss_valid_q   <= 1'b0;
      copy_loss_valid_q   <= 1'b0;
      dump_loss_channel_q <= '0;
      dump_loss_count_q   <= '0;
      copy_loss_channel_q <= '0;
    end else begin
      dump_loss_valid_q   <= dump_loss_valid_i && 32'(dump_loss_channel_i) < NUM_CHANNELS;
      copy_loss_valid_q   <= copy_loss_valid_i && 32'(copy_loss_channel_i) < NUM_CHANNELS;
      dump_loss_channel_q <= dump_loss_channel_i;
      dump_loss_count_q   <= dump_loss_count_i;
      copy_loss_channel_q <= copy_loss_channel_i;
    end
  end

  // Pad the per-channel reads with zeros, so that no channel number can read past the last channel
  logic [LOSS_W-1:0] dump_loss_padded[CHANNEL_ENTRIES];
  logic [LOSS_W-1:0] copy_loss_padded[CHANNEL_ENTRIES];
  chan_status_t [CHANNEL_ENTRIES-1:0] status_padded;
  logic [CHANNEL_ENTRIES-1:0][15:0] cn0_padded;
  logic [CHANNEL_ENTRIES-1:0] phase_lock_padded;
  logic [CHANNEL_ENTRIES-1:0] code_lock_padded;
  logic [CHANNEL_ENTRIES-1:0] bsync_running_padded;

  always_comb begin
    status_padded = '0;
    cn0_padded = '0;
    phase_lock_padded = '0;
    code_lock_padded = '0;
    bsync_running_padded = '0;
    status_padded[NUM_CHANNELS-1:0] = chan_status_i;
    cn0_padded[NUM_CHANNELS-1:0] = cn0_i;
    phase_lock_padded[NUM_CHANNELS-1:0] = phase_lock_i;
    code_lock_padded[NUM_CHANNELS-1:0] = code_lock_i;
    bsync_running_padded[NUM_CHANNELS-1:0] = bsync_running_i;
    for (int unsigned c = 0; c < CHANNEL_ENTRIES; c++) begin
      dump_loss_padded[c] = (c < NUM_CHANNELS) ? dump_loss_q[c] : '0;
      copy_loss_padded[c] = (c < NUM_CHANNELS) ? copy_loss_q[c] : '0;
    end
  end

  // Count through one adder per kind. A clearing read in the same cycle leaves the new losses only.
  logic [LOSS_W-1:0] dump_loss_base;
  logic [LOSS_W-1:0] copy_loss_base;
  logic [  LOSS_W:0] dump_loss_sum;
  logic [LOSS_W-1:0] dump_loss_next;
  logic [LOSS_W-1:0] copy_loss_next;

  assign dump_loss_base = (read_loss && channel == dump_loss_channel_q) ? '0
      : dump_loss_padded[dump_loss_channel_q];
  assign copy_loss_base = (read_loss && channel == copy_loss_channel_q) ? '0
      : copy_loss_padded[copy_loss_channel_q];
  assign dump_loss_sum = {1'b0, dump_loss_base} + (LOSS_W + 1)'(dump_loss_count_q);
  assign dump_loss_next = dump_loss_sum[LOSS_W] ? LOSS_MAX : dump_loss_sum[LOSS_W-1:0];
  assign copy_loss_next = (copy_loss_base == LOSS_MAX) ? LOSS_MAX : copy_loss_base + 1'b1;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        dump_loss_q[c] <= '0;
        copy_loss_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (read_loss && 32'(channel) == c) begin
          dump_loss_q[c] <= '0;
          copy_loss_q[c] <= '0;
        end
        if (dump_loss_valid_q && 32'(dump_loss_channel_q) == c) begin
          dump_loss_q[c] <= dump_loss_next;
        end
        if (copy_loss_valid_q && 32'(copy_loss_channel_q) == c) begin
          copy_loss_q[c] <= copy_loss_next;
        end
      end
    end
  end

  // Select the read word
  always_comb begin
    value_o = '0;
    if (status_hit) begin
      value_o = {
        cn0_padded[channel],
        status_padded[channel].tag,
        bsync_running_padded[channel],
        code_lock_padded[channel],
        phase_lock_padded[channel],
        status_padded[channel].gen,
        status_padded[channel].active
      };
    end else if (loss_hit) begin
      value_o = {copy_loss_padded[channel], dump_loss_padded[channel]};
    end
  end

  `AZ_ASSERT(loss_channel_known, core_clk_i, core_rst_ni, !$isunknown({dump_loss_valid_i,
                                                                       copy_loss_valid_i}))

  `AZ_COVER(loss_meets_clear, core_clk_i, core_rst_ni,
            read_loss && dump_loss_valid_q && channel == dump_loss_channel_q)

endmodule
