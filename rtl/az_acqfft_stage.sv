// Transform butterfly stage

`include "az_assert.svh"

module az_acqfft_stage
  import az_pkg::*;
#(
    parameter bit INVERSE = 1'b0,
    parameter int unsigned STAGE = 1,
    parameter int unsigned IN_W = 18,
    parameter int unsigned OUT_W = 19,
    parameter int unsigned OFFSET = 1
) (
    input  logic                    core_clk_i,
    input  logic                    core_rst_ni,
    input  logic                    step_i,
    input  logic signed [ IN_W-1:0] in_re_i,
    input  logic signed [ IN_W-1:0] in_im_i,
    output logic signed [OUT_W-1:0] out_re_o,
    output logic signed [OUT_W-1:0] out_im_o
);

  localparam int unsigned LOG_POINTS = $clog2(ACQ_POINTS);
  localparam int BIT = INVERSE ? STAGE - 1 : LOG_POINTS - STAGE;
  localparam int PREVIOUS_BIT = (STAGE % 2 == 1) ? BIT : INVERSE ? BIT - 1 : BIT + 1;
  localparam int unsigned DEPTH = 2 ** BIT;
  localparam int INDEX_W = (BIT > 0) ? BIT : 1;
  localparam logic [ACQ_POINT_W-1:0] START = ACQ_POINT_W'((ACQ_POINTS - OFFSET % ACQ_POINTS) % ACQ_POINTS);

  logic [ACQ_POINT_W-1:0] position_q;
  logic lower;
  logic rotate;
  logic signed [OUT_W-1:0] top_re;
  logic signed [OUT_W-1:0] top_im;
  logic signed [OUT_W-1:0] operand_re;
  logic signed [OUT_W-1:0] operand_im;
  logic subtract_re;
  logic subtract_im;
  logic signed [OUT_W-1:0] sum_re;
  logic signed [OUT_W-1:0] sum_im;
  logic signed [OUT_W-1:0] difference_re;
  logic signed [OUT_W-1:0] difference_im;
  logic [2*OUT_W-1:0] delay_in;
  logic [2*OUT_W-1:0] delay_out;
  logic signed [OUT_W-1:0] out_re_q;
  logic signed [OUT_W-1:0] out_im_q;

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

  // Rotate the lower input of the pair's second butterfly by -j, or by +j for the inverse
  assign lower = lower_q;
  assign rotate = rotate_q;

  assign operand_re = rotate ? OUT_W'(in_im_i) : OUT_W'(in_re_i);
  assign operand_im = rotate ? OUT_W'(in_re_i) : OUT_W'(in_im_i);
  assign subtract_re = rotate && INVERSE;
  assign subtract_im = rotate && !INVERSE;

  // Combine the stored upper point with the arriving lower point
  assign top_re = $signed(delay_out[OUT_W-1:0]);
  assign top_im = $signed(delay_out[2*OUT_W-1:OUT_W]);
  assign sum_re = subtract_re ? top_re - operand_re : top_re + operand_re;
  assign sum_im = subtract_im ? top_im - operand_im : top_im + operand_im;
  assign difference_re = subtract_re ? top_re + operand_re : top_re - operand_re;
  assign difference_im = subtract_im ? top_im + operand_im : top_im - operand_im;

  // Store the upper point, or the difference for the second half
  assign delay_in = lower ? {difference_im, difference_re} : {OUT_W'(in_im_i), OUT_W'(in_re_i)};

  az_acqfft_delay #(
      .WIDTH(2 * OUT_W),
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
      out_re_q <= lower ? sum_re : top_re;
      out_im_q <= lower ? sum_im : top_im;
    end
  end

  assign out_re_o = out_re_q;
  assign out_im_o = out_im_q;

  `AZ_ASSERT(selects_in_step, core_clk_i, core_rst_ni,
             lower_q == position_q[BIT] && rotate_q == rotates(position_q))

endmodule
