// Acquisition snapshot and frame feeder

`include "az_assert.svh"

module az_acq_feed
  import az_pkg::*;
  import az_acq_pkg::*;
(
    input logic core_clk_i,
    input logic core_rst_ni,

    input  logic                  capture_start_i,
    input  logic                  capture_abort_i,
    input  logic    [        4:0] capture_ms_i,
    output logic                  capture_done_o,
    output logic    [COUNT_W-1:0] capture_count_o,
    input  logic                  snap_valid_i,
    input  sample_t               snap_sample_i,
    input  logic                  snap_first_i,
    input  logic    [COUNT_W-1:0] snap_count_i,

    input  logic        start_i,
    input  search_cfg_t cfg_i,
    input  logic        drain_done_i,
    output logic        busy_o,

    output logic                           code_req_valid_o,
    output acq_code_req_t                  code_req_o,
    input  logic                           code_req_ready_i,
    input  logic                           code_rsp_valid_i,
    input  logic          [HALF_CHIPS-1:0] code_rsp_i,

    output logic      fft_valid_o,
    output acq_cplx_t fft_data_o,
    output logic      frame_valid_o,
    output frame_t    frame_o
);

  localparam logic [ACQ_POINT_W-1:0] LAST_POINT = ACQ_POINT_W'(ACQ_POINTS - 1);
  localparam int unsigned SAMPLE_BITS = $bits(sample_t);
  localparam int unsigned CREDIT_W = $clog2(CHIP_FIFO_DEPTH + 1);
  localparam int unsigned WORDS_W = ACQ_CPM_W - 4;

  // A point advances the replica by under two chips, in steps of 1/8192 chip
  localparam int unsigned CHIP_POS_W = $clog2(HALF_CHIPS);
  localparam int unsigned FRACTION_W = ACQ_POINT_W;
  localparam int unsigned ADVANCE_W = ACQ_CPM_W + 1 - FRACTION_W;
  localparam int unsigned FRACTION_SUM_W = FRACTION_W + ADVANCE_W;

  // One snapshot sample repeats every 1,024 points, eight times a frame
  localparam int unsigned REPEAT_W = ACQ_POINT_W - $clog2(ACQ_POINTS - SNAPSHOT_MS_SAMPLES);

  // Wipe-off table of 64 steps, indexed by the top of the phase
  localparam int unsigned WIPE_STEPS = 64;
  localparam int unsigned WIPE_INDEX_W = $clog2(WIPE_STEPS);
  localparam logic [WIPE_INDEX_W-1:0] QUARTER_STEPS = WIPE_INDEX_W'(WIPE_STEPS / 4);

  typedef enum logic [1:0] {
    FEED_IDLE,
    FEED_RATE,
    FEED_RUN
  } feed_state_e;

  // Quarter wave of round(127 sin(2 pi j / 64))
  function automatic logic signed [7:0] quarter_sine(logic [4:0] j);
    case (j)
      5'd0: return 8'sd0;
      5'd1: return 8'sd12;
      5'd2: return 8'sd25;
      5'd3: return 8'sd37;
      5'd4: return 8'sd49;
      5'd5: return 8'sd60;
      5'd6: return 8'sd71;
      5'd7: return 8'sd81;
      5'd8: return 8'sd90;
      5'd9: return 8'sd98;
      5'd10: return 8'sd106;
      5'd11: return 8'sd112;
      5'd12: return 8'sd117;
      5'd13: return 8'sd122;
      5'd14: return 8'sd125;
      5'd15: return 8'sd126;
      default: return 8'sd127;
    endcase
  endfunction

  // Fold the 64-step phase into the quarter wave
  function automatic logic signed [7:0] table_sine(logic [5:0] k);
    logic [4:0] j;
    logic signed [7:0] value;
    j = k[4] ? 5'd16 - {1'b0, k[3:0]} : {1'b0, k[3:0]};
    value = quarter_sine(j);
    return k[5] ? -value : value;
  endfunction

  feed_state_e state_q;
  // The cache entry and the first bin are used as the job starts
  /* verilator lint_off UNUSEDSIGNAL */
  search_cfg_t cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Capture into the snapshot. The abort acts a cycle late, to keep the port off the capture
  // registers' enables, and no sample can arrive in that cycle because the front end sends none
  // after its abort.
  logic capture_abort_q;
  logic capturing_q;
  logic [SNAPSHOT_ADDR_W-1:0] capture_index_q;
  logic [SNAPSHOT_ADDR_W-1:0] capture_last_q;
  logic [3*SAMPLE_BITS-1:0] capture_buffer_q;
  logic [COUNT_W-1:0] capture_count_q;
  logic capture_write;
  logic capture_end;

  assign capture_write = capturing_q && snap_valid_i && (capture_index_q[1:0] == 2'd3);
  assign capture_end   = capturing_q && snap_valid_i && (capture_index_q == capture_last_q);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      capture_abort_q <= 1'b0;
      capturing_q <= 1'b0;
      capture_index_q <= '0;
      capture_last_q <= '0;
      capture_buffer_q <= '0;
      capture_count_q <= '0;
    end else begin
      capture_abort_q <= capture_abort_i;
      if (capture_start_i) begin
        capturing_q <= 1'b1;
        capture_index_q <= '0;
        capture_last_q <= SNAPSHOT_ADDR_W'(32'(capture_ms_i) * SNAPSHOT_MS_SAMPLES - 1);
      end else if (capture_abort_q) begin
        capturing_q <= 1'b0;
      end else if (capturing_q && snap_valid_i) begin
        capture_index_q  <= capture_index_q + 1'b1;
        capture_buffer_q <= {snap_sample_i, capture_buffer_q[3*SAMPLE_BITS-1:SAMPLE_BITS]};
        if (snap_first_i) begin
          capture_count_q <= snap_count_i;
        end
        if (capture_end) begin
          capturing_q <= 1'b0;
        end
      end
    end
  end

  assign capture_done_o  = capture_end;
  assign capture_count_o = capture_count_q;

  // Frame position
  frame_kind_e kind_q;
  logic [ACQ_POINT_W-1:0] point_q;
  logic [3:0] coh_index_q;
  logic [4:0] group_q;
  logic [ACQ_BIN_W-1:0] bin_q;
  logic [SNAPSHOT_ADDR_W-1:0] sample_q;
  logic [PHASE_W-1:0] phase_q;
  logic [PHASE_W-1:0] bin_rate_q;
  logic drain_done_q;
  logic point_last_q;
  logic emit;
  logic frame_end;
  logic last_coh;
  logic last_group;
  logic last_bin;

  // Replica chip window
  logic [1:0] window_count_q;
  logic [HALF_CHIPS-1:0] window_low_q;
  logic [HALF_CHIPS-1:0] window_high_q;
  logic [CHIP_POS_W-1:0] chip_pos_q;
  logic [FRACTION_W-1:0] chip_fraction_q;
  logic [ADVANCE_W-1:0] chip_advance_q;

  assign last_coh = (coh_index_q == cfg_q.coh_m1);
  assign last_group = (group_q == cfg_q.noncoh - 1'b1);
  assign last_bin = (bin_q == cfg_q.bin_count - 1'b1);
  assign emit = (state_q == FEED_RUN) && ((kind_q != FRAME_SPECTRUM) || (window_count_q != '0));
  assign frame_end = emit && point_last_q;

  // Doppler of the next bin, by a serial signed multiply whose last step subtracts. Each step takes
  // two cycles, the low half of the add and then the high half with the carry, because one 33-bit
  // add does not fit the period, and each step's addend is chosen a step ahead.
  logic [31:0] bin_hz_q;
  logic [31:0] next_hz;
  logic multiply_busy_q;
  logic multiply_half_q;
  logic [4:0] multiply_step_q;
  logic signed [31:0] multiply_high_q;
  logic [31:0] multiply_low_q;
  logic [31:0] multiply_bits_q;
  logic multiply_start;
  logic [31:0] multiply_input;
  logic signed [32:0] multiply_addend_q;
  logic [15:0] multiply_sum_low_q;
  logic multiply_carry_q;
  logic [16:0] multiply_low_add;
  logic [16:0] multiply_high_add;
  logic [PHASE_W-1:0] next_rate;
  logic enter_bin;

  assign next_hz = bin_hz_q + {16'h0000, cfg_q.bin_step_hz};
  assign multiply_low_add = {1'b0, multiply_high_q[15:0]} + {1'b0, multiply_addend_q[15:0]};
  assign multiply_high_add = {multiply_high_q[31], multiply_high_q[31:16]} +
      multiply_addend_q[32:16] + 17'(multiply_carry_q);
  assign next_rate = PHASE_W'({multiply_high_q, multiply_low_q} >> RATE_SHIFT);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      bin_hz_q <= '0;
      multiply_busy_q <= 1'b0;
      multiply_half_q <= 1'b0;
      multiply_step_q <= '0;
      multiply_high_q <= '0;
      multiply_low_q <= '0;
      multiply_bits_q <= '0;
      multiply_addend_q <= '0;
      multiply_sum_low_q <= '0;
      multiply_carry_q <= 1'b0;
    end else begin
      if (multiply_start) begin
        bin_hz_q <= multiply_input;
        multiply_busy_q <= 1'b1;
        multiply_half_q <= 1'b0;
        multiply_step_q <= '0;
        multiply_high_q <= '0;
        multiply_low_q <= '0;
        multiply_bits_q <= {1'b0, multiply_input[31:1]};
        multiply_addend_q <= multiply_input[0] ? 33'(RATE_FACTOR) : '0;
      end else if (multiply_busy_q && !multiply_half_q) begin
        multiply_sum_low_q <= multiply_low_add[15:0];
        multiply_carry_q <= multiply_low_add[16];
        multiply_half_q <= 1'b1;
      end else if (multiply_busy_q) begin
        multiply_high_q <= {multiply_high_add, multiply_sum_low_q[15:1]};
        multiply_low_q  <= {multiply_sum_low_q[0], multiply_low_q[31:1]};
        multiply_bits_q <= {1'b0, multiply_bits_q[31:1]};
        multiply_step_q <= multiply_step_q + 1'b1;
        multiply_half_q <= 1'b0;
        if (!multiply_bits_q[0]) begin
          multiply_addend_q <= '0;
        end else if (multiply_step_q == 5'd30) begin
          multiply_addend_q <= -33'(RATE_FACTOR);
        end else begin
          multiply_addend_q <= 33'(RATE_FACTOR);
        end
        if (multiply_step_q == 5'd31) begin
          multiply_busy_q <= 1'b0;
        end
      end
    end
  end

  assign multiply_start = start_i || enter_bin;
  assign multiply_input = start_i ? cfg_i.first_bin_hz : next_hz;

  // Sequence the frames of a job
  logic start_segments;

  assign start_segments = (state_q == FEED_RATE) && !multiply_busy_q && !cfg_q.spectrum;
  assign enter_bin = start_segments || (frame_end && (kind_q == FRAME_SPECTRUM)) ||
      (frame_end && (kind_q == FRAME_SEGMENT) && last_coh && last_group && !last_bin);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      state_q <= FEED_IDLE;
      cfg_q <= '0;
      kind_q <= FRAME_DRAIN;
      point_q <= '0;
      coh_index_q <= '0;
      group_q <= '0;
      bin_q <= '0;
      sample_q <= '0;
      phase_q <= '0;
      bin_rate_q <= '0;
      drain_done_q <= 1'b0;
      point_last_q <= 1'b0;
    end else begin
      if (drain_done_i) begin
        drain_done_q <= 1'b1;
      end

      // Start a job
      if (start_i) begin
        state_q <= FEED_RATE;
        cfg_q <= cfg_i;
        drain_done_q <= 1'b0;
      end

      // Enter the first frame once the first bin's rate is known
      if ((state_q == FEED_RATE) && !multiply_busy_q) begin
        state_q <= FEED_RUN;
        kind_q  <= cfg_q.spectrum ? FRAME_SPECTRUM : FRAME_SEGMENT;
        point_q <= '0;
      end

      // Step the point and the snapshot sample
      if (emit) begin
        point_q <= point_q + 1'b1;
        point_last_q <= (point_q == LAST_POINT - 1'b1);
        if ((kind_q == FRAME_SEGMENT) && (point_q[REPEAT_W-1:0] != '0)) begin
          sample_q <= sample_q + 1'b1;
          phase_q  <= phase_q + bin_rate_q;
        end
      end

      // Choose the next frame
      if (frame_end) begin
        case (kind_q)
          FRAME_SPECTRUM: kind_q <= FRAME_SEGMENT;
          FRAME_SEGMENT: begin
            if (!last_coh) begin
              coh_index_q <= coh_index_q + 1'b1;
            end else if (!last_group) begin
              coh_index_q <= '0;
              group_q <= group_q + 1'b1;
            end else if (!last_bin) begin
              coh_index_q <= '0;
              group_q <= '0;
              bin_q <= bin_q + 1'b1;
            end else begin
              kind_q <= FRAME_DRAIN;
            end
          end
          default: begin
            if (drain_done_q || drain_done_i) begin
              state_q <= FEED_IDLE;
            end
          end
        endcase
      end

      // Restart the sample, phase and rate at every bin
      if (enter_bin) begin
        sample_q <= '0;
        phase_q <= '0;
        bin_rate_q <= next_rate;
        if (start_segments || (kind_q == FRAME_SPECTRUM)) begin
          coh_index_q <= '0;
          group_q <= '0;
          bin_q <= '0;
        end
      end
    end
  end

  assign busy_o = (state_q != FEED_IDLE);

  // Describe each frame as its first point enters
  always_comb begin
    frame_o = '0;
    frame_o.kind = kind_q;
    if (kind_q == FRAME_SEGMENT) begin
      frame_o.bin = bin_q;
      frame_o.first_coh = (coh_index_q == '0);
      frame_o.last_coh = last_coh;
      frame_o.first_group = (group_q == '0);
      frame_o.last_group = last_group;
      frame_o.last_bin = last_bin;
      frame_o.last_frame = last_coh && last_group && last_bin;
    end
  end

  assign frame_valid_o = emit && (point_q == '0);

  // Request the chips of the replica
  logic [WORDS_W-1:0] words_needed_q;
  logic [WORDS_W-1:0] words_requested_q;
  logic [CREDIT_W-1:0] credit_q;
  logic [ACQ_CPM_W-1:0] last_chip;
  logic chip_fifo_ready;
  logic chip_fifo_valid;
  logic [HALF_CHIPS-1:0] chip_fifo_data;
  logic chip_pop;
  logic [$clog2(CHIP_FIFO_DEPTH+1)-1:0] unused_chip_level;
  logic request_taken;

  assign last_chip = cfg_i.chips_per_ms - ((cfg_i.chips_per_ms > ACQ_CPM_W'(ACQ_POINTS)) ?
                                           ACQ_CPM_W'(2) : ACQ_CPM_W'(1));
  assign code_req_valid_o = (words_requested_q != words_needed_q) &&
      (32'(credit_q) < CHIP_FIFO_DEPTH);
  assign code_req_o.restart = (words_requested_q == '0);
  assign code_req_o.cfg = cfg_q.code;
  assign request_taken = code_req_valid_o && code_req_ready_i;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      words_needed_q <= '0;
      words_requested_q <= '0;
      credit_q <= '0;
    end else begin
      if (start_i) begin
        words_needed_q <= cfg_i.spectrum ? WORDS_W'(last_chip >> 5) + 1'b1 : '0;
        words_requested_q <= '0;
      end else if (request_taken) begin
        words_requested_q <= words_requested_q + 1'b1;
      end
      credit_q <= credit_q + CREDIT_W'(request_taken) - CREDIT_W'(chip_pop);
    end
  end

  az_fifo #(
      .WIDTH(HALF_CHIPS),
      .DEPTH(CHIP_FIFO_DEPTH)
  ) u_chip_fifo (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (code_rsp_valid_i),
      .in_ready_o (chip_fifo_ready),
      .in_data_i  (code_rsp_i),
      .out_valid_o(chip_fifo_valid),
      .out_ready_i(chip_pop),
      .out_data_o (chip_fifo_data),
      .level_o    (unused_chip_level)
  );

  // Step through the chips at chips per ms / 8192 chips per point, with each point's advance
  // worked out a point ahead to keep the adder off the window update
  logic [FRACTION_SUM_W-1:0] fraction_sum;
  logic [CHIP_POS_W:0] next_pos;
  logic consume;
  logic [1:0] kept_count;

  assign fraction_sum = FRACTION_SUM_W'(chip_fraction_q) + FRACTION_SUM_W'(cfg_q.chips_per_ms);
  assign next_pos = (CHIP_POS_W + 1)'(chip_pos_q) + (CHIP_POS_W + 1)'(chip_advance_q);
  assign consume = emit && (kind_q == FRAME_SPECTRUM) && next_pos[CHIP_POS_W];
  assign kept_count = window_count_q - 2'(consume);
  assign chip_pop = chip_fifo_valid && (kept_count != 2'd2);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      window_count_q <= '0;
      window_low_q <= '0;
      window_high_q <= '0;
      chip_pos_q <= '0;
      chip_fraction_q <= '0;
      chip_advance_q <= '0;
    end else begin
      if (start_i || (frame_end && (kind_q == FRAME_SPECTRUM))) begin
        window_count_q <= '0;
        chip_pos_q <= '0;
        chip_fraction_q <= cfg_i.chips_per_ms[FRACTION_W-1:0];
        chip_advance_q <= ADVANCE_W'(cfg_i.chips_per_ms[ACQ_CPM_W-1:FRACTION_W]);
      end else begin
        if (emit && (kind_q == FRAME_SPECTRUM)) begin
          chip_pos_q <= next_pos[CHIP_POS_W-1:0];
          chip_fraction_q <= fraction_sum[FRACTION_W-1:0];
          chip_advance_q <= fraction_sum[FRACTION_SUM_W-1:FRACTION_W];
        end
        if (consume) begin
          window_low_q <= window_high_q;
        end
        if (chip_pop) begin
          if (kept_count == '0) begin
            window_low_q <= chip_fifo_data;
          end else begin
            window_high_q <= chip_fifo_data;
          end
        end
        window_count_q <= kept_count + 2'(chip_pop);
      end
    end
  end

  // Write captured words a cycle late, to keep the port inputs off the macro pins
  logic capture_write_q;
  logic [SNAP_WORD_ADDR_W-1:0] capture_addr_q;
  logic [4*SAMPLE_BITS-1:0] capture_wdata_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      capture_write_q <= 1'b0;
      capture_addr_q  <= '0;
      capture_wdata_q <= '0;
    end else begin
      capture_write_q <= capture_write;
      if (capture_write) begin
        capture_addr_q  <= capture_index_q[SNAPSHOT_ADDR_W-1:2];
        capture_wdata_q <= {snap_sample_i, capture_buffer_q};
      end
    end
  end

  // Read the snapshot or take the chip
  logic snapshot_read;
  logic [SNAP_WORD_ADDR_W-1:0] snapshot_addr;
  logic [4*SAMPLE_BITS-1:0] snapshot_rdata;

  assign snapshot_read = emit && (kind_q == FRAME_SEGMENT);
  assign snapshot_addr = capture_write_q ? capture_addr_q : sample_q[SNAPSHOT_ADDR_W-1:2];

  az_ram_1p #(
      .WIDTH(4 * SAMPLE_BITS),
      .DEPTH(SNAP_WORDS)
  ) u_snapshot (
      .clk_i  (core_clk_i),
      .en_i   (snapshot_read || capture_write_q),
      .we_i   (capture_write_q),
      .addr_i (snapshot_addr),
      .wdata_i(capture_wdata_q),
      .rdata_o(snapshot_rdata)
  );

  // Wipe off the Doppler
  logic read_valid_q;
  frame_kind_e read_kind_q;
  logic [1:0] read_lane_q;
  logic [WIPE_INDEX_W-1:0] read_index_q;
  logic read_chip_q;
  logic mix_valid_q;
  frame_kind_e mix_kind_q;
  sample_t mix_sample_q;
  logic signed [7:0] mix_cos_q;
  logic signed [7:0] mix_sin_q;
  logic mix_chip_q;
  logic fft_valid_q;
  acq_cplx_t fft_data_q;
  sample_t read_sample;
  logic signed [12:0] mix_i;
  logic signed [12:0] mix_q;
  logic signed [12:0] mix_cos;
  logic signed [12:0] mix_sin;
  logic signed [12:0] wiped_re;
  logic signed [12:0] wiped_im;

  assign read_sample = snapshot_rdata[SAMPLE_BITS*read_lane_q+:SAMPLE_BITS];
  assign mix_i = 13'(mix_sample_q.i);
  assign mix_q = 13'(mix_sample_q.q);
  assign mix_cos = 13'(mix_cos_q);
  assign mix_sin = 13'(mix_sin_q);
  assign wiped_re = mix_i * mix_cos + mix_q * mix_sin;
  assign wiped_im = mix_q * mix_cos - mix_i * mix_sin;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      read_valid_q <= 1'b0;
      read_kind_q <= FRAME_DRAIN;
      read_lane_q <= '0;
      read_index_q <= '0;
      read_chip_q <= 1'b0;
      mix_valid_q <= 1'b0;
      mix_kind_q <= FRAME_DRAIN;
      mix_sample_q <= '0;
      mix_cos_q <= '0;
      mix_sin_q <= '0;
      mix_chip_q <= 1'b0;
      fft_valid_q <= 1'b0;
      fft_data_q <= '0;
    end else begin
      read_valid_q <= emit;
      read_kind_q <= kind_q;
      read_lane_q <= sample_q[1:0];
      read_index_q <= phase_q[PHASE_W-1-:WIPE_INDEX_W];
      read_chip_q <= window_low_q[chip_pos_q];

      mix_valid_q <= read_valid_q;
      mix_kind_q <= read_kind_q;
      mix_sample_q <= read_sample;
      mix_cos_q <= table_sine(read_index_q + QUARTER_STEPS);
      mix_sin_q <= table_sine(read_index_q);
      mix_chip_q <= read_chip_q;

      fft_valid_q <= mix_valid_q;
      case (mix_kind_q)
        FRAME_SEGMENT: begin
          fft_data_q.re <= ACQ_WORD_W'(wiped_re) <<< WIPE_SHIFT;
          fft_data_q.im <= ACQ_WORD_W'(wiped_im) <<< WIPE_SHIFT;
        end
        FRAME_SPECTRUM: begin
          fft_data_q.re <= mix_chip_q ? -REPLICA_ONE : REPLICA_ONE;
          fft_data_q.im <= '0;
        end
        default: fft_data_q <= '0;
      endcase
    end
  end

  assign fft_valid_o = fft_valid_q;
  assign fft_data_o  = fft_data_q;

  `AZ_ASSERT(chip_fifo_never_full, core_clk_i, core_rst_ni, code_rsp_valid_i |-> chip_fifo_ready)

  `AZ_ASSERT(snapshot_port_shared, core_clk_i, core_rst_ni, !(snapshot_read && capture_write_q))

  `AZ_ASSERT(capture_starts_at_first, core_clk_i, core_rst_ni,
             capturing_q && snap_valid_i |-> (snap_first_i == (capture_index_q == '0)))

  `AZ_ASSERT(abort_while_capturing, core_clk_i, core_rst_ni, capture_abort_i |-> capturing_q)

  // The front end takes a request right behind a capture, but one taken while its reset is seen
  // would drop the last snapshot samples, so the engine requests only once a capture has ended
  `AZ_ASSERT(request_after_capture_end, core_clk_i, core_rst_ni, capture_start_i |-> !capturing_q)

  `AZ_ASSERT(quiet_after_abort, core_clk_i, core_rst_ni,
             capture_abort_q |-> !snap_valid_i && !capture_start_i)

  `AZ_ASSERT(no_sample_outside_capture, core_clk_i, core_rst_ni, snap_valid_i |-> capturing_q)

  `AZ_ASSERT(last_point_flag, core_clk_i, core_rst_ni,
             (state_q == FEED_RUN) |-> (point_last_q == (point_q == LAST_POINT)))

  `AZ_ASSERT(rate_ready_at_bin, core_clk_i, core_rst_ni, enter_bin |-> !multiply_busy_q)

  `AZ_ASSERT(chips_used_up, core_clk_i, core_rst_ni,
             frame_end && (kind_q == FRAME_SPECTRUM) |-> (credit_q == '0) && !chip_fifo_valid)

  `AZ_ASSERT(start_when_idle, core_clk_i, core_rst_ni, start_i |-> (state_q == FEED_IDLE))

  `AZ_COVER(chip_window_empty, core_clk_i, core_rst_ni,
            (state_q == FEED_RUN) && (kind_q == FRAME_SPECTRUM) && (window_count_q == '0))

endmodule
