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
    output logic                      out_valid_o,
    output logic                      out_first_o,
    output acq_cplx_t                 out_data_o,
    output logic      [ACQ_EXP_W-1:0] out_exponent_o,
    output logic                      out_saturated_o
);

  localparam int unsigned LOG_POINTS = $clog2(ACQ_POINTS);
  localparam int unsigned WORD_W = ACQ_WORD_W;
  localparam int unsigned FRACTION_W = 6;
  localparam int unsigned TWIDDLE_SHIFT = 14;
  localparam int unsigned ROTATE_STEPS = 3;
  localparam int unsigned MAX_W = WORD_W + LOG_POINTS + 1 + FRACTION_W;
  localparam int unsigned MAGNITUDE_W = WORD_W + LOG_POINTS + 1;

  // Width of the data after stage s, before any twiddle
  function automatic int unsigned stage_width(int unsigned s);
    if (s <= 2) return WORD_W + s;
    return WORD_W + s + 1 + FRACTION_W;
  endfunction

  // Width after stage s and its twiddle; the first twiddle adds a bit and the fraction
  function automatic int unsigned chain_width(int unsigned s);
    if (s == 2) return WORD_W + 3 + FRACTION_W;
    return stage_width(s);
  endfunction

  function automatic int unsigned stage_depth(int unsigned s);
    return INVERSE ? 2 ** (s - 1) : 2 ** (LOG_POINTS - s);
  endfunction

  function automatic bit has_twiddle(int unsigned s);
    return s % 2 == 0 && s < LOG_POINTS;
  endfunction

  // Steps from the input port to the input of stage s; stage 14 is the output scaler
  function automatic int unsigned stage_offset(int unsigned s);
    int unsigned offset = 1;
    for (int unsigned k = 1; k < s; k++) begin
      offset += stage_depth(k) + 1 + (has_twiddle(k) ? ROTATE_STEPS : 0);
    end
    return offset;
  endfunction

  localparam int unsigned SCALE_OFFSET = stage_offset(LOG_POINTS + 1);
  localparam int unsigned LATENCY = SCALE_OFFSET + 1;
  localparam logic [ACQ_POINT_W-1:0] LAST_POINT = ACQ_POINT_W'(ACQ_POINTS - 1);
  localparam logic [ACQ_POINT_W-1:0] SCALE_START =
      ACQ_POINT_W'((ACQ_POINTS - SCALE_OFFSET % ACQ_POINTS) % ACQ_POINTS);
  localparam int unsigned FILL_W = $clog2(LATENCY + 1);

  logic step;
  assign step = in_valid_i;

  // Register the input
  logic [ACQ_POINT_W-1:0] in_position_q;
  logic input_first_q;
  logic input_last_q;
  acq_cplx_t input_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      in_position_q <= '0;
      input_first_q <= 1'b0;
      input_last_q  <= 1'b0;
    end else if (step) begin
      in_position_q <= in_position_q + 1'b1;
      input_first_q <= in_position_q == '0;
      input_last_q  <= in_position_q == LAST_POINT;
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (step) begin
      input_q <= in_data_i;
    end
  end

  // Sum |re| + |im| over the frame
  logic [WORD_W-1:0] abs_re_q;
  logic [WORD_W-1:0] abs_im_q;
  logic abs_first_q;
  logic abs_last_q;
  logic [MAGNITUDE_W-1:0] magnitude_q;
  logic magnitude_done_q;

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
      magnitude_done_q <= 1'b0;
    end else if (step) begin
      abs_first_q <= input_first_q;
      abs_last_q <= input_last_q;
      magnitude_q <= (abs_first_q ? '0 : magnitude_q) + MAGNITUDE_W'(abs_re_q)
          + MAGNITUDE_W'(abs_im_q);
      magnitude_done_q <= abs_last_q;
    end
  end

  // Choose the frame exponent from the sum's bit length
  logic [$clog2(MAGNITUDE_W+1)-1:0] length;
  logic [ACQ_EXP_W-1:0] exponent;
  logic [ACQ_EXP_W-1:0] pending_exponent_q;
  logic [ACQ_EXP_W-1:0] frame_exponent_q;

  always_comb begin
    length = '0;
    for (int i = 0; i < MAGNITUDE_W; i++) begin
      if (magnitude_q[i]) begin
        length = $bits(length)'(i + 1);
      end
    end
  end

  assign exponent = (int'(length) > WORD_W - 1) ? ACQ_EXP_W'(length - (WORD_W - 1)) : '0;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      pending_exponent_q <= '0;
    end else if (step && magnitude_done_q) begin
      pending_exponent_q <= exponent;
    end
  end

  // Run the stages
  logic signed [MAX_W-1:0] chain_re[LOG_POINTS+1];
  logic signed [MAX_W-1:0] chain_im[LOG_POINTS+1];

  assign chain_re[0] = MAX_W'(input_q.re);
  assign chain_im[0] = MAX_W'(input_q.im);

  for (genvar s = 1; s <= LOG_POINTS; s++) begin : gen_stage
    localparam int unsigned IN_W = chain_width(s - 1);
    localparam int unsigned OUT_W = stage_width(s);

    logic signed [OUT_W-1:0] stage_re;
    logic signed [OUT_W-1:0] stage_im;

    az_acqfft_stage #(
        .INVERSE(INVERSE),
        .STAGE  (s),
        .IN_W   (IN_W),
        .OUT_W  (OUT_W),
        .OFFSET (stage_offset(s))
    ) u_stage (
        .core_clk_i (core_clk_i),
        .core_rst_ni(core_rst_ni),
        .step_i     (step),
        .in_re_i    (chain_re[s-1][IN_W-1:0]),
        .in_im_i    (chain_im[s-1][IN_W-1:0]),
        .out_re_o   (stage_re),
        .out_im_o   (stage_im)
    );

    if (has_twiddle(s)) begin : gen_twiddle
      localparam int unsigned ROTATED_W = chain_width(s);

      logic signed [ROTATED_W-1:0] rotated_re;
      logic signed [ROTATED_W-1:0] rotated_im;

      az_acqfft_rotate #(
          .INVERSE(INVERSE),
          .STAGE  (s),
          .IN_W   (OUT_W),
          .OUT_W  (ROTATED_W),
          .SHIFT  (s == 2 ? TWIDDLE_SHIFT - FRACTION_W : TWIDDLE_SHIFT),
          .OFFSET (stage_offset(s) + stage_depth(s) + 1)
      ) u_rotate (
          .core_clk_i (core_clk_i),
          .core_rst_ni(core_rst_ni),
          .step_i     (step),
          .in_re_i    (stage_re),
          .in_im_i    (stage_im),
          .out_re_o   (rotated_re),
          .out_im_o   (rotated_im)
      );

      assign chain_re[s] = MAX_W'(rotated_re);
      assign chain_im[s] = MAX_W'(rotated_im);
    end else if (OUT_W < MAX_W) begin : gen_extend
      assign chain_re[s] = MAX_W'(stage_re);
      assign chain_im[s] = MAX_W'(stage_im);
    end else begin : gen_direct
      assign chain_re[s] = stage_re;
      assign chain_im[s] = stage_im;
    end
  end

  // Shift by the frame exponent to one bit above the rounding point, then round
  localparam int unsigned SHIFTED_W = MAX_W - FRACTION_W + 1;
  localparam logic signed [SHIFTED_W-1:0] WORD_MAX = SHIFTED_W'(2 ** (WORD_W - 1) - 1);
  localparam logic signed [SHIFTED_W-1:0] WORD_MIN = -SHIFTED_W'(2 ** (WORD_W - 1));

  logic [ACQ_POINT_W-1:0] scale_position_q;
  logic signed [SHIFTED_W-1:0] shifted_re_q;
  logic signed [SHIFTED_W-1:0] shifted_im_q;
  logic [ACQ_EXP_W-1:0] shifted_exponent_q;
  logic shifted_first_q;
  logic [ACQ_EXP_W:0] shift;
  logic signed [SHIFTED_W-1:0] rounded_re;
  logic signed [SHIFTED_W-1:0] rounded_im;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      scale_position_q <= SCALE_START;
      frame_exponent_q <= '0;
      shifted_exponent_q <= '0;
      shifted_first_q <= 1'b0;
    end else if (step) begin
      scale_position_q <= scale_position_q + 1'b1;
      if (scale_position_q == LAST_POINT) begin
        frame_exponent_q <= pending_exponent_q;
      end
      shifted_exponent_q <= frame_exponent_q;
      shifted_first_q <= scale_position_q == '0;
    end
  end

  assign shift = (ACQ_EXP_W + 1)'(frame_exponent_q) + (ACQ_EXP_W + 1)'(FRACTION_W - 1);

  always_ff @(posedge core_clk_i) begin
    if (step) begin
      shifted_re_q <= SHIFTED_W'(chain_re[LOG_POINTS] >>> shift);
      shifted_im_q <= SHIFTED_W'(chain_im[LOG_POINTS] >>> shift);
    end
  end

  assign rounded_re = (shifted_re_q + SHIFTED_W'(1)) >>> 1;
  assign rounded_im = (shifted_im_q + SHIFTED_W'(1)) >>> 1;

  // Saturate and present the output
  logic [FILL_W-1:0] fill_q;
  logic out_valid_q;
  logic out_first_q;
  acq_cplx_t out_data_q;
  logic [ACQ_EXP_W-1:0] out_exponent_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      fill_q <= '0;
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_exponent_q <= '0;
    end else begin
      out_valid_q <= step && fill_q == FILL_W'(LATENCY);
      if (step) begin
        if (fill_q != FILL_W'(LATENCY)) begin
          fill_q <= fill_q + 1'b1;
        end
        out_first_q <= shifted_first_q;
        out_exponent_q <= shifted_exponent_q;
      end
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (step) begin
      out_data_q.re <= rounded_re > WORD_MAX ? WORD_W'(WORD_MAX)
                     : rounded_re < WORD_MIN ? WORD_W'(WORD_MIN) : WORD_W'(rounded_re);
      out_data_q.im <= rounded_im > WORD_MAX ? WORD_W'(WORD_MAX)
                     : rounded_im < WORD_MIN ? WORD_W'(WORD_MIN) : WORD_W'(rounded_im);
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_first_o = out_first_q && out_valid_q;
  assign out_data_o = out_data_q;
  assign out_exponent_o = out_exponent_q;

  // Flag no frame until the scaling inside the pipeline defines the saturation
  assign out_saturated_o = 1'b0;

  `AZ_ASSERT(valid_known, core_clk_i, core_rst_ni, !$isunknown(in_valid_i))
  `AZ_ASSERT(input_known, core_clk_i, core_rst_ni, in_valid_i |-> !$isunknown(in_data_i))
  `AZ_ASSERT(output_known, core_clk_i, core_rst_ni, out_valid_o |-> !$isunknown(out_data_o))
  `AZ_ASSERT(first_is_valid, core_clk_i, core_rst_ni, out_first_o |-> out_valid_o)
  `AZ_ASSERT(exponent_per_frame, core_clk_i, core_rst_ni, $changed(out_exponent_q) |-> out_first_q)
  `AZ_ASSERT(exponent_in_range, core_clk_i, core_rst_ni,
             out_exponent_q <= ACQ_EXP_W'(MAGNITUDE_W - (WORD_W - 1)))
  `AZ_COVER(output_saturated, core_clk_i, core_rst_ni,
            step && (rounded_re > WORD_MAX || rounded_re < WORD_MIN))

endmodule
