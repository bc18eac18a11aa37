// Correlator formal environment

module az_corr_fv_env
  import az_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 2,
    parameter int unsigned CONTEXTS_PER_SLICE = 2,
    parameter int unsigned NUM_BANDS = 2,
    parameter int unsigned TOKEN_SPACING = SLOT_CYCLES,
    parameter int unsigned REQUEST_WAIT = 4,
    parameter int unsigned RESPONSE_LATENCY = 8,
    localparam int unsigned NUM_CHANNELS = NUM_SLICES * CONTEXTS_PER_SLICE
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                  token_valid_i,
    input slot_token_t                           token_i,
    input logic             [EPOCH_NUMBER_W-1:0] epoch_number_i,
    input logic                                  cmd_valid_i,
    input chan_cmd_t                             cmd_i,
    input logic             [  CMD_NUMBER_W-1:0] cmd_number_i,
    input logic                                  rate_valid_i,
    input rate_write_t                           rate_i,
    input logic                                  sec_phase_valid_i,
    input sec_phase_write_t                      sec_phase_i,
    input logic                                  refill_req_ready_i,
    input logic                                  refill_rsp_valid_i,
    input refill_rsp_t                           refill_rsp_i,
    input logic                                  sec_req_ready_i,
    input logic                                  sec_rsp_valid_i,
    input sec_rsp_t                              sec_rsp_i,
    input logic                                  loop_dump_ready_i,
    input logic                                  bsync_dump_ready_i,
    input logic                                  ring_dump_ready_i,
    input logic                                  meas_ready_i,
    input logic                                  dump_lost_status_i,
    input logic                                  ev_ready_i
);

  localparam int SPACING_W = $clog2(TOKEN_SPACING + 1);
  localparam int WAIT_W = $clog2(REQUEST_WAIT + 1);
  localparam int LATENCY_W = $clog2(RESPONSE_LATENCY + 1);
  localparam int unsigned RESET_CYCLES = 2;
  localparam int RESET_W = $clog2(RESET_CYCLES + 1);

  logic         [     RESET_W-1:0] reset_count_q = '0;
  logic                            refill_req_valid;
  refill_req_t                     refill_req;
  chan_status_t [NUM_CHANNELS-1:0] status;
  logic         [   SPACING_W-1:0] since_token_q;
  logic         [      WAIT_W-1:0] wait_q;
  logic         [NUM_CHANNELS-1:0] pending_q;
  refill_req_t                     pending_req_q      [NUM_CHANNELS];
  logic         [   LATENCY_W-1:0] latency_q          [NUM_CHANNELS];

  // Count the first cycles from the initial state
  always_ff @(posedge clk_i) begin
    if (reset_count_q != RESET_W'(RESET_CYCLES)) begin
      reset_count_q <= reset_count_q + 1'b1;
    end
  end

  az_corr #(
      .NUM_SLICES        (NUM_SLICES),
      .CONTEXTS_PER_SLICE(CONTEXTS_PER_SLICE),
      .NUM_BANDS         (NUM_BANDS)
  ) u_corr (
      .core_clk_i        (clk_i),
      .core_rst_ni       (rst_ni),
      .token_valid_i     (token_valid_i),
      .token_i           (token_i),
      .epoch_number_i    (epoch_number_i),
      .chan_cmd_valid_i  (cmd_valid_i),
      .chan_cmd_i        (cmd_i),
      .chan_cmd_number_i (cmd_number_i),
      .chan_cmd_ready_o  (),
      .rate_write_valid_i(rate_valid_i),
      .rate_write_i      (rate_i),
      .rate_write_ready_o(),
      .sec_phase_valid_i (sec_phase_valid_i),
      .sec_phase_i       (sec_phase_i),
      .sec_phase_ready_o (),
      .refill_req_valid_o(refill_req_valid),
      .refill_req_o      (refill_req),
      .refill_req_ready_i(refill_req_ready_i),
      .refill_rsp_valid_i(refill_rsp_valid_i),
      .refill_rsp_i      (refill_rsp_i),
      .refill_max_o      (),
      .refill_max_clear_i(1'b0),
      .sec_req_valid_o   (),
      .sec_req_o         (),
      .sec_req_ready_i   (sec_req_ready_i),
      .sec_rsp_valid_i   (sec_rsp_valid_i),
      .sec_rsp_i         (sec_rsp_i),
      .loop_dump_valid_o (),
      .loop_dump_ready_i (loop_dump_ready_i),
      .bsync_dump_valid_o(),
      .bsync_dump_ready_i(bsync_dump_ready_i),
      .ring_dump_valid_o (),
      .ring_dump_ready_i (ring_dump_ready_i),
      .dump_o            (),
      .meas_valid_o      (),
      .meas_o            (),
      .meas_ready_i      (meas_ready_i),
      .chan_status_o     (status),
      .loss_valid_o      (),
      .loss_o            (),
      .dump_lost_status_i(dump_lost_status_i),
      .ev_valid_o        (),
      .ev_o              (),
      .ev_ready_i        (ev_ready_i),
      .start_ev_valid_o  (),
      .start_ev_o        (),
      .start_ev_ready_i  (ev_ready_i),
      .late_start_o      ()
  );

  // Count cycles since the last slot token
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_token_q <= SPACING_W'(TOKEN_SPACING);
    end else if (token_valid_i && token_i.present) begin
      since_token_q <= SPACING_W'(1);
    end else if (since_token_q != SPACING_W'(TOKEN_SPACING)) begin
      since_token_q <= since_token_q + 1'b1;
    end
  end

  // Count how long the refill request has waited, and follow accepted requests
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q <= '0;
      pending_q <= '0;
    end else begin
      wait_q <= (refill_req_valid && !refill_req_ready_i) ? wait_q + 1'b1 : '0;
      for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (refill_rsp_valid_i && 32'(refill_rsp_i.channel) == ch) begin
          pending_q[ch] <= 1'b0;
        end
        if (refill_req_valid && refill_req_ready_i && 32'(refill_req.channel) == ch) begin
          pending_q[ch] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (refill_req_valid && refill_req_ready_i && 32'(refill_req.channel) == ch) begin
        pending_req_q[ch] <= refill_req;
        latency_q[ch] <= '0;
      end else if (pending_q[ch]) begin
        latency_q[ch] <= latency_q[ch] + 1'b1;
      end
    end
  end

  // Environment protocol
  always_comb begin
    // Hold reset low in the first cycles and high ever after
    assume (rst_ni == (reset_count_q == RESET_W'(RESET_CYCLES)));

    // Offer nothing during reset
    if (!rst_ni) begin
      assume (!token_valid_i && !cmd_valid_i && !rate_valid_i && !refill_rsp_valid_i);
    end else begin
      // Slot tokens at least a slot apart
      assume (!(token_valid_i && token_i.present) || since_token_q == SPACING_W'(TOKEN_SPACING));

      // Commands legal as the dispatcher checks them
      if (cmd_valid_i) begin
        assume (32'(cmd_i.channel) < NUM_CHANNELS);
        assume (cmd_i.op == CHAN_OP_START || cmd_i.op == CHAN_OP_STOP || cmd_i.op == CHAN_OP_UPDATE);
        if (cmd_i.op == CHAN_OP_START) begin
          assume (!status[cmd_i.channel].active);
          assume (cmd_i.gen == status[cmd_i.channel].gen + 1'b1);
          assume (!cmd_i.code_rate[PHASE_W-1] && cmd_i.dump_periods != '0);
          assume (cmd_i.length != '0 && cmd_i.start_chip < cmd_i.length);
          assume (32'(cmd_i.band) < NUM_BANDS);
        end
        if (cmd_i.op == CHAN_OP_UPDATE) begin
          assume (status[cmd_i.channel].active && cmd_i.gen == status[cmd_i.channel].gen);
          assume (!cmd_i.mask.code_rate || !cmd_i.code_rate[PHASE_W-1]);
          assume (!cmd_i.mask.dump_periods || cmd_i.dump_periods != '0);
        end
      end

      // Loop rates below half a chip per sample
      if (rate_valid_i) begin
        assume (32'(rate_i.channel) < NUM_CHANNELS && !rate_i.code_rate[PHASE_W-1]);
      end

      // Refill requests taken within a bound and answered once, within a bound, as asked
      if (refill_req_valid && wait_q == WAIT_W'(REQUEST_WAIT)) begin
        assume (refill_req_ready_i);
      end
      if (refill_rsp_valid_i) begin
        assume (32'(refill_rsp_i.channel) < NUM_CHANNELS);
        assume (pending_q[refill_rsp_i.channel]);
        assume (refill_rsp_i.gen == pending_req_q[refill_rsp_i.channel].gen);
        assume (refill_rsp_i.half == pending_req_q[refill_rsp_i.channel].half);
      end
      for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (pending_q[ch] && latency_q[ch] == LATENCY_W'(RESPONSE_LATENCY)) begin
          assume (refill_rsp_valid_i && 32'(refill_rsp_i.channel) == ch);
        end
      end
    end
  end

endmodule
