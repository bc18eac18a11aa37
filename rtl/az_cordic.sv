// Pipelined vectoring CORDIC

`include "az_assert.svh"

module az_cordic
  import az_pkg::*;
  import az_loop_pkg::*;
#(
    parameter int unsigned TAG_WIDTH = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        in_valid_i,
    input logic                        in_linear_i,
    input logic signed [ CORDIC_W-1:0] in_x_i,
    input logic signed [ CORDIC_W-1:0] in_y_i,
    input logic        [TAG_WIDTH-1:0] in_tag_i,

    output logic                        out_valid_o,
    output logic        [TAG_WIDTH-1:0] out_tag_o,
    output logic signed [ CORDIC_W-1:0] out_x_o,
    output logic signed [  ANGLE_W-1:0] out_z_o
);

  localparam logic signed [ANGLE_W-1:0] HALF_CYCLE = ANGLE_W'(1 << 23);
  localparam int unsigned SPLIT_W = CORDIC_W / 2;
  localparam int unsigned HIGH_W = CORDIC_W - SPLIT_W;

  // Angle of each circular step in 2^-24 cycles
  function automatic logic signed [ANGLE_W-1:0] step_angle(int unsigned step, logic linear);
    logic signed [ANGLE_W-1:0] angle;
    if (linear) begin
      return ANGLE_W'(1 << (24 - step));
    end
    case (step)
      0: angle = 2097152;
      1: angle = 1238021;
      2: angle = 654136;
      3: angle = 332050;
      4: angle = 166669;
      5: angle = 83416;
      6: angle = 41718;
      7: angle = 20860;
      8: angle = 10430;
      9: angle = 5215;
      10: angle = 2608;
      11: angle = 1304;
      12: angle = 652;
      13: angle = 326;
      14: angle = 163;
      15: angle = 81;
      16: angle = 41;
      default: angle = 20;
    endcase
    return angle;
  endfunction

  logic                        valid_q [CORDIC_STEPS+1];
  logic                        linear_q[CORDIC_STEPS+1];
  logic        [TAG_WIDTH-1:0] tag_q   [CORDIC_STEPS+1];
  logic signed [ CORDIC_W-1:0] x_q     [CORDIC_STEPS+1];
  logic signed [ CORDIC_W-1:0] y_q     [CORDIC_STEPS+1];
  logic signed [  ANGLE_W-1:0] z_q     [CORDIC_STEPS+1];

  // Rotate the left half-plane by half a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    linear_q[0] <= in_linear_i;
    tag_q[0]    <= in_tag_i;
    if (!in_linear_i && in_x_i < 0) begin
      x_q[0] <= -in_x_i;
      y_q[0] <= -in_y_i;
      z_q[0] <= (in_y_i >= 0) ? HALF_CYCLE : -HALF_CYCLE;
    end else begin
      x_q[0] <= in_x_i;
      y_q[0] <= in_y_i;
      z_q[0] <= '0;
    end
  end

  // Split the first step's carries over two stages
  //   Step 0 adds full-width operands, and the sign of y fans out ahead of the adders, so its
  //   carry chains are cut in half to meet the clock.
  logic                        split_valid_q;
  logic                        split_linear_q;
  logic        [TAG_WIDTH-1:0] split_tag_q;
  logic        [    SPLIT_W:0] x_low_q;
  logic        [    SPLIT_W:0] y_low_q;
  logic        [   HIGH_W-1:0] x_high_q;
  logic        [   HIGH_W-1:0] x_operand_q;
  logic        [   HIGH_W-1:0] y_high_q;
  logic        [   HIGH_W-1:0] y_operand_q;
  logic signed [  ANGLE_W-1:0] z_split_q;
  logic                        first_up;
  logic        [ CORDIC_W-1:0] x_operand;
  logic        [ CORDIC_W-1:0] y_operand;
  logic                        x_carry;

  assign first_up  = y_q[0] >= 0;
  assign x_operand = linear_q[0] ? '0 : (first_up ? y_q[0] : ~y_q[0]);
  assign x_carry   = !linear_q[0] && !first_up;
  assign y_operand = first_up ? ~x_q[0] : x_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
      valid_q[1]    <= 1'b0;
    end else begin
      split_valid_q <= valid_q[0];
      valid_q[1]    <= split_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    split_linear_q <= linear_q[0];
    split_tag_q <= tag_q[0];
    x_low_q        <= {1'b0, x_q[0][SPLIT_W-1:0]} + {1'b0, x_operand[SPLIT_W-1:0]} +
        (SPLIT_W + 1)'(x_carry);
    y_low_q        <= {1'b0, y_q[0][SPLIT_W-1:0]} + {1'b0, y_operand[SPLIT_W-1:0]} +
        (SPLIT_W + 1)'(first_up);
    x_high_q <= x_q[0][CORDIC_W-1:SPLIT_W];
    x_operand_q <= x_operand[CORDIC_W-1:SPLIT_W];
    y_high_q <= y_q[0][CORDIC_W-1:SPLIT_W];
    y_operand_q <= y_operand[CORDIC_W-1:SPLIT_W];
    z_split_q <= first_up ? z_q[0] + step_angle(
        0, linear_q[0]
    ) : z_q[0] - step_angle(
        0, linear_q[0]
    );
  end

  always_ff @(posedge clk_i) begin
    linear_q[1] <= split_linear_q;
    tag_q[1]    <= split_tag_q;
    x_q[1]      <= {x_high_q + x_operand_q + HIGH_W'(x_low_q[SPLIT_W]), x_low_q[SPLIT_W-1:0]};
    y_q[1]      <= {y_high_q + y_operand_q + HIGH_W'(y_low_q[SPLIT_W]), y_low_q[SPLIT_W-1:0]};
    z_q[1]      <= z_split_q;
  end

  // Drive y to zero, one step per stage
  for (genvar i = 1; i < CORDIC_STEPS; i++) begin : gen_step
    logic signed [CORDIC_W-1:0] x_shift;
    logic signed [CORDIC_W-1:0] y_shift;

    assign x_shift = x_q[i] >>> i;
    assign y_shift = y_q[i] >>> i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i+1] <= 1'b0;
      end else begin
        valid_q[i+1] <= valid_q[i];
      end
    end

    always_ff @(posedge clk_i) begin
      linear_q[i+1] <= linear_q[i];
      tag_q[i+1]    <= tag_q[i];
      if (y_q[i] >= 0) begin
        x_q[i+1] <= linear_q[i] ? x_q[i] : x_q[i] + y_shift;
        y_q[i+1] <= y_q[i] - x_shift;
        z_q[i+1] <= z_q[i] + step_angle(i, linear_q[i]);
      end else begin
        x_q[i+1] <= linear_q[i] ? x_q[i] : x_q[i] - y_shift;
        y_q[i+1] <= y_q[i] + x_shift;
        z_q[i+1] <= z_q[i] - step_angle(i, linear_q[i]);
      end
    end
  end

  assign out_valid_o = valid_q[CORDIC_STEPS];
  assign out_tag_o   = tag_q[CORDIC_STEPS];
  assign out_x_o     = x_q[CORDIC_STEPS];
  assign out_z_o     = z_q[CORDIC_STEPS];

  `AZ_ASSERT(linear_divisor_positive, clk_i, rst_ni, in_valid_i && in_linear_i |-> in_x_i > 0)

  `AZ_COVER(left_half_plane, clk_i, rst_ni, in_valid_i && !in_linear_i && in_x_i < 0)

endmodule
