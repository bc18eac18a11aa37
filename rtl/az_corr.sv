// Time-shared correlator

`include "az_assert.svh"

// The size parameters shadow the package's full-size values on purpose
/* verilator lint_off VARHIDDEN */
module az_corr
  import az_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned CONTEXTS_PER_SLICE = 13,
    parameter int unsigned NUM_BANDS = 3,
    parameter int unsigned MEAS_LOSS_COUNT_W = 16,
    localparam int unsigned NUM_CHANNELS = NUM_SLICES * CONTEXTS_PER_SLICE
) (
    input logic core_clk_i,
    input logic core_rst_ni,

    input logic                             token_valid_i,
    input slot_token_t                      token_i,
    input logic        [EPOCH_NUMBER_W-1:0] epoch_number_i,

    input  logic                                chan_cmd_valid_i,
    input  chan_cmd_t                           chan_cmd_i,
    input  logic             [CMD_NUMBER_W-1:0] chan_cmd_number_i,
    output logic                                chan_cmd_ready_o,
    input  logic                                rate_write_valid_i,
    input  rate_write_t                         rate_write_i,
    output logic                                rate_write_ready_o,
    input  logic                                sec_phase_valid_i,
    input  sec_phase_write_t                    sec_phase_i,
    output logic                                sec_phase_ready_o,

    output logic        refill_req_valid_o,
    output refill_req_t refill_req_o,
    input  logic        refill_req_ready_i,
    input  logic        refill_rsp_valid_i,
    input  refill_rsp_t refill_rsp_i,

    output logic [REFILL_LATENCY_W-1:0] refill_max_o,
    input  logic                        refill_max_clear_i,

    output logic     sec_req_valid_o,
    output sec_req_t sec_req_o,
    input  logic     sec_req_ready_i,
    input  logic     sec_rsp_valid_i,
    input  sec_rsp_t sec_rsp_i,

    output logic  loop_dump_valid_o,
    input  logic  loop_dump_ready_i,
    output logic  bsync_dump_valid_o,
    input  logic  bsync_dump_ready_i,
    output logic  ring_dump_valid_o,
    input  logic  ring_dump_ready_i,
    output dump_t dump_o,

    output logic  meas_valid_o,
    output meas_t meas_o,
    input  logic  meas_ready_i,

    output chan_status_t [NUM_CHANNELS-1:0] chan_status_o,

    output logic   loss_valid_o,
    output loss_t  loss_o,
    input  logic   dump_lost_status_i,
    output logic   ev_valid_o,
    output event_t ev_o,
    input  logic   ev_ready_i,
    output logic   start_ev_valid_o,
    output event_t start_ev_o,
    input  logic   start_ev_ready_i,
    output logic   late_start_o
);
  /* verilator lint_on VARHIDDEN */

  localparam int unsigned C = CONTEXTS_PER_SLICE;
  localparam int SLICE_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int CONTEXT_W = (C > 1) ? $clog2(C) : 1;
  localparam int unsigned EVENT_SOURCES = NUM_SLICES + 1;

  typedef struct packed {
    logic [SLICE_W-1:0]   slice;
    logic [CONTEXT_W-1:0] context_index;
  } place_t;

  // Find the slice and context of a channel without a divider
  function automatic logic [SLICE_W-1:0] slice_of(logic [CHANNEL_W-1:0] channel);
    logic [SLICE_W-1:0] slice;
    slice = '0;
    for (int unsigned s = 1; s < NUM_SLICES; s++) begin
      if (channel >= CHANNEL_W'(s * C)) begin
        slice = SLICE_W'(s);
      end
    end
    return slice;
  endfunction

  function automatic place_t place_of(logic [CHANNEL_W-1:0] channel);
    place_t place;
    place.slice = slice_of(channel);
    place.context_index = CONTEXT_W'(channel - CHANNEL_W'(place.slice * C));
    return place;
  endfunction

  logic         [      SLICE_W-1:0]        cmd_slice;
  logic         [      SLICE_W-1:0]        rate_slice;
  logic         [      SLICE_W-1:0]        phase_slice;
  logic         [   NUM_SLICES-1:0]        cmd_ready;
  logic         [   NUM_SLICES-1:0]        phase_ready;

  logic         [   NUM_SLICES-1:0]        refill_valid;
  logic         [   NUM_SLICES-1:0]        refill_ready;
  refill_req_t  [   NUM_SLICES-1:0]        refill_req;
  logic         [   NUM_SLICES-1:0]        refill_rsp_valid_q;
  logic         [    CONTEXT_W-1:0]        refill_rsp_context_q;
  refill_rsp_t                             refill_rsp_q;
  logic         [   NUM_SLICES-1:0]        sec_valid;
  logic         [   NUM_SLICES-1:0]        sec_ready;
  sec_req_t     [   NUM_SLICES-1:0]        sec_req;
  logic         [   NUM_SLICES-1:0]        sec_rsp_valid_q;
  logic         [    CONTEXT_W-1:0]        sec_rsp_context_q;
  sec_rsp_t                                sec_rsp_q;

  logic         [   NUM_SLICES-1:0]        dump_valid;
  logic         [   NUM_SLICES-1:0]        dump_ready;
  dump_t        [   NUM_SLICES-1:0]        dump;
  logic         [   NUM_SLICES-1:0]        meas_valid;
  logic         [   NUM_SLICES-1:0]        meas_ready;
  meas_t        [   NUM_SLICES-1:0]        meas;
  logic         [   NUM_SLICES-1:0]        loss_valid;
  logic         [   NUM_SLICES-1:0]        loss_ready;
  loss_t        [   NUM_SLICES-1:0]        loss;
  logic         [EVENT_SOURCES-1:0]        event_valid;
  logic         [EVENT_SOURCES-1:0]        event_ready;
  event_t       [EVENT_SOURCES-1:0]        event_data;
  logic         [   NUM_SLICES-1:0]        late_start;
  chan_status_t [   NUM_SLICES-1:0][C-1:0] status;

  logic                                    late_start_q;
  logic         [      COUNT_W-1:0]        count_q;
  logic         [      COUNT_W-1:0]        slot_count;
  logic                                    dump_lost_valid_q;
  event_t                                  dump_lost_q;
  logic                                    dump_lost_raise;

  // Route commands to their slice
  assign cmd_slice = slice_of(chan_cmd_i.channel);
  assign rate_slice = slice_of(rate_write_i.channel);
  assign phase_slice = slice_of(sec_phase_i.channel);
  assign chan_cmd_ready_o = cmd_ready[cmd_slice];
  assign rate_write_ready_o = 1'b1;
  assign sec_phase_ready_o = phase_ready[phase_slice];

  // Route responses to their slice one cycle later
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      refill_rsp_valid_q <= '0;
      sec_rsp_valid_q <= '0;
    end else begin
      refill_rsp_valid_q <= '0;
      sec_rsp_valid_q <= '0;
      if (refill_rsp_valid_i) begin
        refill_rsp_valid_q[place_of(refill_rsp_i.channel).slice] <= 1'b1;
      end
      if (sec_rsp_valid_i) begin
        sec_rsp_valid_q[place_of(sec_rsp_i.channel).slice] <= 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (refill_rsp_valid_i) begin
      refill_rsp_q <= refill_rsp_i;
      refill_rsp_context_q <= place_of(refill_rsp_i.channel).context_index;
    end
    if (sec_rsp_valid_i) begin
      sec_rsp_q <= sec_rsp_i;
      sec_rsp_context_q <= place_of(sec_rsp_i.channel).context_index;
    end
  end

  logic [NUM_SLICES-1:0] latency_valid;
  logic [NUM_SLICES-1:0][REFILL_LATENCY_W-1:0] latency;

  // Build the slices
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_slice
    az_corr_slice #(
        .SLICE_INDEX      (s),
        .CONTEXTS         (C),
        .NUM_BANDS        (NUM_BANDS),
        .MEAS_LOSS_COUNT_W(MEAS_LOSS_COUNT_W)
    ) u_slice (
        .clk_i               (core_clk_i),
        .rst_ni              (core_rst_ni),
        .token_valid_i       (token_valid_i),
        .token_i             (token_i),
        .epoch_number_i      (epoch_number_i),
        .cmd_valid_i         (chan_cmd_valid_i && cmd_slice == SLICE_W'(s)),
        .cmd_i               (chan_cmd_i),
        .cmd_number_i        (chan_cmd_number_i),
        .cmd_ready_o         (cmd_ready[s]),
        .rate_valid_i        (rate_write_valid_i && rate_slice == SLICE_W'(s)),
        .rate_i              (rate_write_i),
        .phase_valid_i       (sec_phase_valid_i && phase_slice == SLICE_W'(s)),
        .phase_i             (sec_phase_i),
        .phase_ready_o       (phase_ready[s]),
        .refill_req_valid_o  (refill_valid[s]),
        .refill_req_o        (refill_req[s]),
        .refill_req_ready_i  (refill_ready[s]),
        .refill_rsp_valid_i  (refill_rsp_valid_q[s]),
        .refill_rsp_context_i(refill_rsp_context_q),
        .refill_rsp_i        (refill_rsp_q),
        .refill_done_o       (latency_valid[s]),
        .refill_cycles_o     (latency[s]),
        .sec_req_valid_o     (sec_valid[s]),
        .sec_req_o           (sec_req[s]),
        .sec_req_ready_i     (sec_ready[s]),
        .sec_rsp_valid_i     (sec_rsp_valid_q[s]),
        .sec_rsp_context_i   (sec_rsp_context_q),
        .sec_rsp_i           (sec_rsp_q),
        .dump_valid_o        (dump_valid[s]),
        .dump_ready_i        (dump_ready[s]),
        .dump_o              (dump[s]),
        .meas_valid_o        (meas_valid[s]),
        .meas_ready_i        (meas_ready[s]),
        .meas_o              (meas[s]),
        .loss_valid_o        (loss_valid[s]),
        .loss_ready_i        (loss_ready[s]),
        .loss_o              (loss[s]),
        .event_valid_o       (event_valid[s]),
        .event_ready_i       (event_ready[s]),
        .event_o             (event_data[s]),
        .late_start_o        (late_start[s]),
        .status_o            (status[s])
    );
  end

  // Collect the refill latencies, at most one a cycle
  logic                        sample_valid_q;
  logic [REFILL_LATENCY_W-1:0] sample_q;
  logic [REFILL_LATENCY_W-1:0] refill_max_q;
  logic [REFILL_LATENCY_W-1:0] sample;

  always_comb begin
    sample = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      sample |= latency_valid[s] ? latency[s] : '0;
    end
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      sample_valid_q <= 1'b0;
      sample_q <= '0;
    end else begin
      sample_valid_q <= latency_valid != '0;
      sample_q <= sample;
    end
  end

  // Keep the longest since the last clearing read. A refill that lands with the read starts the
  // new maximum, so that none goes unreported.
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      refill_max_q <= '0;
    end else if (refill_max_clear_i) begin
      refill_max_q <= sample_valid_q ? sample_q : '0;
    end else if (sample_valid_q && sample_q > refill_max_q) begin
      refill_max_q <= sample_q;
    end
  end

  assign refill_max_o = refill_max_q;

  `AZ_ASSERT(one_refill_latency_a_cycle, core_clk_i, core_rst_ni, $onehot0(latency_valid))

  `AZ_ASSERT(refill_max_grows_until_read, core_clk_i, core_rst_ni,
             !refill_max_clear_i |=> refill_max_q >= $past(refill_max_q))

  // Arbitrate refill and secondary requests, one a cycle
  az_corr_merge #(
      .COUNT(NUM_SLICES),
      .WIDTH($bits(refill_req_t))
  ) u_refill_merge (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (refill_valid),
      .in_ready_o (refill_ready),
      .in_data_i  (refill_req),
      .out_valid_o(refill_req_valid_o),
      .out_ready_i(refill_req_ready_i),
      .out_data_o (refill_req_o)
  );

  az_corr_merge #(
      .COUNT(NUM_SLICES),
      .WIDTH($bits(sec_req_t))
  ) u_sec_merge (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (sec_valid),
      .in_ready_o (sec_ready),
      .in_data_i  (sec_req),
      .out_valid_o(sec_req_valid_o),
      .out_ready_i(sec_req_ready_i),
      .out_data_o (sec_req_o)
  );

  // Collect dumps and fork them
  az_corr_collector #(
      .COUNT(NUM_SLICES)
  ) u_collector (
      .clk_i        (core_clk_i),
      .rst_ni       (core_rst_ni),
      .in_valid_i   (dump_valid),
      .in_ready_o   (dump_ready),
      .in_dump_i    (dump),
      .loop_valid_o (loop_dump_valid_o),
      .loop_ready_i (loop_dump_ready_i),
      .bsync_valid_o(bsync_dump_valid_o),
      .bsync_ready_i(bsync_dump_ready_i),
      .ring_valid_o (ring_dump_valid_o),
      .ring_ready_i (ring_dump_ready_i),
      .dump_o       (dump_o)
  );

  // Merge measurements
  az_corr_merge #(
      .COUNT(NUM_SLICES),
      .WIDTH($bits(meas_t))
  ) u_meas_merge (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (meas_valid),
      .in_ready_o (meas_ready),
      .in_data_i  (meas),
      .out_valid_o(meas_valid_o),
      .out_ready_i(meas_ready_i),
      .out_data_o (meas_o)
  );

  // Report losses as pulses
  az_corr_merge #(
      .COUNT(NUM_SLICES),
      .WIDTH($bits(loss_t))
  ) u_loss_merge (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (loss_valid),
      .in_ready_o (loss_ready),
      .in_data_i  (loss),
      .out_valid_o(loss_valid_o),
      .out_ready_i(1'b1),
      .out_data_o (loss_o)
  );

  // Keep the sample count of the current slot. The slot starts in the token's cycle, when the
  // register still holds the previous count, so that cycle takes the count from the token.
  always_ff @(posedge core_clk_i) begin
    if (token_valid_i && token_i.present) begin
      count_q <= token_i.count;
    end
  end

  assign slot_count = (token_valid_i && token_i.present) ? token_i.count : count_q;

  // Raise a dump-lost event only on the loss that sets ERR_STATUS[4]. The registers set the bit
  // from loss_valid_o in this cycle, so a loss in the next cycle already finds it set.
  assign dump_lost_raise = loss_valid_o && loss_o.kind == LOSS_DUMP && !dump_lost_status_i &&
      (!dump_lost_valid_q || event_ready[NUM_SLICES]);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      dump_lost_valid_q <= 1'b0;
    end else if (dump_lost_raise) begin
      dump_lost_valid_q <= 1'b1;
    end else if (event_ready[NUM_SLICES]) begin
      dump_lost_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (dump_lost_raise) begin
      dump_lost_q <= '{
          event_type: EV_DUMP_LOST,
          channel: loss_o.channel,
          word1: 32'(loss_o.gen),
          words23: slot_count
      };
    end
  end

  // Pass on the dump-lost event, which cannot wait
  assign event_valid[NUM_SLICES] = dump_lost_valid_q;
  assign event_data[NUM_SLICES]  = dump_lost_q;
  assign event_ready[NUM_SLICES] = 1'b1;
  assign ev_valid_o              = event_valid[NUM_SLICES];
  assign ev_o                    = event_data[NUM_SLICES];

  // Merge the late starts, which wait for the events queue while each slice holds its decision
  az_corr_merge #(
      .COUNT(NUM_SLICES),
      .WIDTH($bits(event_t))
  ) u_start_merge (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (event_valid[NUM_SLICES-1:0]),
      .in_ready_o (event_ready[NUM_SLICES-1:0]),
      .in_data_i  (event_data[NUM_SLICES-1:0]),
      .out_valid_o(start_ev_valid_o),
      .out_ready_i(start_ev_ready_i),
      .out_data_o (start_ev_o)
  );

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      late_start_q <= 1'b0;
    end else begin
      late_start_q <= |late_start;
    end
  end

  assign late_start_o = late_start_q;

  // Flatten the channel status
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_status_slice
    for (genvar c = 0; c < C; c++) begin : gen_status_context
      assign chan_status_o[s*C+c] = status[s][c];
    end
  end

  // A dump-lost event offered while the queue is full is lost there and counted by the queue
  logic unused_event_ready;
  assign unused_event_ready = ev_ready_i;

  `AZ_ASSERT(command_held, core_clk_i, core_rst_ni,
             chan_cmd_valid_i && !chan_cmd_ready_o |=> chan_cmd_valid_i && $stable(chan_cmd_i))

  `AZ_ASSERT(command_channel_in_range, core_clk_i, core_rst_ni,
             chan_cmd_valid_i |-> 32'(chan_cmd_i.channel) < NUM_CHANNELS)

  `AZ_ASSERT(refill_channel_in_range, core_clk_i, core_rst_ni,
             refill_rsp_valid_i |-> 32'(refill_rsp_i.channel) < NUM_CHANNELS)

  `AZ_ASSERT(secondary_channel_in_range, core_clk_i, core_rst_ni,
             sec_rsp_valid_i |-> 32'(sec_rsp_i.channel) < NUM_CHANNELS)

  `AZ_ASSERT(refill_request_held, core_clk_i, core_rst_ni,
             refill_req_valid_o && !refill_req_ready_i |=> refill_req_valid_o && $stable
             (refill_req_o))

  `AZ_ASSERT(secondary_request_held, core_clk_i, core_rst_ni,
             sec_req_valid_o && !sec_req_ready_i |=> sec_req_valid_o && $stable(sec_req_o))

  `AZ_ASSERT(measurement_held, core_clk_i, core_rst_ni,
             meas_valid_o && !meas_ready_i |=> meas_valid_o && $stable(meas_o))

  `AZ_COVER(dump_lost_back_to_back, core_clk_i, core_rst_ni,
            dump_lost_raise ##1 loss_valid_o && loss_o.kind == LOSS_DUMP)

  `AZ_COVER(dump_lost_at_slot_start, core_clk_i, core_rst_ni,
            dump_lost_raise && token_valid_i && token_i.present)

endmodule
