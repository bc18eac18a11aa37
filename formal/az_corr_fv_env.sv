// Correlator formal environment

module az_corr_fv_env
  import az_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 2,
    parameter int unsigned CONTEXTS_PER_SLICE = 2,
    parameter int unsigned TOKEN_SPACING = SLOT_CYCLES,
    parameter int unsigned REQUEST_WAIT = 4,
    parameter int unsigned RESPONSE_LATENCY = 8,
    localparam int unsigned NUM_CHANNELS = NUM_SLICES * CONTEXTS_PER_SLICE
) (
    input logic clk_i
);

  localparam int SPACING_W = $clog2(TOKEN_SPACING + 1);
  localparam int WAIT_W = $clog2(REQUEST_WAIT + 1);
  localparam int LATENCY_W = $clog2(RESPONSE_LATENCY + 1);

  // Free inputs
  (* anyseq *) logic                                 token_valid;
  (* anyseq *) logic [$bits(slot_token_t)-1:0] token_bits;
  (* anyseq *) logic             [EPOCH_NUMBER_W-1:0] epoch_number;
  (* anyseq *) logic                                 cmd_valid;
  (* anyseq *) logic [$bits(chan_cmd_t)-1:0] cmd_bits;
  (* anyseq *) logic             [  CMD_NUMBER_W-1:0] cmd_number;
  (* anyseq *) logic                                 rate_valid;
  (* anyseq *) logic [$bits(rate_write_t)-1:0] rate_bits;
  (* anyseq *) logic                                 refill_req_ready;
  (* anyseq *) logic                                 refill_rsp_valid;
  (* anyseq *) logic [$bits(refill_rsp_t)-1:0] refill_rsp_bits;
  (* anyseq *) logic                                 sec_req_ready;
  (* anyseq *) logic                                 loop_dump_ready;
  (* anyseq *) logic                                 bsync_dump_ready;
  (* anyseq *) logic                                 ring_dump_ready;
  (* anyseq *) logic                                 meas_ready;
  (* anyseq *) logic                                 ev_ready;

  slot_token_t                          token;
  chan_cmd_t                            cmd;
  rate_write_t                          rate;
  refill_rsp_t                          refill_rsp;
  logic                                 rst_n;
  logic                        [1:0]    init_q = 2'b11;
  logic                                 cmd_ready;
  logic                                 refill_req_valid;
  refill_req_t                          refill_req;
  chan_status_t [NUM_CHANNELS-1:0]      status;
  logic         [       SPACING_W-1:0]  since_token_q;
  logic         [          WAIT_W-1:0]  wait_q;
  logic         [    NUM_CHANNELS-1:0]  pending_q;
  refill_req_t                          pending_req_q [NUM_CHANNELS];
  logic         [       LATENCY_W-1:0]  latency_q     [NUM_CHANNELS];
  logic                                 cmd_held_q;
  chan_cmd_t                            cmd_q;
  logic                                 unused_outputs;

  // Hold reset for the first two cycles, so that every register has taken its reset value
  always_ff @(posedge clk_i) begin
    init_q <= {init_q[0], 1'b0};
  end

  assign rst_n = !init_q[1];

  // Give the free bits their types
  assign token = token_bits;
  assign cmd = cmd_bits;
  assign rate = rate_bits;
  assign refill_rsp = refill_rsp_bits;

  az_corr #(
      .NUM_SLICES        (NUM_SLICES),
      .CONTEXTS_PER_SLICE(CONTEXTS_PER_SLICE),
      .NUM_BANDS         (2)
  ) u_corr (
      .core_clk_i        (clk_i),
      .core_rst_ni       (rst_n),
      .token_valid_i     (token_valid),
      .token_i           (token),
      .epoch_number_i    (epoch_number),
      .chan_cmd_valid_i  (cmd_valid),
      .chan_cmd_i        (cmd),
      .chan_cmd_number_i (cmd_number),
      .chan_cmd_ready_o  (cmd_ready),
      .rate_write_valid_i(rate_valid),
      .rate_write_i      (rate),
      .rate_write_ready_o(),
      .sec_phase_valid_i (1'b0),
      .sec_phase_i       ('0),
      .sec_phase_ready_o (),
      .refill_req_valid_o(refill_req_valid),
      .refill_req_o      (refill_req),
      .refill_req_ready_i(refill_req_ready),
      .refill_rsp_valid_i(refill_rsp_valid),
      .refill_rsp_i      (refill_rsp),
      .sec_req_valid_o   (),
      .sec_req_o         (),
      .sec_req_ready_i   (sec_req_ready),
      .sec_rsp_valid_i   (1'b0),
      .sec_rsp_i         ('0),
      .loop_dump_valid_o (),
      .loop_dump_ready_i (loop_dump_ready),
      .bsync_dump_valid_o(),
      .bsync_dump_ready_i(bsync_dump_ready),
      .ring_dump_valid_o (),
      .ring_dump_ready_i (ring_dump_ready),
      .dump_o            (),
      .meas_valid_o      (),
      .meas_o            (),
      .meas_ready_i      (meas_ready),
      .chan_status_o     (status),
      .loss_valid_o      (),
      .loss_o            (),
      .ev_valid_o        (),
      .ev_o              (),
      .ev_ready_i        (ev_ready),
      .late_start_o      ()
  );

  // Count cycles since the last slot token
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      since_token_q <= SPACING_W'(TOKEN_SPACING);
    end else if (token_valid && token.present) begin
      since_token_q <= SPACING_W'(1);
    end else if (since_token_q != SPACING_W'(TOKEN_SPACING)) begin
      since_token_q <= since_token_q + 1'b1;
    end
  end

  // Remember a command that waits for ready
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      cmd_held_q <= 1'b0;
    end else begin
      cmd_held_q <= cmd_valid && !cmd_ready;
    end
    cmd_q <= cmd;
  end

  // Count how long the refill request has waited, and follow accepted requests
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      wait_q <= '0;
      pending_q <= '0;
    end else begin
      wait_q <= (refill_req_valid && !refill_req_ready) ? wait_q + 1'b1 : '0;
      for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (refill_rsp_valid && 32'(refill_rsp.channel) == ch) begin
          pending_q[ch] <= 1'b0;
        end
        if (refill_req_valid && refill_req_ready && 32'(refill_req.channel) == ch) begin
          pending_q[ch] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (refill_req_valid && refill_req_ready && 32'(refill_req.channel) == ch) begin
        pending_req_q[ch] <= refill_req;
        latency_q[ch] <= '0;
      end else if (pending_q[ch]) begin
        latency_q[ch] <= latency_q[ch] + 1'b1;
      end
    end
  end

  // Environment protocol
  always_comb begin
    // Offer nothing during reset
    if (!rst_n) begin
      assume (!token_valid && !cmd_valid && !rate_valid && !refill_rsp_valid);
    end else begin
      // Slot tokens at least a slot apart
      assume (!(token_valid && token.present) || since_token_q == SPACING_W'(TOKEN_SPACING));

      // Commands held until taken, legal as the dispatcher checks them, without secondary codes
      if (cmd_held_q) begin
        assume (cmd_valid && cmd == cmd_q);
      end
      if (cmd_valid) begin
        assume (32'(cmd.channel) < NUM_CHANNELS);
        assume (cmd.op == CHAN_OP_START || cmd.op == CHAN_OP_STOP || cmd.op == CHAN_OP_UPDATE);
        if (cmd.op == CHAN_OP_START) begin
          assume (!status[cmd.channel].active);
          assume (cmd.gen == status[cmd.channel].gen + 1'b1);
          assume (!cmd.code_rate[PHASE_W-1] && cmd.dump_periods != '0 && !cmd.sec_enable);
          assume (cmd.length != '0 && cmd.start_chip < cmd.length);
        end
        if (cmd.op == CHAN_OP_UPDATE) begin
          assume (status[cmd.channel].active && cmd.gen == status[cmd.channel].gen);
          assume (!cmd.mask.sec_index);
          assume (!cmd.mask.code_rate || !cmd.code_rate[PHASE_W-1]);
          assume (!cmd.mask.dump_periods || cmd.dump_periods != '0);
        end
      end

      // Loop rates below half a chip per sample
      if (rate_valid) begin
        assume (32'(rate.channel) < NUM_CHANNELS && !rate.code_rate[PHASE_W-1]);
      end

      // Refill requests taken within a bound and answered once, within a bound, as asked
      if (refill_req_valid && wait_q == WAIT_W'(REQUEST_WAIT)) begin
        assume (refill_req_ready);
      end
      if (refill_rsp_valid) begin
        assume (32'(refill_rsp.channel) < NUM_CHANNELS);
        assume (pending_q[refill_rsp.channel]);
        assume (refill_rsp.gen == pending_req_q[refill_rsp.channel].gen);
        assume (refill_rsp.half == pending_req_q[refill_rsp.channel].half);
      end
      for (int unsigned ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (pending_q[ch] && latency_q[ch] == LATENCY_W'(RESPONSE_LATENCY)) begin
          assume (refill_rsp_valid && 32'(refill_rsp.channel) == ch);
        end
      end
    end
  end

endmodule
