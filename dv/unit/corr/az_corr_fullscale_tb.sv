// Correlator 20 ms full-scale sum testbench

`timescale 1ps / 1ps

module az_corr_fullscale_tb;
  import az_pkg::*;

  localparam int unsigned CORE_PERIOD = 1880;
  localparam int unsigned SLICES = 2;
  localparam int unsigned CONTEXTS = 2;
  localparam int unsigned CODE_LENGTH = 1023;
  localparam int unsigned DUMP_PERIODS = 50;
  localparam int unsigned PERIOD_SAMPLES = 16368;
  localparam longint DUMP_SAMPLES = longint'(DUMP_PERIODS) * PERIOD_SAMPLES;
  localparam logic [COUNT_W-1:0] START = 64'd200;

  // Full-scale input at carrier index 0: I' = -8 * 14 + -8 * 6, Q' = -8 * 14 - -8 * 6
  localparam int signed WIPED_I = -160;
  localparam int signed WIPED_Q = -64;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned errors = 0;

  always #(CORE_PERIOD / 2) clk = !clk;

  logic token_valid;
  slot_token_t token;
  logic chan_cmd_valid;
  chan_cmd_t chan_cmd;
  logic chan_cmd_ready;
  logic refill_req_valid;
  refill_req_t refill_req;
  logic refill_rsp_valid;
  refill_rsp_t refill_rsp;
  logic sec_req_valid;
  sec_req_t sec_req;
  logic ring_dump_valid;
  logic loop_dump_valid;
  logic bsync_dump_valid;
  dump_t dump;
  logic meas_valid;
  meas_t meas;
  chan_status_t [SLICES*CONTEXTS-1:0] chan_status;
  logic loss_valid;
  loss_t loss;
  logic ev_valid;
  event_t ev;
  logic start_ev_valid;
  event_t start_ev;
  logic late_start;
  logic rate_write_ready;
  logic sec_phase_ready;

  az_corr #(
      .NUM_SLICES        (SLICES),
      .CONTEXTS_PER_SLICE(CONTEXTS),
      .NUM_BANDS         (3)
  ) u_corr (
      .core_clk_i        (clk),
      .core_rst_ni       (rst_n),
      .token_valid_i     (token_valid),
      .token_i           (token),
      .epoch_number_i    ('0),
      .chan_cmd_valid_i  (chan_cmd_valid),
      .chan_cmd_i        (chan_cmd),
      .chan_cmd_number_i ('0),
      .chan_cmd_ready_o  (chan_cmd_ready),
      .rate_write_valid_i(1'b0),
      .rate_write_i      ('0),
      .rate_write_ready_o(rate_write_ready),
      .sec_phase_valid_i (1'b0),
      .sec_phase_i       ('0),
      .sec_phase_ready_o (sec_phase_ready),
      .refill_req_valid_o(refill_req_valid),
      .refill_req_o      (refill_req),
      .refill_req_ready_i(1'b1),
      .refill_rsp_valid_i(refill_rsp_valid),
      .refill_rsp_i      (refill_rsp),
      .refill_max_o      (),
      .refill_max_clear_i(1'b0),
      .sec_req_valid_o   (sec_req_valid),
      .sec_req_o         (sec_req),
      .sec_req_ready_i   (1'b1),
      .sec_rsp_valid_i   (1'b0),
      .sec_rsp_i         ('0),
      .loop_dump_valid_o (loop_dump_valid),
      .loop_dump_ready_i (1'b1),
      .bsync_dump_valid_o(bsync_dump_valid),
      .bsync_dump_ready_i(1'b1),
      .ring_dump_valid_o (ring_dump_valid),
      .ring_dump_ready_i (1'b1),
      .dump_o            (dump),
      .meas_valid_o      (meas_valid),
      .meas_o            (meas),
      .meas_ready_i      (1'b1),
      .chan_status_o     (chan_status),
      .loss_valid_o      (loss_valid),
      .loss_o            (loss),
      .dump_lost_status_i(1'b0),
      .ev_valid_o        (ev_valid),
      .ev_o              (ev),
      .ev_ready_i        (1'b1),
      .start_ev_valid_o  (start_ev_valid),
      .start_ev_o        (start_ev),
      .start_ev_ready_i  (1'b1),
      .late_start_o      (late_start)
  );

  // Answer every refill with an all-zero chip block two cycles later
  logic refill_pending_q;
  refill_req_t refill_q;

  always_ff @(posedge clk) begin
    refill_pending_q <= refill_req_valid;
    refill_q <= refill_req;
  end

  always_comb begin
    refill_rsp_valid = refill_pending_q;
    refill_rsp = '0;
    refill_rsp.channel = refill_q.channel;
    refill_rsp.gen = refill_q.gen;
    refill_rsp.half = refill_q.half;
  end

  // Play full-scale samples, one token every slot
  longint sample = 0;
  int unsigned phase = 0;

  always_ff @(posedge clk) begin
    token_valid <= 1'b0;
    if (rst_n) begin
      phase <= (phase == SLOT_CYCLES - 1) ? 0 : phase + 1;
      if (phase == 0) begin
        token_valid <= 1'b1;
        token.present <= 1'b1;
        token.gap <= 1'b0;
        token.epoch <= 1'b0;
        token.sample[0] <= '{i: -4'sd8, q: -4'sd8};
        token.sample[1] <= '{i: -4'sd8, q: -4'sd8};
        token.sample[2] <= '{i: -4'sd8, q: -4'sd8};
        token.count <= COUNT_W'(sample);
        sample <= sample + 1;
      end
    end
  end

  // Check every dump of channel 0
  int unsigned dumps = 0;

  always @(posedge clk) begin
    if (ring_dump_valid && dump.channel == 0) begin
      longint expected_end;
      expected_end = longint'(START) + longint'(dumps + 1) * DUMP_SAMPLES;
      $display("dump %0d of channel 0: end %0d, periods %0d, long %0d, prompt %0d %0d", dump.seq,
               dump.boundary_count, dump.periods, dump.flags.long_dump, dump.sums[TAP_PROMPT].i,
               dump.sums[TAP_PROMPT].q);
      if (dump.boundary_count != COUNT_W'(expected_end) || dump.periods != DUMP_PERIODS
          || dump.flags.short_dump || dump.flags.long_dump) begin
        $error("dump %0d framed wrongly", dumps);
        errors++;
      end
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        if (longint'(dump.sums[tap].i) != longint'(WIPED_I) * DUMP_SAMPLES
            || longint'(dump.sums[tap].q) != longint'(WIPED_Q) * DUMP_SAMPLES) begin
          $error("dump %0d tap %0d: sums %0d %0d, expected %0d %0d", dumps, tap, dump.sums[tap].i,
                 dump.sums[tap].q, longint'(WIPED_I) * DUMP_SAMPLES,
                 longint'(WIPED_Q) * DUMP_SAMPLES);
          errors++;
        end
      end
      dumps++;
    end
    if (loss_valid || late_start) begin
      $error("unexpected loss or late start");
      errors++;
    end
  end

  // Start channel 0 on chip 0 of a 1,023-chip code at 1/16 chip per sample
  initial begin
    chan_cmd_valid = 1'b0;
    chan_cmd = '0;

    // Assert the reset before the first clock edge, so that a random start sees an edge
    #(CORE_PERIOD / 4);
    rst_n = 1'b0;
    #(5 * CORE_PERIOD - CORE_PERIOD / 4);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    chan_cmd.op <= CHAN_OP_START;
    chan_cmd.channel <= '0;
    chan_cmd.gen <= 4'd1;
    chan_cmd.spacing <= 4'd15;
    chan_cmd.dump_periods <= DUMP_PERIODS_W'(DUMP_PERIODS);
    chan_cmd.length <= CHIP_W'(CODE_LENGTH);
    chan_cmd.code_rate <= 32'h1000_0000;
    chan_cmd.start_count <= START;
    chan_cmd_valid <= 1'b1;
    @(posedge clk);
    while (!chan_cmd_ready) @(posedge clk);
    chan_cmd_valid <= 1'b0;
    wait (dumps == 1);
    repeat (20) @(posedge clk);
    if (dumps != 1) begin
      $error("%0d dumps, expected one", dumps);
      errors++;
    end
    if (errors == 0) $display("PASS");
    $display("az_corr_fullscale_tb: %0d samples in one dump, %0d errors", DUMP_SAMPLES, errors);
    if (errors != 0) $fatal(1, "az_corr_fullscale_tb failed");
    $finish;
  end

endmodule
