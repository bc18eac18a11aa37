// Loop filter reseed store

`include "az_assert.svh"

module az_loop_seed
  import az_pkg::*;
  import az_loop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job a cycle before the filter read
    input logic        fetch_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input loop_token_t fetch_token_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Job at the filter read, with the rates of its operation
    input logic        read_valid_i,
    // The store uses the kind, channel and reseed flags of each job
    /* verilator lint_off UNUSEDSIGNAL */
    input loop_token_t read_token_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input loop_rates_t read_rates_i,

    // The same job a cycle later with its filter state
    /* verilator lint_off UNUSEDSIGNAL */
    input  loop_token_t  seed_token_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  loop_filter_t state_i,
    output loop_filter_t state_o,

    // The reseeded job a cycle later, and the rates of a processed dump
    input logic                         store_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input loop_token_t                  store_token_i,
    input loop_filter_t                 store_state_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         computed_valid_i,
    input logic         [CHANNEL_W-1:0] computed_channel_i,
    input loop_rates_t                  computed_rates_i
);

  logic                        seed_fetch;
  logic                        seed_store;
  logic                        seed_read;
  loop_rates_t                 seed_wdata;
  loop_rates_t                 seed_rates;
  logic                        last_start;
  logic                        last_seed_read;
  logic                        last_seed_write;
  logic                        last_enable;
  logic                        last_write;
  logic        [CHANNEL_W-1:0] last_address;
  loop_rates_t                 last_wdata;
  loop_rates_t                 last_read;

  // Keep the commanded rates of a waiting reseed
  //   A BIND reads the waiting rates a cycle ahead and writes them back with its own, so a rate
  //   it does not carry keeps the value of an earlier BIND.
  assign seed_fetch = fetch_valid_i && fetch_token_i.kind == JOB_BIND && fetch_token_i.reseed;
  assign seed_store = read_valid_i && read_token_i.kind == JOB_BIND && read_token_i.reseed;
  assign seed_read = read_valid_i && read_token_i.kind == JOB_DUMP && read_token_i.reseed;
  assign seed_wdata.carrier = read_token_i.reseed_carrier ? read_rates_i.carrier :
      seed_rates.carrier;
  assign seed_wdata.code = read_token_i.reseed_code ? read_rates_i.code : seed_rates.code;

  az_ram_1p #(
      .WIDTH($bits(loop_rates_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_seed_rates (
      .clk_i  (clk_i),
      .en_i   (seed_fetch || seed_store || seed_read),
      .we_i   (seed_store),
      .addr_i (seed_fetch ? fetch_token_i.channel : read_token_i.channel),
      .wdata_i(seed_wdata),
      .rdata_o(seed_rates)
  );

  // Keep the last rates: set at START and at a reseed, computed by every processed dump
  assign last_start = read_valid_i && read_token_i.kind == JOB_START;
  assign last_seed_read = read_valid_i && read_token_i.kind == JOB_DUMP && read_token_i.reseed;
  assign last_seed_write = store_valid_i && store_token_i.kind == JOB_DUMP && store_token_i.reseed;

  always_comb begin
    last_enable  = last_start || last_seed_read;
    last_write   = last_start;
    last_address = read_token_i.channel;
    last_wdata   = read_rates_i;
    if (last_seed_write) begin
      last_enable  = 1'b1;
      last_write   = 1'b1;
      last_address = store_token_i.channel;
      last_wdata   = '{carrier: store_state_i.carrier_start, code: store_state_i.code_start};
    end
    if (computed_valid_i) begin
      last_enable  = 1'b1;
      last_write   = 1'b1;
      last_address = computed_channel_i;
      last_wdata   = computed_rates_i;
    end
  end

  az_ram_1p #(
      .WIDTH($bits(loop_rates_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_last_rates (
      .clk_i  (clk_i),
      .en_i   (last_enable),
      .we_i   (last_write),
      .addr_i (last_address),
      .wdata_i(last_wdata),
      .rdata_o(last_read)
  );

  // Reseed the filter state before the dump runs
  always_comb begin
    state_o = state_i;
    if (seed_token_i.kind == JOB_DUMP && seed_token_i.reseed) begin
      state_o.theta_valid   = 1'b0;
      state_o.carrier_start = last_read.carrier;
      state_o.code_start    = last_read.code;
      if (seed_token_i.reseed_carrier) begin
        state_o.v = STATE_W'($signed(seed_rates.carrier)) <<< 16;
        state_o.carrier_start = seed_rates.carrier;
      end
      if (seed_token_i.reseed_code) begin
        state_o.code_start = seed_rates.code;
      end
    end
  end

  // One user of each memory port per cycle
  `AZ_ASSERT(seed_port_free, clk_i, rst_ni, $onehot0({seed_fetch, seed_store || seed_read}))

  `AZ_ASSERT(last_rates_port_free, clk_i, rst_ni, $onehot0({last_start || last_seed_read,
                                                            last_seed_write, computed_valid_i}))

endmodule
