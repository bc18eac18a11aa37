// Transform twiddle multiplier

`include "az_assert.svh"

module az_acqfft_rotate
  import az_pkg::*;
#(
    parameter bit INVERSE = 1'b0,
    parameter int unsigned STAGE = 2,
    parameter int unsigned WIDTH = 20,
    parameter int unsigned OFFSET = 4101
) (
    input  logic                    core_clk_i,
    input  logic                    core_rst_ni,
    input  logic                    step_i,
    input  logic signed [WIDTH-1:0] in_re_i,
    input  logic signed [WIDTH-1:0] in_im_i,
    output logic signed [WIDTH-1:0] out_re_o,
    output logic signed [WIDTH-1:0] out_im_o
);

  localparam int unsigned LOG_POINTS = $clog2(ACQ_POINTS);
  localparam int unsigned TWIDDLE_W = 16;
  localparam int unsigned PAIR = STAGE / 2;
  localparam int unsigned LEAD = 3;
  localparam int unsigned SHIFT = TWIDDLE_W - 2;

  // Exponent m = ((low if bit A) + (2 low if bit B)) << SCALE, low being the position's low bits
  localparam int LOW_BITS = INVERSE ? ((PAIR == 6) ? 12 : 2 * PAIR) : LOG_POINTS - 2 * PAIR;
  localparam int BIT_A = INVERSE ? ((PAIR == 6) ? 12 : 2 * PAIR + 1) : 14 - 2 * PAIR;
  localparam int BIT_B = INVERSE ? ((PAIR == 6) ? -1 : 2 * PAIR) : 13 - 2 * PAIR;
  localparam int SCALE = INVERSE ? ((PAIR == 6) ? 0 : 11 - 2 * PAIR) : 2 * PAIR - 2;

  localparam int unsigned LOW_HALF = WIDTH / 2;
  localparam int unsigned HIGH_HALF = WIDTH - LOW_HALF;
  localparam int unsigned PRODUCT_W = WIDTH + TWIDDLE_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam logic [ACQ_POINT_W-1:0] START =
      ACQ_POINT_W'((ACQ_POINTS + LEAD - OFFSET % ACQ_POINTS) % ACQ_POINTS);

  logic [ACQ_POINT_W-1:0] lead_q;
  logic [ACQ_POINT_W-1:0] low;
  logic [ACQ_POINT_W-1:0] exponent;
  logic [ACQ_POINT_W-1:0] exponent_q;
  logic [2:0] octant;
  logic [9:0] remainder;
  logic [10:0] index_q;
  logic swap_q;
  logic negate_re_q;
  logic negate_im_q;
  logic [14:0] table_cos;
  logic [14:0] table_sin;
  logic signed [TWIDDLE_W-1:0] magnitude_re;
  logic signed [TWIDDLE_W-1:0] magnitude_im;
  logic signed [TWIDDLE_W-1:0] twiddle_re_q;
  logic signed [TWIDDLE_W-1:0] twiddle_im_q;

  // Count the position of the point three steps ahead of the input
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      lead_q <= START;
    end else if (step_i) begin
      lead_q <= lead_q + 1'b1;
    end
  end

  // Form the twiddle exponent
  assign low = lead_q & ACQ_POINT_W'((1 << LOW_BITS) - 1);

  if (BIT_B >= 0) begin : gen_two_terms
    assign exponent = ((lead_q[BIT_A] ? low : '0) + (lead_q[BIT_B] ? low << 1 : '0)) << SCALE;
  end else begin : gen_one_term
    assign exponent = lead_q[BIT_A] ? low : '0;
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      exponent_q <= '0;
    end else if (step_i) begin
      exponent_q <= exponent;
    end
  end

  // Fold the exponent into the first octant
  assign octant = exponent_q[12:10];
  assign remainder = exponent_q[9:0];

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      index_q <= '0;
      swap_q <= 1'b0;
      negate_re_q <= 1'b0;
      negate_im_q <= 1'b0;
    end else if (step_i) begin
      index_q <= octant[0] ? 11'd1024 - 11'(remainder) : 11'(remainder);
      swap_q <= octant[0] ^ octant[1];
      negate_re_q <= octant[1] ^ octant[2];
      negate_im_q <= INVERSE ? octant[2] : !octant[2];
    end
  end

  // Look up the octant and restore the quadrant
  az_acqfft_twiddle u_table (
      .index_i(index_q),
      .cos_o  (table_cos),
      .sin_o  (table_sin)
  );

  assign magnitude_re = TWIDDLE_W'(swap_q ? table_sin : table_cos);
  assign magnitude_im = TWIDDLE_W'(swap_q ? table_cos : table_sin);

  always_ff @(posedge core_clk_i) begin
    if (step_i) begin
      twiddle_re_q <= negate_re_q ? -magnitude_re : magnitude_re;
      twiddle_im_q <= negate_im_q ? -magnitude_im : magnitude_im;
    end
  end

  // Multiply each half of the data by each twiddle part
  logic signed [HIGH_HALF+TWIDDLE_W-1:0] high_q[4];
  logic signed [LOW_HALF+TWIDDLE_W:0] low_q[4];
  logic signed [WIDTH-1:0] factor[4];
  logic signed [TWIDDLE_W-1:0] coefficient[4];

  assign factor[0] = in_re_i;
  assign coefficient[0] = twiddle_re_q;
  assign factor[1] = in_im_i;
  assign coefficient[1] = twiddle_im_q;
  assign factor[2] = in_re_i;
  assign coefficient[2] = twiddle_im_q;
  assign factor[3] = in_im_i;
  assign coefficient[3] = twiddle_re_q;

  always_ff @(posedge core_clk_i) begin
    if (step_i) begin
      for (int i = 0; i < 4; i++) begin
        high_q[i] <= $signed(factor[i][WIDTH-1:LOW_HALF]) * coefficient[i];
        low_q[i]  <= $signed({1'b0, factor[i][LOW_HALF-1:0]}) * coefficient[i];
      end
    end
  end

  // Join the halves
  logic signed [PRODUCT_W-1:0] product_q[4];

  always_ff @(posedge core_clk_i) begin
    if (step_i) begin
      for (int i = 0; i < 4; i++) begin
        product_q[i] <= (PRODUCT_W'(high_q[i]) <<< LOW_HALF) + PRODUCT_W'(low_q[i]);
      end
    end
  end

  // Add the cross products, round and saturate to the data word
  // The rounded-off bits of the sums are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [WIDTH-1:0] limited_re;
  logic signed [WIDTH-1:0] limited_im;
  logic saturated_re;
  logic saturated_im;
  logic signed [WIDTH-1:0] out_re_q;
  logic signed [WIDTH-1:0] out_im_q;

  assign sum_re = SUM_W'(product_q[0]) - SUM_W'(product_q[1]) + SUM_W'(2 ** (SHIFT - 1));
  assign sum_im = SUM_W'(product_q[2]) + SUM_W'(product_q[3]) + SUM_W'(2 ** (SHIFT - 1));

  az_saturate #(
      .IN_W (SUM_W - SHIFT),
      .OUT_W(WIDTH)
  ) u_limit_re (
      .value_i    (sum_re[SUM_W-1:SHIFT]),
      .value_o    (limited_re),
      .saturated_o(saturated_re)
  );

  az_saturate #(
      .IN_W (SUM_W - SHIFT),
      .OUT_W(WIDTH)
  ) u_limit_im (
      .value_i    (sum_im[SUM_W-1:SHIFT]),
      .value_o    (limited_im),
      .saturated_o(saturated_im)
  );

  always_ff @(posedge core_clk_i) begin
    if (step_i) begin
      out_re_q <= limited_re;
      out_im_q <= limited_im;
    end
  end

  assign out_re_o = out_re_q;
  assign out_im_o = out_im_q;

  `AZ_ASSERT(lead_known, core_clk_i, core_rst_ni, !$isunknown(lead_q))
  `AZ_ASSERT(twiddle_in_range, core_clk_i, core_rst_ni,
             step_i |-> (index_q <= 11'd1024 && exponent_q < 13'd6144))
  `AZ_COVER(rotation_saturated, core_clk_i, core_rst_ni, step_i && (saturated_re || saturated_im))

endmodule
