// Front-end sample input and slot sequencer

`include "az_assert.svh"

module az_fe
  import az_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3
) (
    input  logic                                    fe_clk_i,
    input  logic                                    fe_rst_ni,
    input  logic                                    fe_valid_i,
    input  logic          [  NUM_BANDS*8-1:0]       fe_sample_i,
    input  logic                                    core_clk_i,
    input  logic                                    core_rst_ni,
    input  logic          [NUM_BANDS_MAX-1:0]       dc_enable_i,
    input  logic          [              3:0]       agc_log2_i,
    input  logic          [      COUNT_W-1:0]       sample_count_i,
    output logic                                    slot_start_o,
    output logic          [ SLOT_PHASE_W-1:0]       slot_phase_o,
    output fe_slot_t                                slot_o,
    output logic                                    running_o,
    output logic                                    fe_in_reset_o,
    output logic                                    gap_o,
    output logic                                    discontinuity_o,
    output logic          [NUM_BANDS_MAX-1:0][31:0] agc_mag_o,
    output logic          [NUM_BANDS_MAX-1:0][31:0] agc_sat_o,
    output logic          [NUM_BANDS_MAX-1:0][15:0] dc_o,
    output logic                                    ev_valid_o,
    output event_t                                  ev_o,
    input  logic                                    ev_ready_i,
    input  logic                                    capture_valid_i,
    input  snap_capture_t                           capture_i,
    output logic                                    capture_ready_o,
    output logic                                    capture_abort_o,
    output logic                                    capture_discontinuity_o,
    output logic          [             31:0]       snap_invalid_o,
    output logic                                    snap_valid_o,
    output sample_t                                 snap_sample_o,
    output logic                                    snap_first_o,
    output logic          [      COUNT_W-1:0]       snap_count_o
);

  localparam int unsigned LEVEL_W = FE_FIFO_DEPTH_LOG2 + 1;
  localparam logic [SLOT_PHASE_W-1:0] LAST_PHASE = SLOT_PHASE_W'(SLOT_CYCLES - 1);
  localparam int unsigned DC_W = 16;
  localparam int unsigned DC_SHIFT = 11;
  localparam int unsigned AGC_COUNT_W = 16;
  localparam int unsigned AGC_SUM_W = 21;
  localparam int unsigned PRODUCT_W = SAMPLE_W + CARRIER_TABLE_W;
  localparam int unsigned ROTATED_W = PRODUCT_W + 1;
  localparam int unsigned GROUP_SUM_W = ROTATED_W + 3;
  localparam int unsigned SNAP_SHIFT = 5;
  localparam int unsigned SNAP_ROUND = 1 << (SNAP_SHIFT - 1);
  localparam int unsigned MS_INPUTS = SNAPSHOT_MS_SAMPLES * DECIMATION;
  localparam int unsigned INPUTS_W = $clog2(ACQ_MAX_MS * MS_INPUTS + 1);
  localparam int unsigned HALF_COUNT_W = COUNT_W / 2;
  localparam int unsigned HALF_PHASE_W = PHASE_W / 2;
  localparam int unsigned GROUP_W = $clog2(DECIMATION);
  localparam int unsigned CAUSE_W = 3;
  localparam int unsigned CAUSE_FE_RESET = 0;
  localparam int unsigned CAUSE_EMPTY = 1;
  localparam int unsigned CAUSE_FULL = 2;

  typedef struct packed {
    logic     lost_before;
    fe_word_t word;
  } fe_entry_t;

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_FLUSH,
    SEQ_ALIGN,
    SEQ_RUN
  } seq_state_e;

  // Front-end side
  logic fe_rst_n;
  logic fe_full;
  logic [LEVEL_W-1:0] fe_level;
  logic fe_lost_q;
  fe_entry_t fe_entry;
  fe_word_t fe_word;

  az_reset_sync u_fe_reset_sync (
      .clk_i (fe_clk_i),
      .rst_ni(fe_rst_ni),
      .rst_no(fe_rst_n)
  );

  // Pack every band, zero for a band that the build lacks
  always_comb begin
    fe_word = '0;
    fe_word.valid = fe_valid_i;
    for (int band = 0; band < int'(NUM_BANDS); band++) begin
      if (fe_valid_i) begin
        fe_word.sample[band] = fe_sample_i[band*8+:8];
      end
    end
  end

  assign fe_entry = '{lost_before: fe_lost_q, word: fe_word};

  // Remember a push refused by a full FIFO. The full flag is also high while either side of the
  // FIFO is held in reset, with the level at 0, so only a full level marks, and a reset of either
  // domain clears a mark that no sample has taken yet. The level never exceeds the depth, so its
  // top bit alone means full.
  always_ff @(posedge fe_clk_i or negedge fe_rst_n) begin
    if (!fe_rst_n) begin
      fe_lost_q <= 1'b0;
    end else begin
      fe_lost_q <= fe_full && fe_level[LEVEL_W-1];
    end
  end

  // Cross into the core clock. Each side of the FIFO takes its own domain's synchronized reset
  // and sees the other one through a handshake, so the front-end reset reaches the core only at
  // core clock edges.
  logic core_pop;
  fe_entry_t core_entry;
  logic core_empty;
  logic [LEVEL_W-1:0] core_level;

  az_async_fifo #(
      .WIDTH     ($bits(fe_entry_t)),
      .DEPTH_LOG2(FE_FIFO_DEPTH_LOG2)
  ) u_fifo (
      .wr_clk_i         (fe_clk_i),
      .wr_rst_ni        (fe_rst_n),
      .wr_push_i        (!fe_full),
      .wr_data_i        (fe_entry),
      .wr_full_o        (fe_full),
      .wr_level_o       (fe_level),
      .rd_clk_i         (core_clk_i),
      .rd_rst_ni        (core_rst_ni),
      .rd_pop_i         (core_pop),
      .rd_data_o        (core_entry),
      .rd_empty_o       (core_empty),
      .rd_level_o       (core_level),
      .rd_writer_reset_o(fe_in_reset_o)
  );

  // Slot sequencer
  seq_state_e state_q;
  seq_state_e state_d;
  logic [SLOT_PHASE_W-1:0] phase_q;
  logic [SLOT_PHASE_W-1:0] phase_d;
  logic slot_due;
  logic ran_q;
  logic ran_d;
  logic discontinuity;
  logic [CAUSE_W-1:0] discontinuity_cause;

  assign slot_due = (state_q == SEQ_ALIGN && core_level >= LEVEL_W'(FE_START_LEVEL))
      || (state_q == SEQ_RUN && phase_q == LAST_PHASE);

  always_comb begin
    state_d = state_q;
    phase_d = phase_q;
    ran_d = ran_q;
    core_pop = 1'b0;
    discontinuity = 1'b0;
    discontinuity_cause = '0;

    unique case (state_q)
      SEQ_IDLE: begin
        if (!fe_in_reset_o) begin
          state_d = SEQ_FLUSH;
        end
      end

      SEQ_FLUSH: begin
        core_pop = !core_empty;
        if (core_empty) begin
          state_d = SEQ_ALIGN;
        end
      end

      SEQ_ALIGN: begin
        if (slot_due) begin
          state_d  = SEQ_RUN;
          phase_d  = '0;
          core_pop = 1'b1;
        end
      end

      SEQ_RUN: begin
        phase_d = (phase_q == LAST_PHASE) ? '0 : phase_q + 1'b1;
        if (slot_due) begin
          ran_d = 1'b1;
          if (core_empty) begin
            state_d = SEQ_FLUSH;
            discontinuity = 1'b1;
            discontinuity_cause[CAUSE_EMPTY] = 1'b1;
          end else begin
            core_pop = 1'b1;
            if (core_entry.lost_before) begin
              state_d = SEQ_FLUSH;
              discontinuity = 1'b1;
              discontinuity_cause[CAUSE_FULL] = 1'b1;
            end
          end
        end
      end

    endcase

    // Stop at once on a front-end reset and report it when samples return
    if (fe_in_reset_o) begin
      state_d = SEQ_IDLE;
      phase_d = '0;
      core_pop = 1'b0;
      discontinuity = 1'b0;
      discontinuity_cause = '0;
    end else if (state_q == SEQ_IDLE && ran_q) begin
      discontinuity = 1'b1;
      discontinuity_cause[CAUSE_FE_RESET] = 1'b1;
    end
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      state_q <= SEQ_IDLE;
      phase_q <= '0;
      ran_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      phase_q <= phase_d;
      ran_q   <= ran_d;
    end
  end

  // DC removal per band and component
  typedef logic signed [DC_W-1:0] dc_acc_t;
  typedef logic signed [SAMPLE_W:0] dc_estimate_t;

  dc_acc_t dc_acc_q[NUM_BANDS][2];
  dc_acc_t dc_acc_d[NUM_BANDS][2];
  dc_estimate_t dc_estimate[NUM_BANDS][2];
  sample_t [NUM_BANDS_MAX-1:0] cleaned;
  logic slot_take;
  logic slot_present;

  // Discard the sample marked by a refused push, whose slot start only realigns the sequencer
  assign slot_take = core_pop && (state_q != SEQ_FLUSH);
  assign slot_present = slot_take && !core_empty && !(state_q == SEQ_RUN && core_entry.lost_before);

  function automatic logic signed [SAMPLE_W-1:0] saturate(logic signed [SAMPLE_W+1:0] value);
    if (value > 7) begin
      return SAMPLE_W'(7);
    end else if (value < -8) begin
      return SAMPLE_W'(-8);
    end
    return value[SAMPLE_W-1:0];
  endfunction

  always_comb begin
    dc_acc_d = dc_acc_q;
    cleaned  = core_entry.word.sample;
    for (int band = 0; band < int'(NUM_BANDS); band++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [SAMPLE_W-1:0] raw;
        raw = (part == 0) ? core_entry.word.sample[band].i : core_entry.word.sample[band].q;
        dc_estimate[band][part] = dc_estimate_t'(dc_acc_q[band][part] >>> DC_SHIFT);
        if (dc_enable_i[band] && core_entry.word.valid) begin
          if (part == 0) begin
            cleaned[band].i =
                saturate((SAMPLE_W + 2)'(raw) - (SAMPLE_W + 2)'(dc_estimate[band][part]));
          end else begin
            cleaned[band].q =
                saturate((SAMPLE_W + 2)'(raw) - (SAMPLE_W + 2)'(dc_estimate[band][part]));
          end
          dc_acc_d[band][part] = dc_acc_q[band][part] + DC_W'(raw) - DC_W'(dc_estimate[band][part]);
        end
      end
    end
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      dc_acc_q <= '{default: '0};
    end else if (slot_present) begin
      dc_acc_q <= dc_acc_d;
    end
  end

  // Register the slot
  logic slot_start_q;
  fe_slot_t slot_q;
  logic gap_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      slot_start_q <= 1'b0;
      slot_q       <= '0;
      gap_q        <= 1'b0;
    end else begin
      slot_start_q <= slot_present;
      gap_q        <= slot_present && !core_entry.word.valid;
      if (slot_present) begin
        slot_q.present <= 1'b1;
        slot_q.gap     <= !core_entry.word.valid;
        slot_q.sample  <= cleaned;
      end
    end
  end

  assign slot_start_o = slot_start_q;
  assign slot_o = slot_q;
  assign slot_phase_o = phase_q;
  assign running_o = (state_q == SEQ_RUN);
  assign gap_o = gap_q;

  // Keep AGC statistics over windows of valid samples
  logic [NUM_BANDS-1:0][AGC_COUNT_W-1:0] agc_count_q;
  logic [NUM_BANDS-1:0][AGC_SUM_W-1:0] agc_mag_sum_q;
  logic [NUM_BANDS-1:0][AGC_SUM_W-1:0] agc_sat_sum_q;
  logic [NUM_BANDS-1:0][AGC_SUM_W-1:0] agc_mag_q;
  logic [NUM_BANDS-1:0][AGC_SUM_W-1:0] agc_sat_q;
  logic [AGC_COUNT_W-1:0] agc_last;

  assign agc_last = AGC_COUNT_W'((32'd1 << agc_log2_i) - 1);

  function automatic logic [SAMPLE_W:0] magnitude(logic signed [SAMPLE_W-1:0] value);
    return value[SAMPLE_W-1] ? (SAMPLE_W + 1)'(-value) : (SAMPLE_W + 1)'(value);
  endfunction

  function automatic logic is_saturated(logic signed [SAMPLE_W-1:0] value);
    return (value == SAMPLE_W'(7)) || (value == SAMPLE_W'(-8));
  endfunction

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      agc_count_q   <= '0;
      agc_mag_sum_q <= '0;
      agc_sat_sum_q <= '0;
      agc_mag_q     <= '0;
      agc_sat_q     <= '0;
    end else if (slot_start_q && !slot_q.gap) begin
      for (int band = 0; band < int'(NUM_BANDS); band++) begin
        logic [AGC_SUM_W-1:0] mag_sum;
        logic [AGC_SUM_W-1:0] sat_sum;
        mag_sum = agc_mag_sum_q[band] + AGC_SUM_W'(magnitude(slot_q.sample[band].i)) +
            AGC_SUM_W'(magnitude(slot_q.sample[band].q));
        sat_sum = agc_sat_sum_q[band] + AGC_SUM_W'(is_saturated(slot_q.sample[band].i)) +
            AGC_SUM_W'(is_saturated(slot_q.sample[band].q));
        if (agc_count_q[band] >= agc_last) begin
          agc_count_q[band]   <= '0;
          agc_mag_sum_q[band] <= '0;
          agc_sat_sum_q[band] <= '0;
          agc_mag_q[band]     <= mag_sum;
          agc_sat_q[band]     <= sat_sum;
        end else begin
          agc_count_q[band]   <= agc_count_q[band] + 1'b1;
          agc_mag_sum_q[band] <= mag_sum;
          agc_sat_sum_q[band] <= sat_sum;
        end
      end
    end
  end

  // Show the statistics, zero for a band that the build lacks
  for (genvar band = 0; band < NUM_BANDS_MAX; band++) begin : gen_statistics
    if (band < NUM_BANDS) begin : gen_present
      assign agc_mag_o[band] = 32'(agc_mag_q[band]);
      assign agc_sat_o[band] = 32'(agc_sat_q[band]);
      assign dc_o[band] = {8'(signed'(dc_estimate[band][1])), 8'(signed'(dc_estimate[band][0]))};
    end else begin : gen_absent
      assign agc_mag_o[band] = '0;
      assign agc_sat_o[band] = '0;
      assign dc_o[band] = '0;
    end
  end

  // Report discontinuities
  logic discontinuity_q;
  logic [CAUSE_W-1:0] discontinuity_cause_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      discontinuity_q       <= 1'b0;
      discontinuity_cause_q <= '0;
    end else begin
      discontinuity_q       <= discontinuity;
      discontinuity_cause_q <= discontinuity_cause;
    end
  end

  assign discontinuity_o = discontinuity_q;
  assign ev_valid_o = discontinuity_q;

  always_comb begin
    ev_o = '0;
    ev_o.event_type = EV_SAMPLE_DISCONTINUITY;
    ev_o.word1 = 32'(discontinuity_cause_q);
    ev_o.words23 = sample_count_i;
  end

  // Snapshot capture
  typedef enum logic [1:0] {
    CAPTURE_IDLE,
    CAPTURE_ARMED,
    CAPTURE_RUN
  } capture_state_e;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [ROTATED_W-1:0] rotated_t;
  typedef logic signed [GROUP_SUM_W-1:0] group_sum_t;

  function automatic logic signed [SAMPLE_W-1:0] snap_round(group_sum_t sum);
    group_sum_t scaled;
    scaled = (sum + group_sum_t'(SNAP_ROUND)) >>> SNAP_SHIFT;
    if (scaled > group_sum_t'(7)) begin
      return SAMPLE_W'(7);
    end else if (scaled < -group_sum_t'(8)) begin
      return SAMPLE_W'(-8);
    end
    return scaled[SAMPLE_W-1:0];
  endfunction

  capture_state_e capture_state_q;
  snap_capture_t request_q;
  logic capture_open_q;
  logic [INPUTS_W-1:0] inputs_left_q;
  logic [PHASE_W-1:0] lo_phase_q;
  logic [PHASE_W-1:0] lo_next_q;
  logic [COUNT_W-1:0] first_count_q;
  logic first_pending_q;

  assign capture_ready_o = capture_open_q && capture_state_q == CAPTURE_IDLE;

  // End a requested capture on a front-end reset or a lost sample, unless its last input has
  // been taken. The discontinuity raised as the front end leaves reset is left out, because every
  // capture pending during the reset has already ended.
  logic capture_pending;
  logic capture_taken;
  logic reset_abort;
  logic discontinuity_abort;
  logic capture_abort;
  logic capture_abort_q;
  logic discontinuity_abort_q;

  assign capture_pending = (capture_state_q != CAPTURE_IDLE);
  assign capture_taken = capture_valid_i && capture_ready_o;

  // Abort a request taken while the reset is seen in that same cycle, because the reset can end
  // there, before the armed capture would see it
  assign reset_abort = fe_in_reset_o && (capture_pending || capture_taken);
  assign discontinuity_abort = discontinuity_q
      && (discontinuity_cause_q[CAUSE_FULL:CAUSE_EMPTY] != '0) && capture_pending;
  assign capture_abort = reset_abort || discontinuity_abort;

  // Take the slot's sample once the time base has counted it
  logic seen_q;
  logic s1_valid_q;
  sample_t s1_sample_q;
  logic s1_invalid_q;
  logic [COUNT_W-1:0] s1_count_q;
  sample_t [(1 << BAND_W)-1:0] band_sample;

  // Give every band code a sample, zero for a band that the build lacks
  always_comb begin
    band_sample = '0;
    for (int band = 0; band < int'(NUM_BANDS); band++) begin
      band_sample[band] = slot_q.sample[band];
    end
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      seen_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s1_sample_q <= '0;
      s1_invalid_q <= 1'b0;
      s1_count_q <= '0;
    end else begin
      seen_q <= slot_start_q;
      s1_valid_q <= seen_q && capture_state_q != CAPTURE_IDLE;
      if (seen_q) begin
        s1_sample_q  <= band_sample[request_q.band];
        s1_invalid_q <= slot_q.gap;
        s1_count_q   <= sample_count_i;
      end
    end
  end

  // Compare the count with the start, each half in parallel
  logic s2_valid_q;
  sample_t s2_sample_q;
  logic s2_invalid_q;
  logic [COUNT_W-1:0] s2_count_q;
  logic s2_high_above_q;
  logic s2_high_equal_q;
  logic s2_low_reached_q;
  logic s2_started;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_sample_q <= '0;
      s2_invalid_q <= 1'b0;
      s2_count_q <= '0;
      s2_high_above_q <= 1'b0;
      s2_high_equal_q <= 1'b0;
      s2_low_reached_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_sample_q <= s1_sample_q;
        s2_invalid_q <= s1_invalid_q;
        s2_count_q <= s1_count_q;
        s2_high_above_q <= s1_count_q[COUNT_W-1:HALF_COUNT_W]
            > request_q.start_count[COUNT_W-1:HALF_COUNT_W];
        s2_high_equal_q <= s1_count_q[COUNT_W-1:HALF_COUNT_W]
            == request_q.start_count[COUNT_W-1:HALF_COUNT_W];
        s2_low_reached_q <= s1_count_q[HALF_COUNT_W-1:0] >= request_q.start_count[HALF_COUNT_W-1:0];
      end
    end
  end

  assign s2_started = s2_high_above_q || (s2_high_equal_q && s2_low_reached_q);

  // Run the capture and its LO, one input sample per slot
  logic s3_valid_q;
  sample_t s3_sample_q;
  logic [2:0] s3_index_q;
  logic [INPUTS_W-1:0] invalid_q;
  logic take;

  assign take = s2_valid_q && (capture_state_q == CAPTURE_RUN
      || (capture_state_q == CAPTURE_ARMED && s2_started));

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      capture_state_q <= CAPTURE_IDLE;
      capture_open_q <= 1'b0;
      request_q <= '0;
      inputs_left_q <= '0;
      lo_phase_q <= '0;
      first_count_q <= '0;
      first_pending_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s3_sample_q <= '0;
      s3_index_q <= '0;
      invalid_q <= '0;
      capture_abort_q <= 1'b0;
      discontinuity_abort_q <= 1'b0;
    end else begin
      capture_open_q <= 1'b1;
      capture_abort_q <= capture_abort;
      discontinuity_abort_q <= discontinuity_abort && !reset_abort;
      s3_valid_q <= take;
      if (capture_taken) begin
        capture_state_q <= CAPTURE_ARMED;
        request_q <= capture_i;
        inputs_left_q <= INPUTS_W'(capture_i.ms) * INPUTS_W'(MS_INPUTS);
      end
      if (take) begin
        s3_sample_q   <= s2_sample_q;
        inputs_left_q <= inputs_left_q - 1'b1;
        if (capture_state_q == CAPTURE_ARMED) begin
          capture_state_q <= CAPTURE_RUN;
          first_count_q <= s2_count_q;
          first_pending_q <= 1'b1;
          s3_index_q <= '0;
          lo_phase_q <= request_q.lo_rate;
          invalid_q <= INPUTS_W'(s2_invalid_q);
        end else begin
          s3_index_q <= lo_phase_q[PHASE_W-1-:3];
          lo_phase_q <= lo_next_q;
          invalid_q  <= invalid_q + INPUTS_W'(s2_invalid_q);
        end
        if (inputs_left_q == INPUTS_W'(1)) begin
          capture_state_q <= CAPTURE_IDLE;
        end
      end
      if (snap_valid_o) begin
        first_pending_q <= 1'b0;
      end

      // Drop the capture and the samples still in flight
      if (capture_abort) begin
        capture_state_q <= CAPTURE_IDLE;
        first_pending_q <= 1'b0;
        s3_valid_q <= 1'b0;
      end
    end
  end

  assign capture_abort_o = capture_abort_q;
  assign capture_discontinuity_o = discontinuity_abort_q;
  assign snap_invalid_o = 32'(invalid_q);

  // Add the LO rate over two stages, low half with its carry first; samples are 13 cycles apart,
  // so the sum is ready long before the next sample needs it
  logic [HALF_PHASE_W:0] lo_low_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      lo_low_q  <= '0;
      lo_next_q <= '0;
    end else begin
      lo_low_q <= (HALF_PHASE_W + 1)'(lo_phase_q[HALF_PHASE_W-1:0])
          + (HALF_PHASE_W + 1)'(request_q.lo_rate[HALF_PHASE_W-1:0]);
      lo_next_q[HALF_PHASE_W-1:0] <= lo_low_q[HALF_PHASE_W-1:0];
      lo_next_q[PHASE_W-1:HALF_PHASE_W] <= lo_phase_q[PHASE_W-1:HALF_PHASE_W]
          + request_q.lo_rate[PHASE_W-1:HALF_PHASE_W] + HALF_PHASE_W'(lo_low_q[HALF_PHASE_W]);
    end
  end

  // Multiply by the carrier table
  logic s4_valid_q;
  product_t s4_i_cos_q;
  product_t s4_q_sin_q;
  product_t s4_q_cos_q;
  product_t s4_i_sin_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_i_cos_q <= '0;
      s4_q_sin_q <= '0;
      s4_q_cos_q <= '0;
      s4_i_sin_q <= '0;
    end else begin
      s4_valid_q <= s3_valid_q && !capture_abort;
      if (s3_valid_q) begin
        s4_i_cos_q <= product_t'(s3_sample_q.i) * product_t'(carrier_cos(s3_index_q));
        s4_q_sin_q <= product_t'(s3_sample_q.q) * product_t'(carrier_sin(s3_index_q));
        s4_q_cos_q <= product_t'(s3_sample_q.q) * product_t'(carrier_cos(s3_index_q));
        s4_i_sin_q <= product_t'(s3_sample_q.i) * product_t'(carrier_sin(s3_index_q));
      end
    end
  end

  // Rotate
  logic s5_valid_q;
  rotated_t s5_i_q;
  rotated_t s5_q_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_i_q <= '0;
      s5_q_q <= '0;
    end else begin
      s5_valid_q <= s4_valid_q && !capture_abort;
      if (s4_valid_q) begin
        s5_i_q <= rotated_t'(s4_i_cos_q) + rotated_t'(s4_q_sin_q);
        s5_q_q <= rotated_t'(s4_q_cos_q) - rotated_t'(s4_i_sin_q);
      end
    end
  end

  // Sum groups of five input samples
  logic [GROUP_W-1:0] group_q;
  group_sum_t sum_i_q;
  group_sum_t sum_q_q;
  logic sum_valid_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      group_q <= '0;
      sum_i_q <= '0;
      sum_q_q <= '0;
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= s5_valid_q && group_q == GROUP_W'(DECIMATION - 1) && !capture_abort;
      if (s5_valid_q) begin
        group_q <= (group_q == GROUP_W'(DECIMATION - 1)) ? '0 : group_q + 1'b1;
        sum_i_q <= ((group_q == '0) ? '0 : sum_i_q) + group_sum_t'(s5_i_q);
        sum_q_q <= ((group_q == '0) ? '0 : sum_q_q) + group_sum_t'(s5_q_q);
      end
      if (capture_abort) begin
        group_q <= '0;
      end
    end
  end

  // Round and saturate the snapshot sample
  logic snap_valid_q;
  sample_t snap_sample_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      snap_valid_q  <= 1'b0;
      snap_sample_q <= '0;
    end else begin
      snap_valid_q <= sum_valid_q && !capture_abort;
      if (sum_valid_q) begin
        snap_sample_q.i <= snap_round(sum_i_q);
        snap_sample_q.q <= snap_round(sum_q_q);
      end
    end
  end

  assign snap_valid_o  = snap_valid_q;
  assign snap_sample_o = snap_sample_q;
  assign snap_first_o  = snap_valid_q && first_pending_q;
  assign snap_count_o  = first_count_q;

  `AZ_ASSERT(
      slot_every_thirteen_cycles, core_clk_i, core_rst_ni,
      slot_start_q |-> ##1 (!slot_start_q [* (SLOT_CYCLES - 1)]) ##1
             (slot_start_q || !running_o || fe_in_reset_o || discontinuity_q))

  `AZ_ASSERT(slot_on_phase_zero, core_clk_i, core_rst_ni, slot_start_q |-> phase_q == '0)

  `AZ_ASSERT(phase_in_range, core_clk_i, core_rst_ni, phase_q <= LAST_PHASE)

  `AZ_ASSERT(pop_only_when_present, core_clk_i, core_rst_ni, core_pop |-> !core_empty)

  `AZ_COVER(discontinuity_seen, core_clk_i, core_rst_ni, discontinuity_q)

  `AZ_ASSERT(first_run_starts_unmarked, core_clk_i, core_rst_ni,
             state_q == SEQ_ALIGN && core_pop && !ran_q |-> !core_entry.lost_before)

  `AZ_ASSERT(capture_request_held, core_clk_i, core_rst_ni,
             capture_valid_i && !capture_ready_o |=> capture_valid_i && $stable(capture_i))

  // A request taken while the reset is seen aborts and drops the samples still in the pipeline,
  // so it must not come before the last snapshot sample of the capture ahead of it has left
  `AZ_ASSERT(
      reset_request_after_capture_drained, core_clk_i, core_rst_ni,
      capture_taken && fe_in_reset_o |-> !(s3_valid_q || s4_valid_q || s5_valid_q || sum_valid_q))

  `AZ_ASSERT(capture_length_in_range, core_clk_i, core_rst_ni,
             capture_valid_i |-> capture_i.ms != '0 && 32'(capture_i.ms) <= ACQ_MAX_MS)

  `AZ_ASSERT(capture_band_in_build, core_clk_i, core_rst_ni,
             capture_valid_i |-> 32'(capture_i.band) < NUM_BANDS)

  `AZ_ASSERT(snapshot_one_per_five_samples, core_clk_i, core_rst_ni,
             snap_valid_o |=> !snap_valid_o [* (DECIMATION * SLOT_CYCLES - 1)])

  `AZ_ASSERT(one_sample_per_slot, core_clk_i, core_rst_ni, take |=> !take [* (SLOT_CYCLES - 1)])

  `AZ_ASSERT(no_snapshot_after_abort, core_clk_i, core_rst_ni,
             capture_abort_q |-> !snap_valid_o && !s3_valid_q)

  `AZ_ASSERT(capture_starts_on_group, core_clk_i, core_rst_ni,
             take && (capture_state_q == CAPTURE_ARMED) |-> (group_q == '0) && !s3_valid_q)

  `AZ_ASSERT(discontinuity_abort_is_abort, core_clk_i, core_rst_ni,
             capture_discontinuity_o |-> capture_abort_o)

  `AZ_COVER(capture_aborted_while_armed, core_clk_i, core_rst_ni,
            capture_abort && capture_state_q == CAPTURE_ARMED)

  `AZ_COVER(capture_aborted_while_running, core_clk_i, core_rst_ni,
            capture_abort && capture_state_q == CAPTURE_RUN)

  `AZ_COVER(capture_cut_while_armed, core_clk_i, core_rst_ni,
            discontinuity_abort && capture_state_q == CAPTURE_ARMED)

  `AZ_COVER(capture_cut_while_running, core_clk_i, core_rst_ni,
            discontinuity_abort && capture_state_q == CAPTURE_RUN)

  `AZ_COVER(capture_waits_for_start, core_clk_i, core_rst_ni,
            s2_valid_q && capture_state_q == CAPTURE_ARMED && !s2_started)

  `AZ_COVER(capture_of_band_two, core_clk_i, core_rst_ni,
            take && capture_state_q == CAPTURE_ARMED && request_q.band == BAND_W'(2))

  // Event port is a pulse that cannot wait, and the capture length is counted in inputs_left_q
  logic unused;
  assign unused = ev_ready_i ^ (|request_q.ms);

endmodule
