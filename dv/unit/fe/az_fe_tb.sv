// Front-end and time base unit testbench

`timescale 1ps / 1ps

module az_fe_tb #(
    parameter int unsigned FE_OFFSET = 0,
    parameter logic [2:0] DC_ENABLE = 3'b000,
    parameter int unsigned FE_JITTER = 0
);
  import az_pkg::*;

  localparam int unsigned CORE_PERIOD = 1880;
  localparam int unsigned FE_PERIOD = 13 * CORE_PERIOD;
  localparam int unsigned SAMPLES = 3000;
  localparam int unsigned BANDS = 3;
  localparam int unsigned WORD_W = 8 * BANDS;

  int unsigned fe_offset = FE_OFFSET;
  logic [BANDS-1:0] dc_enable = DC_ENABLE;
  logic signed [15:0] dc_model[BANDS][2];

  logic core_clk = 1'b0;
  logic fe_clk = 1'b0;
  logic core_rst_n = 1'b1;
  logic fe_rst_n = 1'b1;
  logic fe_valid = 1'b0;
  logic [WORD_W-1:0] fe_sample = '0;
  logic time_mark = 1'b0;

  logic slot_start;
  logic [SLOT_PHASE_W-1:0] slot_phase;
  fe_slot_t slot;
  logic running;
  logic fe_in_reset;
  logic gap;
  logic discontinuity;
  logic [COUNT_W-1:0] sample_count;
  logic token_valid;
  slot_token_t token;
  logic pps;
  logic pps_cfg_valid = 1'b0;
  pps_cfg_t pps_cfg = '0;
  logic epoch_cfg_valid = 1'b0;
  epoch_cfg_t epoch_cfg = '0;
  logic [EPOCH_NUMBER_W-1:0] epoch_number;
  logic [NUM_BANDS_MAX-1:0][15:0] dc;

  // Drive the clocks with a programmable phase between them
  initial begin
    dc_model = '{default: '0};
    forever #(CORE_PERIOD / 2) core_clk = !core_clk;
  end

  // Move each front-end rising edge by up to FE_JITTER ps around its nominal time
  initial begin
    longint nominal;
    longint wait_ps;
    int shift;
    int jitter;
    jitter  = int'(FE_JITTER);
    nominal = longint'(fe_offset) + longint'(FE_PERIOD);
    forever begin
      shift = 0;
      if (jitter != 0) begin
        shift = int'($urandom_range(2 * FE_JITTER, 0));
        shift = shift - jitter;
      end
      wait_ps = nominal + longint'(shift) - longint'($time);
      #(wait_ps);
      fe_clk = 1'b1;
      #(FE_PERIOD / 2);
      fe_clk = 1'b0;
      nominal += longint'(FE_PERIOD);
    end
  end


  az_fe #(
      .NUM_BANDS(BANDS)
  ) u_fe (
      .fe_clk_i        (fe_clk),
      .fe_rst_ni       (fe_rst_n),
      .fe_valid_i      (fe_valid),
      .fe_sample_i     (fe_sample),
      .core_clk_i      (core_clk),
      .core_rst_ni     (core_rst_n),
      .dc_enable_i     (dc_enable),
      .agc_log2_i      (4'd8),
      .sample_count_i  (sample_count),
      .slot_start_o    (slot_start),
      .slot_phase_o    (slot_phase),
      .slot_o          (slot),
      .running_o       (running),
      .fe_in_reset_o   (fe_in_reset),
      .gap_o           (gap),
      .discontinuity_o (discontinuity),
      .agc_mag_o       (),
      .agc_sat_o       (),
      .dc_o            (dc),
      .ev_valid_o      (),
      .ev_o            (),
      .ev_ready_i      (1'b1),
      .capture_valid_i (1'b0),
      .capture_i       ('0),
      .capture_ready_o (),
      .snap_valid_o    (),
      .snap_sample_o   (),
      .snap_first_o    (),
      .snap_count_o    ()
  );

  az_time u_time (
      .core_clk_i       (core_clk),
      .core_rst_ni      (core_rst_n),
      .slot_start_i     (slot_start),
      .slot_phase_i     (slot_phase),
      .slot_i           (slot),
      .fe_in_reset_i    (fe_in_reset),
      .token_valid_o    (token_valid),
      .token_o          (token),
      .epoch_number_o   (epoch_number),
      .epoch_cfg_valid_i(epoch_cfg_valid),
      .epoch_cfg_i      (epoch_cfg),
      .pps_cfg_valid_i  (pps_cfg_valid),
      .pps_cfg_i        (pps_cfg),
      .time_mark_i      (time_mark),
      .pps_o            (pps),
      .sample_count_o   (sample_count),
      .epoch_count_o    (),
      .time_mark_count_o(),
      .time_mark_phase_o(),
      .pps_irq_o        (),
      .time_mark_irq_o  (),
      .ev_valid_o       (),
      .ev_o             (),
      .ev_ready_i       (1'b1)
  );

  // Record what each front-end edge presented and when
  logic [WORD_W:0] sent_word[SAMPLES];
  longint sent_time[SAMPLES];
  int unsigned sent = 0;
  int unsigned received = 0;
  int unsigned skipped = 0;
  int unsigned gaps_sent = 0;
  int unsigned gaps_seen = 0;
  int unsigned errors = 0;
  longint first_delay = -1;
  longint pps_expected = -1;
  logic dc_followed = 1'b1;
  int unsigned dc_checks = 0;

  always @(posedge fe_clk) begin
    if (fe_rst_n && sent < SAMPLES) begin
      sent_word[sent] = {fe_valid, fe_valid ? fe_sample : WORD_W'(0)};
      sent_time[sent] = $time;
      if (!fe_valid) gaps_sent++;
      sent++;
    end
    fe_valid  <= ($urandom % 16) != 0;

    // Keep I of bands 0 and 2 at or above zero, so that their DC estimates move
    fe_sample <= {4'($urandom), 1'b0, 3'($urandom), 12'($urandom), 1'b0, 3'($urandom)};
  end

  // Apply the specified DC removal to a sent word
  function automatic logic [WORD_W:0] remove_dc(logic [WORD_W:0] word);
    logic [WORD_W:0] cleaned = word;
    if (!word[WORD_W]) return word;
    for (int band = 0; band < int'(BANDS); band++) begin
      for (int part = 0; part < 2; part++) begin
        int raw;
        int estimate;
        int value;
        raw = $signed(word[8*band+4*part+:4]);
        estimate = dc_model[band][part] >>> 11;
        if (dc_enable[band]) begin
          value = raw - estimate;
          value = value > 7 ? 7 : (value < -8 ? -8 : value);
          cleaned[8*band+4*part+:4] = 4'(value);
          dc_model[band][part] = 16'(dc_model[band][part] + raw - estimate);
        end
      end
    end
    return cleaned;
  endfunction

  // Give the DC estimates that the model holds, zero for a band that the build lacks
  function automatic logic [15:0] dc_expected(int band);
    if (band >= int'(BANDS)) return '0;
    return {8'(dc_model[band][1] >>> 11), 8'(dc_model[band][0] >>> 11)};
  endfunction

  // Check every slot against the recorded samples
  always @(posedge core_clk) begin
    // Stop following the DC estimates at the first slot past the recorded samples
    if (slot_start && received >= sent) dc_followed = 1'b0;

    // Sampled at the edge that ends the slot's first cycle
    if (slot_start && received < sent) begin
      longint delay;
      longint slot_time;
      slot_time = $time - CORE_PERIOD;

      // Find the first slot's sample by its edge time, since samples before the reset ends are dropped
      if (first_delay < 0) begin
        for (int index = 0; index < int'(sent); index++) begin
          if (slot_time - sent_time[index] > 42 * CORE_PERIOD - FE_JITTER
              && slot_time - sent_time[index] <= 43 * CORE_PERIOD + FE_JITTER) begin
            received = index;
            skipped  = index;
          end
        end
      end
      delay = slot_time - sent_time[received];
      if ({!slot.gap, slot.sample} != remove_dc(sent_word[received])) begin
        $error("sample %0d: got %h, sent %h", received, {!slot.gap, slot.sample},
               sent_word[received]);
        errors++;
      end
      if (delay <= 42 * CORE_PERIOD - FE_JITTER || delay > 43 * CORE_PERIOD + FE_JITTER) begin
        $error("sample %0d: slot starts %0d ps after its edge", received, delay);
        errors++;
      end
      if (first_delay < 0) first_delay = delay;
      if (delay > first_delay + 2 * FE_JITTER || delay + 2 * FE_JITTER < first_delay) begin
        $error("sample %0d: delay %0d ps changed from %0d ps", received, delay, first_delay);
        errors++;
      end
      if (received - skipped == 200) pps_expected = slot_time + 6 * CORE_PERIOD;
      if (slot.gap) gaps_seen++;
      received++;
    end
    if (token_valid && token.count < 64'(sent - skipped)
        && token.count != 64'(received - 1 - skipped)) begin
      $error("token count %0d for sample %0d", token.count, received - 1 - skipped);
      errors++;
    end
    if (discontinuity) begin
      $error("unexpected discontinuity");
      errors++;
    end

    // Compare every band's DC estimate with the model, in every cycle out of reset
    if (core_rst_n && dc_followed) begin
      for (int band = 0; band < int'(NUM_BANDS_MAX); band++) begin
        if (dc[band] !== dc_expected(band)) begin
          $error("sample %0d: band %0d DC estimate %h, expected %h", received, band, dc[band],
                 dc_expected(band));
          errors++;
        end
      end
      dc_checks++;
    end
  end

  function automatic int unsigned skipped_gaps();
    int unsigned count = 0;
    for (int index = 0; index < int'(skipped); index++) count += !sent_word[index][WORD_W];
    return count;
  endfunction

  // Check the PPS edge against the slot of its sample. Edges count from the first reset on,
  // because the output may start high.
  longint pps_seen = -1;
  logic pps_armed = 1'b0;
  always @(posedge pps) if (pps_seen < 0 && pps_armed) pps_seen = $time;

  // Assert both resets before the first clock edge, so that a random start sees an edge
  initial begin
    #(CORE_PERIOD / 4);
    core_rst_n = 1'b0;
    fe_rst_n   = 1'b0;
    pps_armed  = 1'b1;
    #(5 * FE_PERIOD + 700 - CORE_PERIOD / 4);
    fe_rst_n = 1'b1;
    #(3 * CORE_PERIOD);
    core_rst_n = 1'b1;
    @(posedge core_clk);
    pps_cfg = '{valid: 1'b1, first: 64'd200, phase: 4'd5, period: 32'd1000, width: 16'd10};
    pps_cfg_valid <= 1'b1;
    @(posedge core_clk);
    pps_cfg_valid <= 1'b0;
    wait (sent == SAMPLES);
    #(100 * FE_PERIOD);
    if (received < SAMPLES - 8) begin
      $error("only %0d of %0d samples reached a slot", received, sent);
      errors++;
    end
    if (gaps_seen + 8 < gaps_sent - skipped_gaps() || gaps_seen > gaps_sent) begin
      $error("%0d gaps seen, %0d sent", gaps_seen, gaps_sent);
      errors++;
    end
    if (dc_checks < 13 * (SAMPLES - 8)) begin
      $error("DC estimates checked in only %0d cycles", dc_checks);
      errors++;
    end
    if (pps_seen != pps_expected) begin
      $error("PPS rose at %0d ps, expected %0d ps", pps_seen, pps_expected);
      errors++;
    end
    if (errors == 0) $display("PASS");
    $display("az_fe_tb offset %0d: %0d samples, delay %0d ps, %0d gaps, %0d errors", fe_offset,
             received, first_delay, gaps_seen, errors);
    $display("az_fe_tb DC estimates: %h %h %h, checked in %0d cycles", dc[0], dc[1], dc[2],
             dc_checks);
    if (errors != 0) $fatal(1, "az_fe_tb failed");
    $finish;
  end

endmodule
