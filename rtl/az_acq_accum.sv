// Acquisition coherent and non-coherent accumulators

`include "az_assert.svh"

module az_acq_accum
  import az_pkg::*;
  import az_acq_pkg::*;
(
    input logic core_clk_i,
    input logic core_rst_ni,

    input logic                      inv_valid_i,
    input logic                      inv_first_i,
    input acq_cplx_t                 inv_data_i,
    input logic      [ACQ_EXP_W-1:0] inv_exponent_i,

    input  logic           frame_valid_i,
    input  inverse_frame_t frame_i,
    output logic           frame_pop_o,

    input logic [2:0] coh_shift_i,

    output logic  cell_valid_o,
    output cell_t cell_o,
    output logic  tail_done_o,
    output logic  busy_o
);

  localparam logic [ACQ_POINT_W-1:0] LAST_POINT = ACQ_POINT_W'(ACQ_POINTS - 1);
  localparam int unsigned BANK_DEPTH = ACQ_POINTS / 2;
  localparam int unsigned BANK_ADDR_W = ACQ_POINT_W - 1;
  localparam int unsigned ALIGN_W = COH_W + 2;
  localparam int unsigned ALIGN_LIMIT = COH_W + 1;
  localparam int unsigned HALF_SQUARE_W = SQUARE_W / 2;
  localparam int unsigned HALF_POWER_W = POWER_W / 2;
  localparam int unsigned SCALE_LIMIT = SQUARE_W + 2;
  localparam int unsigned SHIFTED_W = SQUARE_W + 1 + POWER_W;
  localparam int unsigned SHIFT_W = $clog2(ALIGN_LIMIT + 1);
  localparam int unsigned AMOUNT_W = $clog2(SCALE_LIMIT + 1);
  localparam logic signed [COH_W-1:0] COH_MAX = COH_W'((1 << (COH_W - 1)) - 1);
  localparam logic signed [COH_W-1:0] COH_MIN = -COH_W'(1 << (COH_W - 1));
  localparam logic [POWER_W-1:0] POWER_MAX = '1;

  typedef logic signed [COH_W-1:0] coh_t;
  typedef logic signed [ALIGN_W-1:0] align_t;
  typedef logic signed [SEG_EXP_W-1:0] exp_t;
  typedef logic signed [SCALE_W-1:0] scale_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [AMOUNT_W-1:0] amount_t;
  typedef logic signed [SQUARE_W-1:0] square_t;

  typedef struct packed {
    coh_t re;
    coh_t im;
  } coh_word_t;

  typedef struct packed {
    logic                   valid;
    logic                   first;
    frame_t                 frame;
    logic [ACQ_POINT_W-1:0] point;
  } stage_t;

  // Add half of the last kept bit for a rounding shift
  function automatic align_t round_bias(shift_t amount);
    return (amount == '0) ? '0 : align_t'(1) <<< (amount - 1'b1);
  endfunction

  // Follow the inverse output frames
  logic active_q;
  inverse_frame_t frame_q;
  logic [ACQ_POINT_W-1:0] point_q;
  inverse_frame_t frame_now;
  logic [ACQ_POINT_W-1:0] point_now;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      active_q <= 1'b0;
      frame_q  <= '0;
      point_q  <= '0;
    end else if (inv_valid_i) begin
      if (inv_first_i) begin
        active_q <= 1'b1;
        frame_q  <= frame_i;
      end
      point_q <= point_now + 1'b1;
    end
  end

  assign frame_pop_o = inv_valid_i && inv_first_i;
  assign frame_now   = inv_first_i ? frame_i : frame_q;
  assign point_now   = inv_first_i ? '0 : point_q;

  // Take the inverse output of segment frames
  stage_t s0_q;
  acq_cplx_t s0_data_q;
  exp_t s0_exponent_q;
  logic tail_done_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      s0_q <= '0;
      s0_data_q <= '0;
      s0_exponent_q <= '0;
      tail_done_q <= 1'b0;
    end else begin
      s0_q.valid <= inv_valid_i && (inv_first_i || active_q) &&
          (frame_now.frame.kind == FRAME_SEGMENT);
      s0_q.first <= inv_first_i;
      s0_q.frame <= frame_now.frame;
      s0_q.point <= point_now;
      s0_data_q <= inv_data_i;
      s0_exponent_q <= frame_now.exponent + exp_t'(inv_exponent_i);
      tail_done_q <= inv_valid_i && (inv_first_i || active_q) && frame_now.frame.last_frame &&
          (frame_now.frame.kind == FRAME_SEGMENT) && (point_now == LAST_POINT);
    end
  end

  assign tail_done_o = tail_done_q;

  // Read the coherent sum so far
  logic coh_read;
  logic coh_write;
  logic [BANK_ADDR_W-1:0] coh_waddr;
  logic coh_wbank;
  coh_word_t coh_wdata;
  coh_word_t coh_rdata[2];
  logic coh_rbank_q;

  assign coh_read = s0_q.valid && !s0_q.frame.first_coh;

  // Align the exponents once per frame
  stage_t s1_q;
  acq_cplx_t s1_data_q;
  exp_t s1_exponent_q;
  exp_t group_exponent_q;
  shift_t sum_shift_q;
  shift_t new_shift_q;
  scale_t scale_q;
  shift_t sum_shift;
  shift_t new_shift;
  scale_t scale;
  exp_t group_exponent;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      s1_q <= '0;
      s1_data_q <= '0;
      s1_exponent_q <= '0;
      coh_rbank_q <= 1'b0;
    end else begin
      s1_q <= s0_q;
      s1_data_q <= s0_data_q;
      s1_exponent_q <= s0_exponent_q;
      coh_rbank_q <= s0_q.point[0];
    end
  end

  always_comb begin
    group_exponent = group_exponent_q;
    sum_shift = sum_shift_q;
    new_shift = new_shift_q;
    scale = scale_q;
    if (s1_q.valid && s1_q.first) begin
      if (s1_q.frame.first_coh || (s1_exponent_q > group_exponent_q)) begin
        group_exponent = s1_exponent_q;
      end
      sum_shift = shift_t'((32'(group_exponent - group_exponent_q) > ALIGN_LIMIT) ? ALIGN_LIMIT :
                           32'(group_exponent - group_exponent_q));
      new_shift = shift_t'((32'(group_exponent - s1_exponent_q) > ALIGN_LIMIT) ? ALIGN_LIMIT :
                           32'(group_exponent - s1_exponent_q));
      if (s1_q.frame.first_coh) begin
        sum_shift = '0;
      end
      scale = 2 * (scale_t'(group_exponent) + scale_t'(coh_shift_i)) - scale_t'(RECORD_SHIFT);
    end
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      group_exponent_q <= '0;
      sum_shift_q <= '0;
      new_shift_q <= '0;
      scale_q <= '0;
    end else begin
      group_exponent_q <= group_exponent;
      sum_shift_q <= sum_shift;
      new_shift_q <= new_shift;
      scale_q <= scale;
    end
  end

  // Add the rounding bias
  stage_t s2_q;
  align_t s2_sum_re_q;
  align_t s2_sum_im_q;
  align_t s2_new_re_q;
  align_t s2_new_im_q;
  shift_t s2_sum_shift_q;
  shift_t s2_new_shift_q;
  scale_t s2_scale_q;
  coh_word_t sum_old;

  assign sum_old = s1_q.frame.first_coh ? '0 : coh_rdata[coh_rbank_q];

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      s2_q <= '0;
      s2_sum_re_q <= '0;
      s2_sum_im_q <= '0;
      s2_new_re_q <= '0;
      s2_new_im_q <= '0;
      s2_sum_shift_q <= '0;
      s2_new_shift_q <= '0;
      s2_scale_q <= '0;
    end else begin
      s2_q <= s1_q;
      s2_sum_re_q <= align_t'(sum_old.re) + round_bias(sum_shift);
      s2_sum_im_q <= align_t'(sum_old.im) + round_bias(sum_shift);
      s2_new_re_q <= align_t'(s1_data_q.re) + round_bias(new_shift);
      s2_new_im_q <= align_t'(s1_data_q.im) + round_bias(new_shift);
      s2_sum_shift_q <= sum_shift;
      s2_new_shift_q <= new_shift;
      s2_scale_q <= scale;
    end
  end

  // Shift both terms to the group exponent
  stage_t s3_q;
  align_t s3_sum_re_q;
  align_t s3_sum_im_q;
  align_t s3_new_re_q;
  align_t s3_new_im_q;
  scale_t s3_scale_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      s3_q <= '0;
      s3_sum_re_q <= '0;
      s3_sum_im_q <= '0;
      s3_new_re_q <= '0;
      s3_new_im_q <= '0;
      s3_scale_q <= '0;
    end else begin
      s3_q <= s2_q;
      s3_sum_re_q <= s2_sum_re_q >>> s2_sum_shift_q;
      s3_sum_im_q <= s2_sum_im_q >>> s2_sum_shift_q;
      s3_new_re_q <= s2_new_re_q >>> s2_new_shift_q;
      s3_new_im_q <= s2_new_im_q >>> s2_new_shift_q;
      s3_scale_q <= s2_scale_q;
    end
  end

  // Add and saturate the coherent sum
  stage_t s4_q;
  coh_word_t s4_sum_q;
  scale_t s4_scale_q;

  function automatic coh_t saturate_coh(align_t value);
    if (value > align_t'(COH_MAX)) begin
      return COH_MAX;
    end else if (value < align_t'(COH_MIN)) begin
      return COH_MIN;
    end
    return coh_t'(value);
  endfunction

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      s4_q <= '0;
      s4_sum_q <= '0;
      s4_scale_q <= '0;
    end else begin
      s4_q <= s3_q;
      s4_sum_q.re <= saturate_coh(s3_sum_re_q + s3_new_re_q);
      s4_sum_q.im <= saturate_coh(s3_sum_im_q + s3_new_im_q);
      s4_scale_q <= s3_scale_q;
    end
  end

  // Round the group sum back to the word
  stage_t s5_q;
  coh_word_t s5_sum_q;
  scale_t s5_scale_q;
  logic signed [ACQ_WORD_W-1:0] s6_re_q;
  logic signed [ACQ_WORD_W-1:0] s6_im_q;
  stage_t s6_q;
  scale_t s6_scale_q;
  coh_t coh_bias;

  assign coh_bias = (coh_shift_i == '0) ? '0 : coh_t'(1) <<< (coh_shift_i - 1'b1);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      s5_q <= '0;
      s5_sum_q <= '0;
      s5_scale_q <= '0;
      s6_q <= '0;
      s6_re_q <= '0;
      s6_im_q <= '0;
      s6_scale_q <= '0;
    end else begin
      s5_q <= s4_q;
      s5_sum_q <= s4_sum_q;
      s5_scale_q <= s4_scale_q;

      s6_q <= s5_q;
      s6_q.valid <= s5_q.valid && s5_q.frame.last_coh;
      s6_re_q <= ACQ_WORD_W'((align_t'(s5_sum_q.re) + align_t'(coh_bias)) >>> coh_shift_i);
      s6_im_q <= ACQ_WORD_W'((align_t'(s5_sum_q.im) + align_t'(coh_bias)) >>> coh_shift_i);
      s6_scale_q <= s5_scale_q;
    end
  end

  // Store the coherent sum for the next segment of the group
  assign coh_write = s5_q.valid && !s5_q.frame.last_coh;
  assign coh_waddr = s5_q.point[ACQ_POINT_W-1:1];
  assign coh_wbank = s5_q.point[0];
  assign coh_wdata = s5_sum_q;

  for (genvar bank = 0; bank < 2; bank++) begin : gen_coh_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = coh_read && (s0_q.point[0] == 1'(bank));
    assign bank_write = coh_write && (coh_wbank == 1'(bank));

    az_ram_1p #(
        .WIDTH($bits(coh_word_t)),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk_i  (core_clk_i),
        .en_i   (bank_read || bank_write),
        .we_i   (bank_write),
        .addr_i (bank_write ? coh_waddr : s0_q.point[ACQ_POINT_W-1:1]),
        .wdata_i(coh_wdata),
        .rdata_o(coh_rdata[bank])
    );

    `AZ_ASSERT(coh_bank_one_access, core_clk_i, core_rst_ni, !(bank_read && bank_write))
  end

  // Square the magnitude in halves of the word
  localparam int unsigned LOW_W = ACQ_WORD_W / 2;

  typedef struct packed {
    logic [SQUARE_W-1:0] high;
    logic [SQUARE_W-1:0] middle;
    logic [SQUARE_W-1:0] low;
  } square_parts_t;

  // Split h into a signed high and an unsigned low half, h^2 = hh^2 2^2L + 2 hh hl 2^L + hl^2
  function automatic square_parts_t square_parts(logic signed [ACQ_WORD_W-1:0] value);
    square_t high;
    square_t low;
    square_parts_t parts;
    high = square_t'(value) >>> LOW_W;
    low = square_t'({1'b0, value[LOW_W-1:0]});
    parts.high = SQUARE_W'(high * high);
    parts.middle = SQUARE_W'(high * low);
    parts.low = SQUARE_W'(low * low);
    return parts;
  endfunction

  function automatic logic [SQUARE_W-1:0] join_square(square_parts_t parts);
    return (parts.high << (2 * LOW_W)) + (parts.middle << (LOW_W + 1)) + parts.low;
  endfunction

  stage_t s7_q;
  square_parts_t s7_re_q;
  square_parts_t s7_im_q;
  scale_t s7_scale_q;
  stage_t s8_q;
  logic [SQUARE_W-1:0] s8_re_q;
  logic [SQUARE_W-1:0] s8_im_q;
  scale_t s8_scale_q;
  stage_t s9_q;
  logic [HALF_SQUARE_W:0] s9_low_q;
  logic [HALF_SQUARE_W:0] s9_high_q;
  logic s9_left_q;
  amount_t s9_amount_q;
  amount_t scale_amount;

  // Turn the frame's scale into a shift
  always_comb begin
    if (s8_scale_q >= 0) begin
      scale_amount = (s8_scale_q > scale_t'(POWER_W)) ? amount_t'(POWER_W) : amount_t'(s8_scale_q);
    end else begin
      scale_amount = (-s8_scale_q > scale_t'(SCALE_LIMIT)) ? amount_t'(SCALE_LIMIT) :
          amount_t'(-s8_scale_q);
    end
  end

  // Add the squares in halves, the carry a cycle later
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      s7_q <= '0;
      s7_re_q <= '0;
      s7_im_q <= '0;
      s7_scale_q <= '0;
      s8_q <= '0;
      s8_re_q <= '0;
      s8_im_q <= '0;
      s8_scale_q <= '0;
      s9_q <= '0;
      s9_low_q <= '0;
      s9_high_q <= '0;
      s9_left_q <= 1'b0;
      s9_amount_q <= '0;
    end else begin
      s7_q <= s6_q;
      s7_re_q <= square_parts(s6_re_q);
      s7_im_q <= square_parts(s6_im_q);
      s7_scale_q <= s6_scale_q;

      s8_q <= s7_q;
      s8_re_q <= join_square(s7_re_q);
      s8_im_q <= join_square(s7_im_q);
      s8_scale_q <= s7_scale_q;

      s9_q <= s8_q;
      s9_low_q <= (HALF_SQUARE_W + 1)'(s8_re_q[HALF_SQUARE_W-1:0]) +
          (HALF_SQUARE_W + 1)'(s8_im_q[HALF_SQUARE_W-1:0]);
      s9_high_q <= (HALF_SQUARE_W + 1)'(s8_re_q[SQUARE_W-1:HALF_SQUARE_W]) +
          (HALF_SQUARE_W + 1)'(s8_im_q[SQUARE_W-1:HALF_SQUARE_W]);
      s9_left_q <= (s8_scale_q >= 0);
      s9_amount_q <= scale_amount;
    end
  end

  // Scale the power into record units: shift, then add the last bit shifted out
  logic nc_read;
  logic nc_write;
  logic [POWER_W-1:0] nc_rdata[2];
  logic nc_rbank_q;
  stage_t s10_q;
  logic [SQUARE_W:0] s10_power_q;
  logic s10_left_q;
  amount_t s10_amount_q;
  stage_t s11_q;
  logic [POWER_W-1:0] s11_shifted_q;
  logic s11_round_q;
  logic s11_over_q;
  stage_t s12_q;
  logic [POWER_W-1:0] s12_power_q;
  stage_t s13_q;
  logic [POWER_W-1:0] s13_power_q;
  stage_t s14_q;
  logic [HALF_POWER_W:0] s14_low_q;
  logic [HALF_POWER_W:0] s14_high_q;
  // The first-point flag has no use after the exponents are aligned
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t s15_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POWER_W-1:0] s15_value_q;
  logic [SHIFTED_W-1:0] shifted;
  // Only the last bit shifted out is kept, for the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SQUARE_W+1:0] round_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POWER_W:0] rounded;
  logic [POWER_W-1:0] old_value;
  logic [HALF_POWER_W:0] value_high;

  assign shifted = s10_left_q ? SHIFTED_W'(s10_power_q) << s10_amount_q :
      SHIFTED_W'(s10_power_q >> s10_amount_q);
  assign round_bits = {s10_power_q, 1'b0} >> s10_amount_q;
  assign rounded = (POWER_W + 1)'(s11_shifted_q) + (POWER_W + 1)'(s11_round_q);
  assign old_value = s13_q.frame.first_group ? '0 : nc_rdata[nc_rbank_q];
  assign value_high = s14_high_q + (HALF_POWER_W + 1)'(s14_low_q[HALF_POWER_W]);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      s10_q <= '0;
      s10_power_q <= '0;
      s10_left_q <= 1'b0;
      s10_amount_q <= '0;
      s11_q <= '0;
      s11_shifted_q <= '0;
      s11_round_q <= 1'b0;
      s11_over_q <= 1'b0;
      s12_q <= '0;
      s12_power_q <= '0;
      s13_q <= '0;
      s13_power_q <= '0;
      nc_rbank_q <= 1'b0;
      s14_q <= '0;
      s14_low_q <= '0;
      s14_high_q <= '0;
      s15_q <= '0;
      s15_value_q <= '0;
    end else begin
      s10_q <= s9_q;
      s10_power_q <= {
        s9_high_q + (HALF_SQUARE_W + 1)'(s9_low_q[HALF_SQUARE_W]), s9_low_q[HALF_SQUARE_W-1:0]
      };
      s10_left_q <= s9_left_q;
      s10_amount_q <= s9_amount_q;

      s11_q <= s10_q;
      s11_shifted_q <= shifted[POWER_W-1:0];
      s11_round_q <= !s10_left_q && round_bits[0];
      s11_over_q <= (shifted[SHIFTED_W-1:POWER_W] != '0);

      s12_q <= s11_q;
      s12_power_q <= (s11_over_q || rounded[POWER_W]) ? POWER_MAX : rounded[POWER_W-1:0];

      s13_q <= s12_q;
      s13_power_q <= s12_power_q;
      nc_rbank_q <= s12_q.point[0];

      s14_q <= s13_q;
      s14_low_q <= (HALF_POWER_W + 1)'(s13_power_q[HALF_POWER_W-1:0]) +
          (HALF_POWER_W + 1)'(old_value[HALF_POWER_W-1:0]);
      s14_high_q <= (HALF_POWER_W + 1)'(s13_power_q[POWER_W-1:HALF_POWER_W]) +
          (HALF_POWER_W + 1)'(old_value[POWER_W-1:HALF_POWER_W]);

      s15_q <= s14_q;
      s15_value_q <= value_high[HALF_POWER_W] ? POWER_MAX :
          {value_high[HALF_POWER_W-1:0], s14_low_q[HALF_POWER_W-1:0]};
    end
  end

  // Keep the non-coherent sum until the bin's last group, reading three cycles before the write
  assign nc_read  = s12_q.valid && !s12_q.frame.first_group;
  assign nc_write = s15_q.valid && !s15_q.frame.last_group;

  for (genvar bank = 0; bank < 2; bank++) begin : gen_nc_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = nc_read && (s12_q.point[0] == 1'(bank));
    assign bank_write = nc_write && (s15_q.point[0] == 1'(bank));

    az_ram_1p #(
        .WIDTH(POWER_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk_i  (core_clk_i),
        .en_i   (bank_read || bank_write),
        .we_i   (bank_write),
        .addr_i (bank_write ? s15_q.point[ACQ_POINT_W-1:1] : s12_q.point[ACQ_POINT_W-1:1]),
        .wdata_i(s15_value_q),
        .rdata_o(nc_rdata[bank])
    );

    `AZ_ASSERT(nc_bank_one_access, core_clk_i, core_rst_ni, !(bank_read && bank_write))
  end

  // Hand the finished cells on
  assign cell_valid_o = s15_q.valid && s15_q.frame.last_group;
  assign cell_o.value = s15_value_q;
  assign cell_o.bin = s15_q.frame.bin;
  assign cell_o.point = s15_q.point;
  assign cell_o.last_bin = s15_q.frame.last_bin;

  assign busy_o = s0_q.valid || s1_q.valid || s2_q.valid || s3_q.valid || s4_q.valid ||
      s5_q.valid || s6_q.valid || s7_q.valid || s8_q.valid || s9_q.valid || s10_q.valid ||
      s11_q.valid || s12_q.valid || s13_q.valid || s14_q.valid || s15_q.valid;

  `AZ_ASSERT(frame_known_at_first, core_clk_i, core_rst_ni,
             inv_valid_i && inv_first_i |-> frame_valid_i)

  `AZ_ASSERT(frame_length, core_clk_i, core_rst_ni,
             inv_valid_i && active_q && (point_q == '0) |-> inv_first_i)

  `AZ_ASSERT(segments_without_gap, core_clk_i, core_rst_ni,
             s0_q.valid && (s0_q.point != LAST_POINT) |-> inv_valid_i)

endmodule
