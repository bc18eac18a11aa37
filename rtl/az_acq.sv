// Acquisition engine

`include "az_assert.svh"

module az_acq
  import az_pkg::*;
  import az_acq_pkg::*;
(
    input logic core_clk_i,
    input logic core_rst_ni,

    input  logic     job_valid_i,
    input  acq_job_t job_i,
    output logic     job_ready_o,
    output logic     queue_full_o,
    output logic     busy_o,

    output logic                        capture_valid_o,
    output snap_capture_t               capture_o,
    input  logic                        capture_ready_i,
    input  logic                        capture_abort_i,
    input  logic                        capture_discontinuity_i,
    input  logic          [       31:0] snap_invalid_i,
    input  logic                        snap_valid_i,
    input  sample_t                     snap_sample_i,
    input  logic                        snap_first_i,
    input  logic          [COUNT_W-1:0] snap_count_i,

    output logic                           code_req_valid_o,
    output acq_code_req_t                  code_req_o,
    input  logic                           code_req_ready_i,
    input  logic                           code_rsp_valid_i,
    input  logic          [HALF_CHIPS-1:0] code_rsp_i,

    input logic code_ram_writing_i,

    output logic                      result_valid_o,
    output acq_result_t               result_o,
    input  logic                      result_ready_i,
    input  logic        [  SEQ_W-1:0] result_seq_i,
    input  logic        [COUNT_W-1:0] sample_count_i,

    output logic   ev_valid_o,
    output event_t ev_o,
    input  logic   ev_ready_i
);

  localparam int unsigned FRAME_FIFO_DEPTH = 4;

  // Take coh x noncoh at the full width of the job fields, so that no job word aliases into range
  localparam int unsigned JOB_COH_W = $bits(job_i.coh_m1) + 1;
  localparam int unsigned JOB_MS_W = JOB_COH_W + $bits(job_i.noncoh);

  typedef enum logic [2:0] {
    ACQ_IDLE,
    ACQ_CAPTURE_REQ,
    ACQ_CAPTURE,
    ACQ_CHECK,
    ACQ_SETUP,
    ACQ_SEARCH,
    ACQ_RECORD
  } acq_state_e;

  typedef struct packed {
    logic                 valid;
    logic                 building;
    logic                 spoiled;
    code_cfg_t            code;
    logic [ACQ_CPM_W-1:0] chips_per_ms;
    logic [ACQ_EXP_W-1:0] exponent;
  } cache_tag_t;

  typedef struct packed {
    logic                 valid;
    logic [BAND_W-1:0]    band;
    logic [SNAP_MS_W-1:0] ms;
    logic [COUNT_W-1:0]   count;
    logic [31:0]          invalid;
  } held_t;

  // Bits of rounding that bring a coherent sum of coh terms back to the word, ceil(log2(coh))
  function automatic logic [2:0] coh_shift(logic [3:0] coh_m1);
    if (coh_m1[3]) begin
      return 3'd4;
    end else if (coh_m1[2]) begin
      return 3'd3;
    end else if (coh_m1[1]) begin
      return 3'd2;
    end
    return {2'b00, coh_m1[0]};
  endfunction

  // Queue the jobs
  logic job_fifo_valid;
  acq_job_t job_fifo_data;
  logic job_pop;
  logic [$clog2(ACQ_JOBS+1)-1:0] job_level;

  az_fifo #(
      .WIDTH($bits(acq_job_t)),
      .DEPTH(ACQ_JOBS)
  ) u_job_fifo (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_i),
      .out_valid_o(job_fifo_valid),
      .out_ready_i(job_pop),
      .out_data_o (job_fifo_data),
      .level_o    (job_level)
  );

  assign queue_full_o = (32'(job_level) == ACQ_JOBS);

  // Run one job at a time
  acq_state_e state_q;
  // The command number belongs to the dispatcher, and the capture bit is read at the queue output
  /* verilator lint_off UNUSEDSIGNAL */
  acq_job_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  held_t held_q;
  logic aborted_q;
  logic cut_q;
  logic [15:0] saturated_q;
  cache_tag_t [CACHE_ENTRIES-1:0] cache_q;
  logic [CACHE_INDEX_W-1:0] entry_q;
  logic [CACHE_INDEX_W-1:0] recent_q;
  logic [2:0] coh_shift_q;
  logic [REACH_MAX-1:0] near_q;
  logic result_valid_q;
  acq_result_t result_q;
  logic ev_valid_q;
  event_t ev_q;
  logic reporting;
  logic [JOB_MS_W-1:0] job_ms;
  logic snapshot_ok;
  logic capture_done;
  logic [COUNT_W-1:0] capture_count;
  logic feed_busy;
  logic accum_busy;
  logic peak_busy;
  logic spectrum_done;
  logic [ACQ_EXP_W-1:0] spectrum_exponent;
  acq_peak_t [2:0] peaks;
  logic [31:0] noise;
  logic [CACHE_ENTRIES-1:0] hit;
  logic [CACHE_INDEX_W-1:0] hit_entry;
  logic [CACHE_INDEX_W-1:0] victim;
  logic search_start;
  search_cfg_t search_cfg;
  logic search_done;

  // Take the next job only once the last record is in the ring queue and its ACQ_DONE is accepted
  assign reporting = result_valid_q || ev_valid_q;
  assign job_pop = (state_q == ACQ_IDLE) && job_fifo_valid && !reporting;
  assign job_ms = JOB_MS_W'(JOB_COH_W'(job_q.coh_m1) + JOB_COH_W'(1)) * JOB_MS_W'(job_q.noncoh);
  assign snapshot_ok = held_q.valid && (held_q.band == job_q.band) &&
      (JOB_MS_W'(held_q.ms) >= job_ms);
  assign search_done = (state_q == ACQ_SEARCH) && !feed_busy && !accum_busy && !peak_busy;

  // Look the code up in the spectrum cache
  always_comb begin
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      hit[e] = cache_q[e].valid && (cache_q[e].code == job_q.code) &&
          (cache_q[e].chips_per_ms == job_q.chips_per_ms);
    end
    hit_entry = hit[1] ? 1'b1 : 1'b0;
    if (!cache_q[0].valid) begin
      victim = 1'b0;
    end else if (!cache_q[1].valid) begin
      victim = 1'b1;
    end else begin
      victim = ~recent_q;
    end
  end

  assign search_start = (state_q == ACQ_SETUP);
  assign search_cfg = '{
          spectrum: (hit == '0),
          entry: (hit == '0) ? victim : hit_entry,
          coh_m1: job_q.coh_m1,
          noncoh: 5'(job_q.noncoh),
          bin_count: job_q.bin_count,
          chips_per_ms: job_q.chips_per_ms,
          first_bin_hz: job_q.first_bin_hz,
          bin_step_hz: job_q.bin_step_hz,
          code: job_q.code
      };

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      state_q <= ACQ_IDLE;
      job_q <= '0;
      held_q <= '0;
      aborted_q <= 1'b0;
      cut_q <= 1'b0;
      entry_q <= '0;
      recent_q <= '0;
      coh_shift_q <= '0;
      near_q <= '0;
      result_valid_q <= 1'b0;
      result_q <= '0;
    end else begin
      if (result_valid_q && result_ready_i) begin
        result_valid_q <= 1'b0;
      end

      case (state_q)
        ACQ_IDLE: begin
          if (job_fifo_valid && !reporting) begin
            job_q     <= job_fifo_data;
            aborted_q <= 1'b0;
            state_q   <= job_fifo_data.capture ? ACQ_CAPTURE_REQ : ACQ_CHECK;
          end
        end
        ACQ_CAPTURE_REQ: begin
          if (capture_ready_i) begin
            held_q.valid <= 1'b0;
            state_q <= ACQ_CAPTURE;
          end
        end
        ACQ_CAPTURE: begin
          if (capture_abort_i) begin
            aborted_q <= 1'b1;
            cut_q     <= capture_discontinuity_i;
            state_q   <= ACQ_RECORD;
          end else if (capture_done) begin
            held_q <= '{
                valid: 1'b1,
                band: job_q.band,
                ms: SNAP_MS_W'(job_ms),
                count: capture_count,
                invalid: snap_invalid_i
            };
            state_q <= ACQ_CHECK;
          end
        end
        ACQ_CHECK: begin
          state_q <= snapshot_ok ? ACQ_SETUP : ACQ_RECORD;
        end
        ACQ_SETUP: begin
          entry_q <= search_cfg.entry;
          recent_q <= search_cfg.entry;
          coh_shift_q <= coh_shift(job_q.coh_m1);
          for (int d = 1; d <= REACH_MAX; d++) begin
            near_q[d-1] <= (32'(job_q.chips_per_ms) * d) < ACQ_POINTS;
          end
          state_q <= ACQ_SEARCH;
        end
        ACQ_SEARCH: begin
          if (search_done) begin
            state_q <= ACQ_RECORD;
          end
        end
        ACQ_RECORD: begin
          result_valid_q  <= 1'b1;
          result_q.job_id <= job_q.job_id;
          if (aborted_q) begin
            result_q.status <= cut_q ? STATUS_DISCONTINUITY : STATUS_FE_RESET;
          end else begin
            result_q.status <= snapshot_ok ? STATUS_DONE : STATUS_REJECTED;
          end
          result_q.bin_count <= 8'(job_q.bin_count);
          result_q.coh <= job_q.coh_m1;
          result_q.noncoh <= job_q.noncoh;
          result_q.snapshot_count <= held_q.valid ? held_q.count : '0;
          result_q.noise_floor <= snapshot_ok ? noise : '0;
          result_q.peaks <= snapshot_ok ? peaks : '0;
          result_q.first_bin_hz <= job_q.first_bin_hz;
          result_q.invalid_samples <= held_q.valid ? held_q.invalid : '0;
          result_q.saturated_frames <= snapshot_ok ? saturated_q : '0;
          state_q <= ACQ_IDLE;
        end
        default: state_q <= ACQ_IDLE;
      endcase
    end
  end

  assign busy_o = job_fifo_valid || (state_q != ACQ_IDLE) || result_valid_q;
  assign result_valid_o = result_valid_q;
  assign result_o = result_q;

  // Raise ACQ_DONE as the record enters the ring queue, with the sequence the ring gives it
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      ev_valid_q <= 1'b0;
      ev_q <= '0;
    end else if (result_valid_q && result_ready_i) begin
      ev_valid_q <= 1'b1;
      ev_q <= '{
          event_type: EV_ACQ_DONE,
          channel: '0,
          word1: {result_seq_i, result_q.status, result_q.job_id},
          words23: sample_count_i
      };
    end else if (ev_ready_i) begin
      ev_valid_q <= 1'b0;
    end
  end

  assign ev_valid_o = ev_valid_q;
  assign ev_o = ev_q;

  // Request the capture from the front end
  assign capture_valid_o = (state_q == ACQ_CAPTURE_REQ);
  assign capture_o = '{
          band: job_q.band,
          lo_rate: job_q.lo_rate,
          start_count: job_q.start_count,
          ms: SNAP_MS_W'(job_ms)
      };

  // Keep the cache tags and drop Weil and memory spectra while the code RAM is written
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      cache_q <= '0;
    end else begin
      if (search_start && search_cfg.spectrum) begin
        cache_q[victim] <= '{
            valid: 1'b0,
            building: 1'b1,
            spoiled: 1'b0,
            code: job_q.code,
            chips_per_ms: job_q.chips_per_ms,
            exponent: '0
        };
      end
      if (spectrum_done) begin
        cache_q[entry_q].valid <= !cache_q[entry_q].spoiled;
        cache_q[entry_q].building <= 1'b0;
        cache_q[entry_q].exponent <= spectrum_exponent;
      end
      if (code_ram_writing_i) begin
        for (int e = 0; e < CACHE_ENTRIES; e++) begin
          if ((cache_q[e].code.code_type != CODE_LFSR) &&
              !(search_start && search_cfg.spectrum && (CACHE_INDEX_W'(e) == victim))) begin
            cache_q[e].valid   <= 1'b0;
            cache_q[e].spoiled <= 1'b1;
          end
        end
        if (search_start && search_cfg.spectrum && (job_q.code.code_type != CODE_LFSR)) begin
          cache_q[victim].spoiled <= 1'b1;
        end
      end
    end
  end

  // Feed the frames
  logic fft_in_valid;
  acq_cplx_t fft_in_data;
  logic frame_push;
  frame_t frame_in;
  logic fwd_frame_ready;
  logic fwd_frame_valid;
  frame_t fwd_frame;
  logic fwd_frame_pop;
  logic [$clog2(FRAME_FIFO_DEPTH+1)-1:0] unused_fwd_frame_level;
  logic tail_done;

  az_acq_feed u_feed (
      .core_clk_i      (core_clk_i),
      .core_rst_ni     (core_rst_ni),
      .capture_start_i (capture_valid_o && capture_ready_i),
      .capture_abort_i (capture_abort_i),
      .capture_ms_i    (SNAP_MS_W'(job_ms)),
      .capture_done_o  (capture_done),
      .capture_count_o (capture_count),
      .snap_valid_i    (snap_valid_i),
      .snap_sample_i   (snap_sample_i),
      .snap_first_i    (snap_first_i),
      .snap_count_i    (snap_count_i),
      .start_i         (search_start),
      .cfg_i           (search_cfg),
      .drain_done_i    (tail_done),
      .busy_o          (feed_busy),
      .code_req_valid_o(code_req_valid_o),
      .code_req_o      (code_req_o),
      .code_req_ready_i(code_req_ready_i),
      .code_rsp_valid_i(code_rsp_valid_i),
      .code_rsp_i      (code_rsp_i),
      .fft_valid_o     (fft_in_valid),
      .fft_data_o      (fft_in_data),
      .frame_valid_o   (frame_push),
      .frame_o         (frame_in)
  );

  az_fifo #(
      .WIDTH($bits(frame_t)),
      .DEPTH(FRAME_FIFO_DEPTH)
  ) u_fwd_frames (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (frame_push),
      .in_ready_o (fwd_frame_ready),
      .in_data_i  (frame_in),
      .out_valid_o(fwd_frame_valid),
      .out_ready_i(fwd_frame_pop),
      .out_data_o (fwd_frame),
      .level_o    (unused_fwd_frame_level)
  );

  // Give each frame the bounds of its kind as its first point enters
  logic [ACQ_EXP_W-1:0] fwd_in_exponent_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      fwd_in_exponent_q <= ACQ_EXP_W'(SEGMENT_EXPONENT);
    end else if (frame_push) begin
      fwd_in_exponent_q <= (frame_in.kind == FRAME_SPECTRUM) ? ACQ_EXP_W'(SPECTRUM_EXPONENT) :
          ACQ_EXP_W'(SEGMENT_EXPONENT);
    end
  end

  // Forward transform
  logic fwd_valid;
  logic fwd_first;
  acq_cplx_t fwd_data;
  logic [ACQ_EXP_W-1:0] fwd_exponent;
  logic fwd_saturated;

  az_acqfft #(
      .INVERSE(1'b0)
  ) u_forward (
      .core_clk_i     (core_clk_i),
      .core_rst_ni    (core_rst_ni),
      .in_valid_i     (fft_in_valid),
      .in_data_i      (fft_in_data),
      .in_exponent_i  (fwd_in_exponent_q),
      .in_bound_i     (ACQ_EXP_W'(FORWARD_BOUND)),
      .out_valid_o    (fwd_valid),
      .out_first_o    (fwd_first),
      .out_data_o     (fwd_data),
      .out_exponent_o (fwd_exponent),
      .out_saturated_o(fwd_saturated)
  );

  // Multiply by the cached spectrum
  logic inv_in_valid;
  acq_cplx_t inv_in_data;
  logic inv_frame_push;
  inverse_frame_t inv_frame_in;
  logic inv_frame_ready;
  logic inv_frame_valid;
  inverse_frame_t inv_frame;
  logic inv_frame_pop;
  logic [$clog2(FRAME_FIFO_DEPTH+1)-1:0] unused_inv_frame_level;
  logic product_done;
  logic product_saturated;

  az_acq_product u_product (
      .core_clk_i         (core_clk_i),
      .core_rst_ni        (core_rst_ni),
      .fwd_valid_i        (fwd_valid),
      .fwd_first_i        (fwd_first),
      .fwd_data_i         (fwd_data),
      .fwd_exponent_i     (fwd_exponent),
      .fwd_saturated_i    (fwd_saturated),
      .frame_valid_i      (fwd_frame_valid),
      .frame_i            (fwd_frame),
      .frame_pop_o        (fwd_frame_pop),
      .entry_i            (entry_q),
      .spectrum_exponent_i(cache_q[entry_q].exponent),
      .spectrum_done_o    (spectrum_done),
      .spectrum_exponent_o(spectrum_exponent),
      .inv_valid_o        (inv_in_valid),
      .inv_data_o         (inv_in_data),
      .inv_frame_valid_o  (inv_frame_push),
      .inv_frame_o        (inv_frame_in),
      .inv_done_o         (product_done),
      .inv_saturated_o    (product_saturated)
  );

  az_fifo #(
      .WIDTH($bits(inverse_frame_t)),
      .DEPTH(FRAME_FIFO_DEPTH)
  ) u_inv_frames (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (inv_frame_push),
      .in_ready_o (inv_frame_ready),
      .in_data_i  (inv_frame_in),
      .out_valid_o(inv_frame_valid),
      .out_ready_i(inv_frame_pop),
      .out_data_o (inv_frame),
      .level_o    (unused_inv_frame_level)
  );

  // Inverse transform
  logic inv_valid;
  logic inv_first;
  acq_cplx_t inv_data;
  logic [ACQ_EXP_W-1:0] inv_exponent;
  logic inv_saturated;

  az_acqfft #(
      .INVERSE(1'b1)
  ) u_inverse (
      .core_clk_i     (core_clk_i),
      .core_rst_ni    (core_rst_ni),
      .in_valid_i     (inv_in_valid),
      .in_data_i      (inv_in_data),
      .in_exponent_i  (ACQ_EXP_W'(INVERSE_EXPONENT)),
      .in_bound_i     (ACQ_EXP_W'(INVERSE_BOUND)),
      .out_valid_o    (inv_valid),
      .out_first_o    (inv_first),
      .out_data_o     (inv_data),
      .out_exponent_o (inv_exponent),
      .out_saturated_o(inv_saturated)
  );

  // Accumulate and rank the cells
  logic  cell_valid;
  cell_t cell_out;

  az_acq_accum u_accum (
      .core_clk_i    (core_clk_i),
      .core_rst_ni   (core_rst_ni),
      .inv_valid_i   (inv_valid),
      .inv_first_i   (inv_first),
      .inv_data_i    (inv_data),
      .inv_exponent_i(inv_exponent),
      .frame_valid_i (inv_frame_valid),
      .frame_i       (inv_frame),
      .frame_pop_o   (inv_frame_pop),
      .coh_shift_i   (coh_shift_q),
      .cell_valid_o  (cell_valid),
      .cell_o        (cell_out),
      .tail_done_o   (tail_done),
      .busy_o        (accum_busy)
  );

  az_acq_peak u_peak (
      .core_clk_i  (core_clk_i),
      .core_rst_ni (core_rst_ni),
      .clear_i     (search_start),
      .near_i      (near_q),
      .cell_valid_i(cell_valid),
      .cell_i      (cell_out),
      .peaks_o     (peaks),
      .noise_o     (noise),
      .busy_o      (peak_busy)
  );

  // Hold a frame's product saturation until the inverse transform gives the frame out. The
  // inverse outputs a frame 33 steps after its last point enters, long before the next one ends.
  logic held_valid_q;
  logic held_saturated_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      held_valid_q <= 1'b0;
      held_saturated_q <= 1'b0;
    end else if (product_done) begin
      held_valid_q <= 1'b1;
      held_saturated_q <= product_saturated;
    end else if (inv_frame_pop) begin
      held_valid_q <= 1'b0;
    end
  end

  // Count the job's saturated frames, the spectrum once and each segment once
  logic count_forward;
  logic count_inverse;
  logic [16:0] saturated_sum;

  assign count_forward = fwd_frame_pop && fwd_saturated && (fwd_frame.kind == FRAME_SPECTRUM);
  assign count_inverse = inv_frame_pop && (inv_saturated || held_saturated_q) &&
      (inv_frame.frame.kind == FRAME_SEGMENT);
  assign saturated_sum = 17'(saturated_q) + 17'(count_forward) + 17'(count_inverse);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      saturated_q <= '0;
    end else if (search_start) begin
      saturated_q <= '0;
    end else if (count_forward || count_inverse) begin
      saturated_q <= saturated_sum[16] ? '1 : saturated_sum[15:0];
    end
  end

`ifndef SYNTHESIS
  // Count the forward steps as the transform does
  localparam int unsigned FEED_LATENCY = 3;

  logic [ACQ_POINT_W-1:0] fwd_in_point_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      fwd_in_point_q <= '0;
    end else if (fft_in_valid) begin
      fwd_in_point_q <= fwd_in_point_q + 1'b1;
    end
  end

  `AZ_ASSERT(
      spectrum_bounds_at_first, core_clk_i, core_rst_ni,
      frame_push && (frame_in.kind == FRAME_SPECTRUM) |-> ##FEED_LATENCY fft_in_valid && (fwd_in_point_q == '0) && (fwd_in_exponent_q == ACQ_EXP_W'(SPECTRUM_EXPONENT)))

  `AZ_ASSERT(
      segment_bounds_at_first, core_clk_i, core_rst_ni,
      frame_push && (frame_in.kind != FRAME_SPECTRUM) |-> ##FEED_LATENCY fft_in_valid && (fwd_in_point_q == '0) && (fwd_in_exponent_q == ACQ_EXP_W'(SEGMENT_EXPONENT)))

  `AZ_ASSERT(first_point_framed, core_clk_i, core_rst_ni,
             fft_in_valid && (fwd_in_point_q == '0) |-> $past(frame_push, FEED_LATENCY))
`endif

  `AZ_ASSERT(job_held, core_clk_i, core_rst_ni,
             job_valid_i && !job_ready_o |=> job_valid_i && $stable(job_i))

  `AZ_ASSERT(result_held, core_clk_i, core_rst_ni,
             result_valid_o && !result_ready_i |=> result_valid_o && $stable(result_o))

  `AZ_ASSERT(event_held, core_clk_i, core_rst_ni,
             ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(ev_o))

  `AZ_ASSERT(one_event_per_record, core_clk_i, core_rst_ni,
             result_valid_o && result_ready_i |-> !ev_valid_q)

  `AZ_ASSERT(record_only_after_report, core_clk_i, core_rst_ni,
             (state_q == ACQ_RECORD) |-> !reporting)

  `AZ_ASSERT(capture_held, core_clk_i, core_rst_ni,
             capture_valid_o && !capture_ready_i |=> capture_valid_o && $stable(capture_o))

  `AZ_ASSERT(code_request_held, core_clk_i, core_rst_ni,
             code_req_valid_o && !code_req_ready_i |=> code_req_valid_o && $stable(code_req_o))

  `AZ_ASSERT(forward_frames_fit, core_clk_i, core_rst_ni, frame_push |-> fwd_frame_ready)

  `AZ_ASSERT(inverse_frames_fit, core_clk_i, core_rst_ni, inv_frame_push |-> inv_frame_ready)

  `AZ_ASSERT(product_held_at_output, core_clk_i, core_rst_ni, inv_frame_pop |-> held_valid_q)

  `AZ_ASSERT(product_taken_before_next, core_clk_i, core_rst_ni, product_done |-> !held_valid_q)

  `AZ_ASSERT(
      job_size_in_range, core_clk_i, core_rst_ni,
      (state_q == ACQ_SETUP) |-> (job_ms >= JOB_MS_W'(1)) && (job_ms <= JOB_MS_W'(ACQ_MAX_MS)) && (job_q.bin_count != '0) && (job_q.chips_per_ms != '0))

  `AZ_ASSERT(abort_only_in_capture, core_clk_i, core_rst_ni,
             capture_abort_i |-> (state_q == ACQ_CAPTURE))

  `AZ_ASSERT(discontinuity_only_with_abort, core_clk_i, core_rst_ni,
             capture_discontinuity_i |-> capture_abort_i)

  `AZ_ASSERT(no_snapshot_after_abort, core_clk_i, core_rst_ni,
             (state_q == ACQ_RECORD) && aborted_q |-> !held_q.valid)

  `AZ_ASSERT(busy_while_queued, core_clk_i, core_rst_ni, job_fifo_valid |-> busy_o)

  `AZ_COVER(queue_full, core_clk_i, core_rst_ni, queue_full_o)

  `AZ_COVER(cache_hit, core_clk_i, core_rst_ni, search_start && !search_cfg.spectrum)

  `AZ_COVER(capture_aborted, core_clk_i, core_rst_ni, capture_abort_i)

  `AZ_COVER(capture_cut, core_clk_i, core_rst_ni, capture_abort_i && capture_discontinuity_i)

  `AZ_COVER(frame_saturated, core_clk_i, core_rst_ni, count_forward || count_inverse)

  `AZ_COVER(product_clip_counted, core_clk_i, core_rst_ni,
            count_inverse && held_saturated_q && !inv_saturated)

  `AZ_COVER(rejected_at_start, core_clk_i, core_rst_ni, (state_q == ACQ_CHECK) && !snapshot_ok)

  `AZ_COVER(record_waits, core_clk_i, core_rst_ni, result_valid_o && !result_ready_i)

  `AZ_COVER(job_waits_for_event, core_clk_i, core_rst_ni,
            (state_q == ACQ_IDLE) && job_fifo_valid && ev_valid_q && !ev_ready_i)

endmodule
