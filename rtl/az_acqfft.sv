// Acquisition transform

`include "az_assert.svh"

module az_acqfft
  import az_pkg::*;
#(
    parameter bit INVERSE = 1'b0
) (
    input  logic                      core_clk_i,
    input  logic                      core_rst_ni,
    input  logic                      in_valid_i,
    input  acq_cplx_t                 in_data_i,
    input  logic      [ACQ_EXP_W-1:0] in_exponent_i,
    input  logic      [ACQ_EXP_W-1:0] in_bound_i,
    output logic                      out_valid_o,
    output logic                      out_first_o,
    output acq_cplx_t                 out_data_o,
    output logic      [ACQ_EXP_W-1:0] out_exponent_o,
    output logic                      out_saturated_o
);

  localparam int unsigned LOG_POINTS = $clog2(ACQ_POINTS);
  localparam int unsigned WORD_W = ACQ_WORD_W;
  localparam int unsigned DATA_W = 20;
  localparam int unsigned MAX_BOUND = DATA_W - 3;
  localparam int unsigned BOUND_W = $clog2(MAX_BOUND + 1);
  localparam int unsigned SHIFTS_W = $clog2(LOG_POINTS + 2);
  localparam int unsigned RUN_W = ACQ_EXP_W + 1;
  localparam int unsigned ROUND_W = $clog2(DATA_W + 1);
  localparam int unsigned ROTATE_STEPS = 3;
  localparam int unsigned MAGNITUDE_W = WORD_W + LOG_POINTS + 1;
  localparam int unsigned MARGIN_SHIFT = 12;
  localparam int unsigned MARGIN = 31;

  function automatic int unsigned stage_depth(int unsigned s);
    return INVERSE ? 2 ** (s - 1) : 2 ** (LOG_POINTS - s);
  endfunction

  function automatic bit has_twiddle(int unsigned s);
    return s % 2 == 0 && s < LOG_POINTS;
  endfunction

  // Steps from the input port to the input of stage s; stage 14 is the output rounding
  function automatic int unsigned stage_offset(int unsigned s);
    int unsigned offset = 2;
    for (int unsigned k = 1; k < s; k++) begin
      offset += stage_depth(k) + 1 + (has_twiddle(k) ? ROTATE_STEPS : 0);
    end
    return offset;
  endfunction

  localparam int unsigned SCALE_OFFSET = stage_offset(LOG_POINTS + 1);
  localparam int unsigned LATENCY = SCALE_OFFSET;
  localparam logic [ACQ_POINT_W-1:0] LAST_POINT = ACQ_POINT_W'(ACQ_POINTS - 1);
  localparam logic [ACQ_POINT_W-1:0] SCALE_START =
      ACQ_POINT_W'((ACQ_POINTS - SCALE_OFFSET % ACQ_POINTS) % ACQ_POINTS);
  localparam int unsigned FILL_W = $clog2(LATENCY + 1);

  logic step;
  assign step = in_valid_i;

  // Register the input and the bounds of its frame
  logic [ACQ_POINT_W-1:0] in_position_q;
  logic input_first_q;
  logic input_last_q;
  acq_cplx_t input_q;
  logic [ACQ_EXP_W-1:0] input_exponent_q;
  logic [BOUND_W-1:0] input_bound_q;
  logic [BOUND_W-1:0] bound_now;

  assign bound_now = (in_bound_i > ACQ_EXP_W'(MAX_BOUND)) ? BOUND_W'(MAX_BOUND) : in_bound_i;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      in_position_q <= '0;
      input_first_q <= 1'b0;
      input_last_q <= 1'b0;
      input_exponent_q <= ACQ_EXP_W'(15);
      input_bound_q <= BOUND_W'(MAX_BOUND);
    end else if (step) begin
      in_position_q <= in_position_q + 1'b1;
      input_first_q <= in_position_q == '0;
      input_last_q  <= in_position_q == LAST_POINT;
      if (in_position_q == '0) begin
        input_exponent_q <= in_exponent_i;
        input_bound_q <= bound_now;
      end
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (step) begin
      input_q <= in_data_i;
    end
  end

  // Raise each part to the top of the data word
  localparam int unsigned RAISED_W = WORD_W + DATA_W - 1;

  logic [BOUND_W-1:0] raise;
  logic signed [RAISED_W-1:0] raised_re;
  logic signed [RAISED_W-1:0] raised_im;
  logic signed [DATA_W-1:0] scaled_re;
  logic signed [DATA_W-1:0] scaled_im;
  logic over_re;
  logic over_im;
  logic signed [DATA_W-1:0] scaled_re_q;
  logic signed [DATA_W-1:0] scaled_im_q;
  logic part_over_q;

  assign raise = BOUND_W'(DATA_W - 1) - input_bound_q;
  assign raised_re = RAISED_W'(input_q.re) <<< raise;
  assign raised_im = RAISED_W'(input_q.im) <<< raise;

  az_saturate #(
      .IN_W (RAISED_W),
      .OUT_W(DATA_W)
  ) u_scaled_re (
      .value_i    (raised_re),
      .value_o    (scaled_re),
      .saturated_o(over_re)
  );

  az_saturate #(
      .IN_W (RAISED_W),
      .OUT_W(DATA_W)
  ) u_scaled_im (
      .value_i    (raised_im),
      .value_o    (scaled_im),
      .saturated_o(over_im)
  );

  always_ff @(posedge core_clk_i) begin
    if (step) begin
      scaled_re_q <= scaled_re;
      scaled_im_q <= scaled_im;
    end
  end

  // Count the stage shifts of the frame, L = e + 17 - q, at most 14
  logic [RUN_W-1:0] run;
  logic [SHIFTS_W-1:0] frame_shifts_q;

  assign run = RUN_W'(input_exponent_q) + RUN_W'(MAX_BOUND) - RUN_W'(input_bound_q);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      frame_shifts_q <= SHIFTS_W'(LOG_POINTS + 1);
      part_over_q <= 1'b0;
    end else if (step) begin
      if (input_first_q) begin
        frame_shifts_q <= (run > RUN_W'(LOG_POINTS + 1)) ? SHIFTS_W'(LOG_POINTS + 1)
                        : SHIFTS_W'(run);
      end
      part_over_q <= over_re || over_im;
    end
  end

  // Sum |re| + |im| over the frame and note any part outside its bound
  logic [WORD_W-1:0] abs_re_q;
  logic [WORD_W-1:0] abs_im_q;
  logic abs_first_q;
  logic abs_last_q;
  logic [MAGNITUDE_W-1:0] magnitude_q;
  logic over_q;
  logic magnitude_done_q;
  logic [ACQ_EXP_W-1:0] magnitude_exponent_q;
  logic [BOUND_W-1:0] magnitude_bound_q;

  always_ff @(posedge core_clk_i) begin
    if (step) begin
      abs_re_q <= input_q.re[WORD_W-1] ? -input_q.re : input_q.re;
      abs_im_q <= input_q.im[WORD_W-1] ? -input_q.im : input_q.im;
    end
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      abs_first_q <= 1'b0;
      abs_last_q <= 1'b0;
      magnitude_q <= '0;
      over_q <= 1'b0;
      magnitude_done_q <= 1'b0;
      magnitude_exponent_q <= ACQ_EXP_W'(15);
      magnitude_bound_q <= BOUND_W'(MAX_BOUND);
    end else if (step) begin
      abs_first_q <= input_first_q;
      abs_last_q <= input_last_q;
      magnitude_q <= (abs_first_q ? '0 : magnitude_q) + MAGNITUDE_W'(abs_re_q)
          + MAGNITUDE_W'(abs_im_q);
      over_q <= (abs_first_q ? 1'b0 : over_q) || part_over_q;
      magnitude_done_q <= abs_last_q;
      if (abs_first_q) begin
        magnitude_exponent_q <= input_exponent_q;
        magnitude_bound_q <= input_bound_q;
      end
    end
  end

  // Flag the frame when B >= 31 x 2^(12+e) or a part broke its bound
  localparam int unsigned TOP_W = MAGNITUDE_W - MARGIN_SHIFT;

  logic [TOP_W-1:0] magnitude_top;
  logic [RUN_W-1:0] pending_run;
  logic pending_saturated_q;
  logic [ACQ_EXP_W-1:0] pending_exponent_q;
  logic [ROUND_W-1:0] pending_round_q;

  assign magnitude_top = TOP_W'(magnitude_q >> MARGIN_SHIFT) >> magnitude_exponent_q;
  assign pending_run = RUN_W'(magnitude_exponent_q) + RUN_W'(MAX_BOUND) - RUN_W'(magnitude_bound_q);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      pending_saturated_q <= 1'b0;
      pending_exponent_q <= '0;
      pending_round_q <= ROUND_W'(2);
    end else if (step && magnitude_done_q) begin
      pending_saturated_q <= over_q || magnitude_top >= TOP_W'(MARGIN);
      pending_exponent_q  <= magnitude_exponent_q;
      // Round by r = L + 2 - min(L, 14), which gives 0 for any r of 20 or more
      if (pending_run <= RUN_W'(LOG_POINTS + 1)) begin
        pending_round_q <= ROUND_W'(2);
      end else if (pending_run >= RUN_W'(DATA_W + LOG_POINTS - 1)) begin
        pending_round_q <= ROUND_W'(DATA_W);
      end else begin
        pending_round_q <= ROUND_W'(pending_run - RUN_W'(LOG_POINTS - 1));
      end
    end
  end

  // Run the stages
  logic signed [DATA_W-1:0] chain_re[LOG_POINTS+1];
  logic signed [DATA_W-1:0] chain_im[LOG_POINTS+1];
  logic [SHIFTS_W-1:0] chain_shifts[LOG_POINTS+1];

  assign chain_re[0] = scaled_re_q;
  assign chain_im[0] = scaled_im_q;
  assign chain_shifts[0] = frame_shifts_q;

  for (genvar s = 1; s <= LOG_POINTS; s++) begin : gen_stage
    logic signed [DATA_W-1:0] stage_re;
    logic signed [DATA_W-1:0] stage_im;

    az_acqfft_stage #(
        .INVERSE(INVERSE),
        .STAGE  (s),
        .WIDTH  (DATA_W),
        .OFFSET (stage_offset(s))
    ) u_stage (
        .core_clk_i    (core_clk_i),
        .core_rst_ni   (core_rst_ni),
        .step_i        (step),
        .frame_shifts_i(chain_shifts[s-1]),
        .in_re_i       (chain_re[s-1]),
        .in_im_i       (chain_im[s-1]),
        .frame_shifts_o(chain_shifts[s]),
        .out_re_o      (stage_re),
        .out_im_o      (stage_im)
    );

    if (has_twiddle(s)) begin : gen_twiddle
      az_acqfft_rotate #(
          .INVERSE(INVERSE),
          .STAGE  (s),
          .WIDTH  (DATA_W),
          .OFFSET (stage_offset(s) + stage_depth(s) + 1)
      ) u_rotate (
          .core_clk_i (core_clk_i),
          .core_rst_ni(core_rst_ni),
          .step_i     (step),
          .in_re_i    (stage_re),
          .in_im_i    (stage_im),
          .out_re_o   (chain_re[s]),
          .out_im_o   (chain_im[s])
      );
    end else begin : gen_direct
      assign chain_re[s] = stage_re;
      assign chain_im[s] = stage_im;
    end
  end

  // The last stage's count of frame shifts is not needed past it
  logic unused_shifts;
  assign unused_shifts = ^chain_shifts[LOG_POINTS];

  // Take the frame's output rounding, exponent and flag with its first point
  logic [ACQ_POINT_W-1:0] scale_position_q;
  logic [ROUND_W-1:0] frame_round_q;
  logic [ACQ_EXP_W-1:0] frame_exponent_q;
  logic frame_saturated_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      scale_position_q <= SCALE_START;
      frame_round_q <= ROUND_W'(2);
      frame_exponent_q <= '0;
      frame_saturated_q <= 1'b0;
    end else if (step) begin
      scale_position_q <= scale_position_q + 1'b1;
      if (scale_position_q == LAST_POINT) begin
        frame_round_q <= pending_round_q;
        frame_exponent_q <= pending_exponent_q;
        frame_saturated_q <= pending_saturated_q;
      end
    end
  end

  // Shift to one bit above the rounding point, then round and saturate
  logic signed [DATA_W-1:0] shifted_re;
  logic signed [DATA_W-1:0] shifted_im;
  logic signed [DATA_W-1:0] rounded_re;
  logic signed [DATA_W-1:0] rounded_im;
  logic signed [WORD_W-1:0] word_re;
  logic signed [WORD_W-1:0] word_im;
  logic word_over_re;
  logic word_over_im;
  logic output_saturates;

  assign shifted_re = chain_re[LOG_POINTS] >>> (frame_round_q - 1'b1);
  assign shifted_im = chain_im[LOG_POINTS] >>> (frame_round_q - 1'b1);
  assign rounded_re = (shifted_re + DATA_W'(1)) >>> 1;
  assign rounded_im = (shifted_im + DATA_W'(1)) >>> 1;

  az_saturate #(
      .IN_W (DATA_W),
      .OUT_W(WORD_W)
  ) u_word_re (
      .value_i    (rounded_re),
      .value_o    (word_re),
      .saturated_o(word_over_re)
  );

  az_saturate #(
      .IN_W (DATA_W),
      .OUT_W(WORD_W)
  ) u_word_im (
      .value_i    (rounded_im),
      .value_o    (word_im),
      .saturated_o(word_over_im)
  );

  assign output_saturates = word_over_re || word_over_im;

  // Present the output
  logic [FILL_W-1:0] fill_q;
  logic out_valid_q;
  logic out_first_q;
  acq_cplx_t out_data_q;
  logic [ACQ_EXP_W-1:0] out_exponent_q;
  logic out_saturated_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      fill_q <= '0;
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_exponent_q <= '0;
      out_saturated_q <= 1'b0;
    end else begin
      out_valid_q <= step && fill_q == FILL_W'(LATENCY);
      if (step) begin
        if (fill_q != FILL_W'(LATENCY)) begin
          fill_q <= fill_q + 1'b1;
        end
        out_first_q <= scale_position_q == '0;
        out_exponent_q <= frame_exponent_q;
        out_saturated_q <= frame_saturated_q;
      end
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (step) begin
      out_data_q.re <= word_re;
      out_data_q.im <= word_im;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_first_o = out_first_q && out_valid_q;
  assign out_data_o = out_data_q;
  assign out_exponent_o = out_exponent_q;
  assign out_saturated_o = out_saturated_q;

  `AZ_ASSERT(valid_known, core_clk_i, core_rst_ni, !$isunknown(in_valid_i))
  `AZ_ASSERT(input_known, core_clk_i, core_rst_ni, in_valid_i |-> !$isunknown(in_data_i))
  `AZ_ASSERT(bounds_known, core_clk_i, core_rst_ni,
             in_valid_i && in_position_q == '0 |-> !$isunknown({in_exponent_i, in_bound_i}))
  `AZ_ASSERT(output_known, core_clk_i, core_rst_ni, out_valid_o |-> !$isunknown(out_data_o))
  `AZ_ASSERT(first_is_valid, core_clk_i, core_rst_ni, out_first_o |-> out_valid_o)
  `AZ_ASSERT(exponent_per_frame, core_clk_i, core_rst_ni,
             $changed({out_exponent_q, out_saturated_q}) |-> out_first_q)
  `AZ_ASSERT(output_saturation_flagged, core_clk_i, core_rst_ni,
             step && fill_q == FILL_W'(LATENCY) && output_saturates |-> frame_saturated_q)
  `AZ_ASSERT(round_in_range, core_clk_i, core_rst_ni,
             frame_round_q >= ROUND_W'(2) && frame_round_q <= ROUND_W'(DATA_W))
  `AZ_COVER(output_saturated, core_clk_i, core_rst_ni, step && output_saturates)
  `AZ_COVER(frame_flagged, core_clk_i, core_rst_ni, out_first_o && out_saturated_o)

endmodule
