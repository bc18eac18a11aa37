// Acquisition spectrum cache and conjugate multiply

`include "az_assert.svh"

module az_acq_product
  import az_pkg::*;
  import az_acq_pkg::*;
(
    input logic core_clk_i,
    input logic core_rst_ni,

    input logic                      fwd_valid_i,
    input logic                      fwd_first_i,
    input acq_cplx_t                 fwd_data_i,
    input logic      [ACQ_EXP_W-1:0] fwd_exponent_i,
    input logic                      fwd_saturated_i,

    input  logic   frame_valid_i,
    input  frame_t frame_i,
    output logic   frame_pop_o,

    input logic [CACHE_INDEX_W-1:0] entry_i,
    input logic [    ACQ_EXP_W-1:0] spectrum_exponent_i,

    output logic                 spectrum_done_o,
    output logic [ACQ_EXP_W-1:0] spectrum_exponent_o,

    output logic           inv_valid_o,
    output acq_cplx_t      inv_data_o,
    output logic           inv_frame_valid_o,
    output inverse_frame_t inv_frame_o,
    output logic           inv_done_o,
    output logic           inv_saturated_o
);

  localparam logic [ACQ_POINT_W-1:0] LAST_POINT = ACQ_POINT_W'(ACQ_POINTS - 1);
  localparam int unsigned PRODUCT_W = 2 * ACQ_WORD_W;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam logic signed [SUM_W-1:0] PART_MAX = SUM_W'((1 << (PRODUCT_PART_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] PART_MIN = -SUM_W'(1 << (PRODUCT_PART_W - 1));

  typedef logic signed [SUM_W-1:0] sum_t;

  // Follow the forward output frames
  logic active_q;
  frame_t frame_q;
  logic [ACQ_EXP_W-1:0] exponent_q;
  logic saturated_q;
  logic [ACQ_POINT_W-1:0] point_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      active_q <= 1'b0;
      frame_q <= '0;
      exponent_q <= '0;
      saturated_q <= 1'b0;
      point_q <= '0;
    end else if (fwd_valid_i) begin
      if (fwd_first_i) begin
        active_q <= 1'b1;
        frame_q <= frame_i;
        exponent_q <= fwd_exponent_i;
        saturated_q <= fwd_saturated_i;
        point_q <= 13'd1;
      end else begin
        point_q <= point_q + 1'b1;
      end
    end
  end

  assign frame_pop_o = fwd_valid_i && fwd_first_i;

  // Register the forward output
  logic m0_valid_q;
  logic m0_first_q;
  frame_t m0_frame_q;
  logic [ACQ_EXP_W-1:0] m0_exponent_q;
  logic m0_saturated_q;
  logic [ACQ_POINT_W-1:0] m0_point_q;
  acq_cplx_t m0_data_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      m0_valid_q <= 1'b0;
      m0_first_q <= 1'b0;
      m0_frame_q <= '0;
      m0_exponent_q <= '0;
      m0_saturated_q <= 1'b0;
      m0_point_q <= '0;
      m0_data_q <= '0;
    end else begin
      m0_valid_q <= fwd_valid_i && (fwd_first_i || active_q);
      m0_first_q <= fwd_first_i;
      m0_frame_q <= fwd_first_i ? frame_i : frame_q;
      m0_exponent_q <= fwd_first_i ? fwd_exponent_i : exponent_q;
      m0_saturated_q <= fwd_first_i ? fwd_saturated_i : saturated_q;
      m0_point_q <= fwd_first_i ? '0 : point_q;
      m0_data_q <= fwd_data_i;
    end
  end

  // Write the spectrum or read it back
  logic cache_write;
  logic cache_read;
  acq_cplx_t cache_rdata;

  assign cache_write = m0_valid_q && (m0_frame_q.kind == FRAME_SPECTRUM);
  assign cache_read  = m0_valid_q && (m0_frame_q.kind == FRAME_SEGMENT);

  az_ram_1p #(
      .WIDTH($bits(acq_cplx_t)),
      .DEPTH(CACHE_ENTRIES * ACQ_POINTS)
  ) u_cache (
      .clk_i  (core_clk_i),
      .en_i   (cache_write || cache_read),
      .we_i   (cache_write),
      .addr_i ({entry_i, m0_point_q}),
      .wdata_i(m0_data_q),
      .rdata_o(cache_rdata)
  );

  assign spectrum_done_o = cache_write && (m0_point_q == LAST_POINT);
  assign spectrum_exponent_o = m0_exponent_q;

  // Multiply by the conjugate spectrum, in halves of the spectrum word
  localparam int unsigned LOW_W = ACQ_WORD_W / 2;
  localparam int unsigned HIGH_W = ACQ_WORD_W - LOW_W;
  localparam int unsigned PARTIAL_W = ACQ_WORD_W + LOW_W + 1;

  typedef logic signed [PARTIAL_W-1:0] partial_t;

  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic                 last;
    logic                 saturated;
    frame_t               frame;
    logic [ACQ_EXP_W-1:0] exponent;
  } tag_t;

  typedef struct packed {
    partial_t high;
    partial_t low;
  } split_t;

  typedef struct packed {
    logic signed [PARTIAL_W:0] high;
    logic signed [PARTIAL_W:0] low;
  } split_sum_t;

  // Multiply a data part by the high and low halves of a spectrum part, to be joined after the sums
  function automatic split_t split_multiply(logic signed [ACQ_WORD_W-1:0] data,
                                            logic signed [ACQ_WORD_W-1:0] spectrum);
    logic signed [HIGH_W-1:0] high;
    logic signed [LOW_W:0] low;
    split_t result;
    high = HIGH_W'(spectrum >>> LOW_W);
    low = {1'b0, spectrum[LOW_W-1:0]};
    result.high = partial_t'(data) * partial_t'(high);
    result.low = partial_t'(data) * partial_t'(low);
    return result;
  endfunction


  tag_t m1_q;
  acq_cplx_t m1_data_q;
  tag_t m2_q;
  acq_cplx_t m2_data_q;
  acq_cplx_t m2_spectrum_q;
  tag_t m3_q;
  split_t m3_rr_q;
  split_t m3_ii_q;
  split_t m3_ir_q;
  split_t m3_ri_q;
  tag_t m4_q;
  split_sum_t m4_re_q;
  split_sum_t m4_im_q;
  tag_t m5_q;
  sum_t m5_re_q;
  sum_t m5_im_q;
  tag_t m6_q;
  acq_cplx_t m6_data_q;
  logic m6_clipped_q;

  // Round off the product shift
  function automatic sum_t round_product(sum_t value);
    return (value + (sum_t'(1) <<< (PRODUCT_SHIFT - 1))) >>> PRODUCT_SHIFT;
  endfunction

  // Saturate to the inverse transform's part bound
  function automatic logic signed [ACQ_WORD_W-1:0] saturate_word(sum_t rounded);
    if (rounded > PART_MAX) begin
      return ACQ_WORD_W'(PART_MAX);
    end else if (rounded < PART_MIN) begin
      return ACQ_WORD_W'(PART_MIN);
    end
    return ACQ_WORD_W'(rounded);
  endfunction

  // Flag a part beyond the bound
  function automatic logic clips(sum_t rounded);
    return (rounded > PART_MAX) || (rounded < PART_MIN);
  endfunction

  sum_t m5_re_rounded;
  sum_t m5_im_rounded;

  assign m5_re_rounded = round_product(m5_re_q);
  assign m5_im_rounded = round_product(m5_im_q);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      m1_q <= '0;
      m1_data_q <= '0;
      m2_q <= '0;
      m2_data_q <= '0;
      m2_spectrum_q <= '0;
      m3_q <= '0;
      m3_rr_q <= '0;
      m3_ii_q <= '0;
      m3_ir_q <= '0;
      m3_ri_q <= '0;
      m4_q <= '0;
      m4_re_q <= '0;
      m4_im_q <= '0;
      m5_q <= '0;
      m5_re_q <= '0;
      m5_im_q <= '0;
      m6_q <= '0;
      m6_data_q <= '0;
      m6_clipped_q <= 1'b0;
    end else begin
      m1_q <= '{
          valid: m0_valid_q && (m0_frame_q.kind != FRAME_SPECTRUM),
          first: m0_first_q,
          last: m0_point_q == LAST_POINT,
          saturated: m0_saturated_q,
          frame: m0_frame_q,
          exponent: m0_exponent_q
      };
      m1_data_q <= m0_data_q;

      m2_q <= m1_q;
      m2_data_q <= m1_data_q;
      m2_spectrum_q <= cache_rdata;

      m3_q <= m2_q;
      m3_rr_q <= split_multiply(m2_data_q.re, m2_spectrum_q.re);
      m3_ii_q <= split_multiply(m2_data_q.im, m2_spectrum_q.im);
      m3_ir_q <= split_multiply(m2_data_q.im, m2_spectrum_q.re);
      m3_ri_q <= split_multiply(m2_data_q.re, m2_spectrum_q.im);

      m4_q <= m3_q;
      m4_re_q.high <= (PARTIAL_W + 1)'(m3_rr_q.high) + (PARTIAL_W + 1)'(m3_ii_q.high);
      m4_re_q.low <= (PARTIAL_W + 1)'(m3_rr_q.low) + (PARTIAL_W + 1)'(m3_ii_q.low);
      m4_im_q.high <= (PARTIAL_W + 1)'(m3_ir_q.high) - (PARTIAL_W + 1)'(m3_ri_q.high);
      m4_im_q.low <= (PARTIAL_W + 1)'(m3_ir_q.low) - (PARTIAL_W + 1)'(m3_ri_q.low);

      m5_q <= m4_q;
      m5_re_q <= (sum_t'(m4_re_q.high) <<< LOW_W) + sum_t'(m4_re_q.low);
      m5_im_q <= (sum_t'(m4_im_q.high) <<< LOW_W) + sum_t'(m4_im_q.low);

      m6_q <= m5_q;
      if (m5_q.frame.kind == FRAME_SEGMENT) begin
        m6_data_q.re <= saturate_word(m5_re_rounded);
        m6_data_q.im <= saturate_word(m5_im_rounded);
        m6_clipped_q <= m5_q.valid && (clips(m5_re_rounded) || clips(m5_im_rounded));
      end else begin
        m6_data_q <= '0;
        m6_clipped_q <= 1'b0;
      end
    end
  end

  // Collect the frame's saturation, the forward flag or a clipped part, by its last point
  logic clip_seen_q;
  logic clip_seen;
  logic done_q;
  logic done_saturated_q;

  assign clip_seen = (clip_seen_q && !m6_q.first) || m6_clipped_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      clip_seen_q <= 1'b0;
      done_q <= 1'b0;
      done_saturated_q <= 1'b0;
    end else begin
      if (m6_q.valid) begin
        clip_seen_q <= clip_seen;
      end
      done_q <= m6_q.valid && m6_q.last;
      done_saturated_q <= m6_q.saturated || clip_seen;
    end
  end

  assign inv_done_o = done_q;
  assign inv_saturated_o = done_saturated_q;

  // Feed the inverse transform and describe its frames
  assign inv_valid_o = m6_q.valid;
  assign inv_data_o = m6_data_q;
  assign inv_frame_valid_o = m6_q.valid && m6_q.first;
  assign inv_frame_o.frame = m6_q.frame;
  assign inv_frame_o.exponent = SEG_EXP_W'(m6_q.exponent) + SEG_EXP_W'(spectrum_exponent_i) +
      SEG_EXP_W'(SEGMENT_EXP_OFFSET);

  `AZ_ASSERT(frame_known_at_first, core_clk_i, core_rst_ni,
             fwd_valid_i && fwd_first_i |-> frame_valid_i)

  `AZ_ASSERT(frame_length, core_clk_i, core_rst_ni,
             fwd_valid_i && active_q && (point_q == '0) |-> fwd_first_i)

  `AZ_ASSERT(first_on_frame_start, core_clk_i, core_rst_ni,
             fwd_valid_i && fwd_first_i && active_q |-> (point_q == '0))

  `AZ_ASSERT(clips_only_segments, core_clk_i, core_rst_ni,
             m6_clipped_q |-> m6_q.valid && (m6_q.frame.kind == FRAME_SEGMENT))

  `AZ_COVER(spectrum_written, core_clk_i, core_rst_ni, spectrum_done_o)

  `AZ_COVER(product_clipped, core_clk_i, core_rst_ni, inv_done_o && inv_saturated_o)

endmodule
