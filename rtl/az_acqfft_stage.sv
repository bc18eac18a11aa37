// Transform butterfly stage

`include "az_assert.svh"

module az_acqfft_stage
  import az_pkg::*;
#(
    parameter bit INVERSE = 1'b0,
    parameter int unsigned STAGE = 1,
    parameter int unsigned WIDTH = 20,
    parameter int unsigned OFFSET = 2,
    localparam int unsigned SHIFTS_W = $clog2($clog2(ACQ_POINTS) + 2)
) (
    input  logic                       core_clk_i,
    input  logic                       core_rst_ni,
    input  logic                       step_i,
    input  logic        [SHIFTS_W-1:0] frame_shifts_i,
    input  logic signed [   WIDTH-1:0] in_re_i,
    input  logic signed [   WIDTH-1:0] in_im_i,
    output logic        [SHIFTS_W-1:0] frame_shifts_o,
    output logic signed [   WIDTH-1:0] out_re_o,
    output logic signed [   WIDTH-1:0] out_im_o
);

  localparam int unsigned LOG_POINTS = $clog2(ACQ_POINTS);
  localparam int BIT = INVERSE ? STAGE - 1 : LOG_POINTS - STAGE;
  localparam int PREVIOUS_BIT = (STAGE % 2 == 1) ? BIT : INVERSE ? BIT - 1 : BIT + 1;
  localparam int unsigned DEPTH = 2 ** BIT;
  localparam int INDEX_W = (BIT > 0) ? BIT : 1;
  localparam int unsigned SUM_W = WIDTH + 2;
  localparam logic [ACQ_POINT_W-1:0] START = ACQ_POINT_W'((ACQ_POINTS - OFFSET % ACQ_POINTS) % ACQ_POINTS);
  localparam int unsigned RESULT_SUM_RE = 0;
  localparam int unsigned RESULT_SUM_IM = 1;
  localparam int unsigned RESULT_DIFFERENCE_RE = 2;
  localparam int unsigned RESULT_DIFFERENCE_IM = 3;

  logic [ACQ_POINT_W-1:0] position_q;
  logic lower;
  logic rotate;
  logic signed [SUM_W-1:0] top_re;
  logic signed [SUM_W-1:0] top_im;
  logic signed [SUM_W-1:0] operand_re;
  logic signed [SUM_W-1:0] operand_im;
  logic subtract_re;
  logic subtract_im;
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic signed [SUM_W-1:0] difference_re;
  logic signed [SUM_W-1:0] difference_im;
  logic signed [WIDTH-1:0] stored_re;
  logic signed [WIDTH-1:0] stored_im;
  logic [2*WIDTH-1:0] delay_in;
  logic [2*WIDTH-1:0] delay_out;
  logic signed [WIDTH-1:0] out_re_q;
  logic signed [WIDTH-1:0] out_im_q;

  // Count the position of the point at the input, and register its selects a step ahead
  logic [ACQ_POINT_W-1:0] next_position;
  logic lower_q;
  logic rotate_q;

  function automatic logic rotates(logic [ACQ_POINT_W-1:0] position);
    return STAGE % 2 == 0 && position[BIT] && position[PREVIOUS_BIT];
  endfunction

  assign next_position = position_q + 1'b1;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      position_q <= START;
      lower_q <= START[BIT];
      rotate_q <= rotates(START);
    end else if (step_i) begin
      position_q <= next_position;
      lower_q <= next_position[BIT];
      rotate_q <= rotates(next_position);
    end
  end

  // Take the frame's shift while its position 0 is at the input, where no butterfly is formed
  logic [SHIFTS_W-1:0] frame_shifts_q;
  logic [1:0] shift_q;
  logic [1:0] shift_now;

  assign shift_now = (STAGE == 1) ? ((frame_shifts_i > SHIFTS_W'(2)) ? 2'd2 : 2'(frame_shifts_i))
                   : 2'(frame_shifts_i > SHIFTS_W'(STAGE));

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      frame_shifts_q <= SHIFTS_W'(LOG_POINTS + 1);
      shift_q <= (STAGE == 1) ? 2'd2 : 2'd1;
    end else if (step_i && position_q == '0) begin
      frame_shifts_q <= frame_shifts_i;
      shift_q <= shift_now;
    end
  end

  assign frame_shifts_o = frame_shifts_q;

  // Rotate the lower input of the pair's second butterfly by -j, or by +j for the inverse
  assign lower = lower_q;
  assign rotate = rotate_q;

  assign operand_re = rotate ? SUM_W'(in_im_i) : SUM_W'(in_re_i);
  assign operand_im = rotate ? SUM_W'(in_re_i) : SUM_W'(in_im_i);
  assign subtract_re = rotate && INVERSE;
  assign subtract_im = rotate && !INVERSE;

  // Combine the stored upper point with the arriving lower point, rounding off the frame's shift
  logic signed [SUM_W-1:0] half;

  assign half = (shift_q == 2'd0) ? '0 : SUM_W'(1) <<< (shift_q - 1'b1);
  assign top_re = SUM_W'($signed(delay_out[WIDTH-1:0]));
  assign top_im = SUM_W'($signed(delay_out[2*WIDTH-1:WIDTH]));
  assign sum_re = (subtract_re ? top_re - operand_re : top_re + operand_re) + half;
  assign sum_im = (subtract_im ? top_im - operand_im : top_im + operand_im) + half;
  assign difference_re = (subtract_re ? top_re + operand_re : top_re - operand_re) + half;
  assign difference_im = (subtract_im ? top_im + operand_im : top_im - operand_im) + half;

  // Saturate the shifted sum and difference to the data word
  logic signed [SUM_W-1:0] shifted[4];
  logic signed [WIDTH-1:0] limited[4];
  logic [3:0] saturated;

  assign shifted[RESULT_SUM_RE] = sum_re >>> shift_q;
  assign shifted[RESULT_SUM_IM] = sum_im >>> shift_q;
  assign shifted[RESULT_DIFFERENCE_RE] = difference_re >>> shift_q;
  assign shifted[RESULT_DIFFERENCE_IM] = difference_im >>> shift_q;

  for (genvar i = 0; i < 4; i++) begin : gen_saturate
    az_saturate #(
        .IN_W (SUM_W),
        .OUT_W(WIDTH)
    ) u_saturate (
        .value_i    (shifted[i]),
        .value_o    (limited[i]),
        .saturated_o(saturated[i])
    );
  end

  // Store the upper point, or the difference for the second half
  assign stored_re = lower ? limited[RESULT_DIFFERENCE_RE] : in_re_i;
  assign stored_im = lower ? limited[RESULT_DIFFERENCE_IM] : in_im_i;
  assign delay_in  = {stored_im, stored_re};

  az_acqfft_delay #(
      .WIDTH(2 * WIDTH),
      .DEPTH(DEPTH),
      .START(int'(START) % DEPTH)
  ) u_delay (
      .core_clk_i (core_clk_i),
      .core_rst_ni(core_rst_ni),
      .step_i     (step_i),
      .index_i    (INDEX_W'(position_q)),
      .data_i     (delay_in),
      .data_o     (delay_out)
  );

  // Send the sum now and the stored difference a half block later
  always_ff @(posedge core_clk_i) begin
    if (step_i) begin
      out_re_q <= lower ? limited[RESULT_SUM_RE] : delay_out[WIDTH-1:0];
      out_im_q <= lower ? limited[RESULT_SUM_IM] : delay_out[2*WIDTH-1:WIDTH];
    end
  end

  assign out_re_o = out_re_q;
  assign out_im_o = out_im_q;

  logic saturates;

  assign saturates = lower && saturated != '0;

  `AZ_ASSERT(selects_in_step, core_clk_i, core_rst_ni,
             lower_q == position_q[BIT] && rotate_q == rotates(position_q))
  `AZ_ASSERT(shift_in_range, core_clk_i, core_rst_ni, shift_q <= ((STAGE == 1) ? 2'd2 : 2'd1))
  `AZ_COVER(stage_saturated, core_clk_i, core_rst_ni, step_i && saturates)

endmodule
