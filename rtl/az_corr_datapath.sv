// Correlator slice datapath

`include "az_assert.svh"

module az_corr_datapath
  import az_pkg::*;
  import az_corr_pkg::*;
#(
    parameter int unsigned CONTEXTS = 13,
    localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int unsigned CONTEXT_ENTRIES = context_entries(CONTEXTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [CONTEXT_ENTRIES-1:0] alive_i,
    input logic [          GEN_W-1:0] gen_i  [CONTEXT_ENTRIES],

    input logic                       p3_valid_i,
    input logic       [CONTEXT_W-1:0] p3_context_i,
    input logic       [    GEN_W-1:0] p3_gen_i,
    input sample_t                    p3_sample_i,
    input state_t                     p3_state_i,
    input logic       [          2:0] p3_sec_chips_i,
    input logic                       p3_close_i,
    input logic                       p3_clear_i,
    input dump_head_t                 p3_head_i,
    input logic       [          1:0] p3_boc_i,
    input logic                       p3_sec_enable_i,
    input logic       [   CHIP_W-1:0] p3_length_m1_i,

    output logic [   CONTEXT_W-1:0] window_context_o,
    input  logic [WINDOW_CHIPS-1:0] window_i,
    input  logic [             1:0] loaded_i,

    output logic                 trigger_valid_o,
    output logic [CONTEXT_W-1:0] trigger_context_o,
    output logic                 trigger_half_o,

    output logic                   state_write_o,
    output logic   [CONTEXT_W-1:0] state_write_context_o,
    output state_t                 state_write_data_o,

    output logic                       close_valid_o,
    output logic       [CONTEXT_W-1:0] close_context_o,
    output logic       [    GEN_W-1:0] close_gen_o,
    output dump_head_t                 close_head_o,
    output sums_t                      close_sums_o
);

  typedef logic signed [TABLE_W-1:0] table_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TAP_POS_W-1:0] offset_t;

  // Stage 4 registers
  logic                                         p4_valid_q;
  logic       [   CONTEXT_W-1:0]                p4_context_q;
  logic       [       GEN_W-1:0]                p4_gen_q;
  sample_t                                      p4_sample_q;
  state_t                                       p4_state_q;
  logic                                         p4_code_carry_q;
  logic       [             1:0]                p4_cycle_step_q;
  logic       [    NUM_TAPS-1:0][TAP_POS_W-1:0] p4_tap_pos_q;
  logic       [    NUM_TAPS-1:0]                p4_tap_previous_q;
  logic       [    NUM_TAPS-1:0]                p4_tap_next_q;
  logic                                         p4_chip_last_q;
  table_t                                       p4_cos_q;
  table_t                                       p4_sin_q;
  logic       [             2:0]                p4_sec_chips_q;
  logic       [             1:0]                p4_boc_q;
  logic                                         p4_close_q;
  logic                                         p4_clear_q;
  dump_head_t                                   p4_head_q;

  // Stage 5 registers
  logic                                         p5_valid_q;
  logic       [   CONTEXT_W-1:0]                p5_context_q;
  logic       [       GEN_W-1:0]                p5_gen_q;
  state_t                                       p5_state_q;
  logic       [    NUM_TAPS-1:0]                p5_sign_q;
  product_t                                     p5_i_cos_q;
  product_t                                     p5_q_sin_q;
  product_t                                     p5_q_cos_q;
  product_t                                     p5_i_sin_q;
  logic                                         p5_close_q;
  logic                                         p5_clear_q;
  dump_head_t                                   p5_head_q;

  // Stage 6 registers
  logic                                         p6_valid_q;
  logic       [   CONTEXT_W-1:0]                p6_context_q;
  logic       [       GEN_W-1:0]                p6_gen_q;
  logic       [    NUM_TAPS-1:0]                p6_sign_q;
  product_t                                     p6_i_q;
  product_t                                     p6_q_q;
  product_t                                     p6_i_negated_q;
  product_t                                     p6_q_negated_q;
  logic                                         p6_close_q;
  logic                                         p6_clear_q;
  dump_head_t                                   p6_head_q;
  sums_t                                        p6_sums;

  // Stage 7 registers
  logic                                         p7_valid_q;
  logic       [   CONTEXT_W-1:0]                p7_context_q;
  sums_t                                        p7_sums_q;

  logic                                         p4_alive;
  logic                                         p5_alive;
  logic                                         p6_alive;
  logic       [     PHASE_W+1:0]                p3_carrier_sum;
  logic       [       PHASE_W:0]                p3_code_sum;
  logic       [    NUM_TAPS-1:0][TAP_POS_W-1:0] p3_tap_pos;
  logic       [    NUM_TAPS-1:0]                p3_tap_previous;
  logic       [    NUM_TAPS-1:0]                p3_tap_next;
  state_t                                       p4_next;
  logic                                         p4_wrap;
  logic       [WINDOW_POS_W-1:0]                p4_trail_old;
  logic       [WINDOW_POS_W-1:0]                p4_trail_new;
  logic       [    NUM_TAPS-1:0]                p4_sign;
  logic                                         leading_half;
  logic                                         trailing_half;

  // Advance both NCOs
  assign p3_carrier_sum = {2'b00, p3_state_i.carrier_phase} +
      {{2{p3_state_i.carrier_rate[PHASE_W-1]}}, p3_state_i.carrier_rate};
  assign p3_code_sum = {1'b0, p3_state_i.code_fraction} + {1'b0, p3_state_i.code_rate};

  // Drop a sample whose context stopped or restarted since it was read
  assign p4_alive = p4_valid_q && alive_i[p4_context_q] && gen_i[p4_context_q] == p4_gen_q;
  assign p5_alive = p5_valid_q && alive_i[p5_context_q] && gen_i[p5_context_q] == p5_gen_q;
  assign p6_alive = p6_valid_q && alive_i[p6_context_q] && gen_i[p6_context_q] == p6_gen_q;

  // Place the taps around the prompt
  always_comb begin
    offset_t step;
    logic [TAP_POS_W-1:0] prompt;
    logic chip_first;
    logic chip_second;
    logic chip_last;
    logic chip_second_last;
    step = offset_t'({1'b0, p3_state_i.spacing}) + offset_t'(1);
    prompt = {p3_state_i.window_pos, p3_state_i.code_fraction[PHASE_W-1-:4]};
    chip_first = p3_state_i.chip == '0;
    chip_second = p3_state_i.chip == CHIP_W'(1);
    chip_last = p3_state_i.chip == p3_length_m1_i;
    chip_second_last = p3_state_i.chip + 1'b1 == p3_length_m1_i;
    for (int t = 0; t < NUM_TAPS; t++) begin
      offset_t offset;
      offset_t relative;
      logic signed [2:0] delta;
      offset = offset_t'(2 - t) * step;
      p3_tap_pos[t] = prompt + offset;
      relative = offset_t'({1'b0, p3_state_i.code_fraction[PHASE_W-1-:4]}) + offset;
      delta = 3'(relative >>> 4);
      p3_tap_previous[t] = (delta == -3'sd1 && chip_first) ||
          (delta == -3'sd2 && (chip_first || chip_second));
      p3_tap_next[t] = (delta == 3'sd1 && chip_last) ||
          (delta == 3'sd2 && (chip_last || chip_second_last));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= p3_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    p4_context_q <= p3_context_i;
    p4_gen_q <= p3_gen_i;
    p4_sample_q <= p3_sample_i;
    p4_state_q <= p3_state_i;
    p4_state_q.carrier_phase <= p3_carrier_sum[PHASE_W-1:0];
    p4_state_q.code_fraction <= p3_code_sum[PHASE_W-1:0];
    p4_code_carry_q <= p3_code_sum[PHASE_W];
    p4_cycle_step_q <= p3_carrier_sum[PHASE_W+1:PHASE_W];
    p4_tap_pos_q <= p3_tap_pos;
    p4_tap_previous_q <= p3_tap_previous;
    p4_tap_next_q <= p3_tap_next;
    p4_chip_last_q <= p3_state_i.chip == p3_length_m1_i;
    p4_cos_q <= table_t'(carrier_cos(p3_state_i.carrier_phase[PHASE_W-1-:3]));
    p4_sin_q <= table_t'(carrier_sin(p3_state_i.carrier_phase[PHASE_W-1-:3]));
    p4_sec_chips_q <= p3_sec_enable_i ? p3_sec_chips_i : 3'b000;
    p4_boc_q <= p3_boc_i;
    p4_close_q <= p3_close_i;
    p4_clear_q <= p3_clear_i;
    p4_head_q <= p3_head_i;
  end

  // Advance the chip and the counters
  always_comb begin
    p4_next = p4_state_q;
    p4_wrap = p4_code_carry_q && p4_chip_last_q;
    if (p4_code_carry_q) begin
      p4_next.chip = p4_chip_last_q ? '0 : p4_state_q.chip + 1'b1;
      p4_next.window_pos = p4_state_q.window_pos + 1'b1;
    end
    p4_next.wrapped = p4_wrap;
    p4_next.period_count = p4_state_q.period_count + PERIOD_COUNT_W'(p4_wrap);
    p4_next.carrier_cycles = p4_state_q.carrier_cycles +
        {{(PHASE_W - 2) {p4_cycle_step_q[1]}}, p4_cycle_step_q};
  end

  // Free the half that the widest trailing tap has left
  assign p4_trail_old = p4_state_q.window_pos - WINDOW_POS_W'(2);
  assign p4_trail_new = p4_next.window_pos - WINDOW_POS_W'(2);
  assign trigger_valid_o = p4_alive &&
      (p4_trail_old[WINDOW_POS_W-1] != p4_trail_new[WINDOW_POS_W-1]);
  assign trigger_context_o = p4_context_q;
  assign trigger_half_o = p4_trail_old[WINDOW_POS_W-1];

  // Read the taps from the window
  assign window_context_o = p4_context_q;
  assign leading_half = p4_tap_pos_q[TAP_VERY_EARLY][TAP_POS_W-1];
  assign trailing_half = p4_tap_pos_q[TAP_VERY_LATE][TAP_POS_W-1];

  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      logic primary;
      logic secondary;
      logic subcarrier;
      primary = window_i[p4_tap_pos_q[t][TAP_POS_W-1:4]];
      secondary = p4_tap_previous_q[t] ? p4_sec_chips_q[0] :
          p4_tap_next_q[t] ? p4_sec_chips_q[2] : p4_sec_chips_q[1];
      case (p4_boc_q)
        2'd1: subcarrier = p4_tap_pos_q[t][3];
        2'd2: subcarrier = p4_tap_pos_q[t][2];
        2'd3: subcarrier = p4_tap_pos_q[t][1];
        default: subcarrier = 1'b0;
      endcase
      p4_sign[t] = primary ^ secondary ^ subcarrier;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_valid_q <= 1'b0;
    end else begin
      p5_valid_q <= p4_valid_q;
    end
  end

  // Multiply by the carrier
  always_ff @(posedge clk_i) begin
    p5_context_q <= p4_context_q;
    p5_gen_q <= p4_gen_q;
    p5_state_q <= p4_next;
    p5_sign_q <= p4_sign;
    p5_i_cos_q <= product_t'(p4_sample_q.i) * product_t'(p4_cos_q);
    p5_q_sin_q <= product_t'(p4_sample_q.q) * product_t'(p4_sin_q);
    p5_q_cos_q <= product_t'(p4_sample_q.q) * product_t'(p4_cos_q);
    p5_i_sin_q <= product_t'(p4_sample_q.i) * product_t'(p4_sin_q);
    p5_close_q <= p4_close_q;
    p5_clear_q <= p4_clear_q;
    p5_head_q <= p4_head_q;
  end

  // Write the context back
  assign state_write_o = p5_alive;
  assign state_write_context_o = p5_context_q;
  assign state_write_data_o = p5_state_q;

  az_ram_1r1w #(
      .WIDTH($bits(sums_t)),
      .DEPTH(CONTEXTS)
  ) u_sums_ram (
      .clk_i  (clk_i),
      .we_i   (p7_valid_q),
      .waddr_i(p7_context_q),
      .wdata_i(p7_sums_q),
      .re_i   (p5_valid_q),
      .raddr_i(p5_context_q),
      .rdata_o(p6_sums)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p6_valid_q <= 1'b0;
    end else begin
      p6_valid_q <= p5_valid_q;
    end
  end

  // Wipe off the carrier
  always_ff @(posedge clk_i) begin
    p6_context_q <= p5_context_q;
    p6_gen_q <= p5_gen_q;
    p6_sign_q <= p5_sign_q;
    p6_i_q <= p5_i_cos_q + p5_q_sin_q;
    p6_q_q <= p5_q_cos_q - p5_i_sin_q;
    p6_i_negated_q <= -p5_i_cos_q - p5_q_sin_q;
    p6_q_negated_q <= p5_i_sin_q - p5_q_cos_q;
    p6_close_q <= p5_close_q;
    p6_clear_q <= p5_clear_q;
    p6_head_q <= p5_head_q;
  end

  // Hand over the closed dump, also when a stop has come since the boundary decided it
  assign close_valid_o = p6_valid_q && p6_close_q;
  assign close_context_o = p6_context_q;
  assign close_gen_o = p6_gen_q;
  assign close_head_o = p6_head_q;
  assign close_sums_o = p6_sums;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p7_valid_q <= 1'b0;
    end else begin
      p7_valid_q <= p6_alive;
    end
  end

  // Accumulate the five taps, with both signs of the wiped sample formed a stage earlier so that
  // the stage holds only the 28-bit add. The dump clear selects after the adder, because its wide
  // fan-out ahead of the carry chain missed the clock in the full design.
  always_ff @(posedge clk_i) begin
    p7_context_q <= p6_context_q;
    for (int t = 0; t < NUM_TAPS; t++) begin
      logic signed [ACC_W-1:0] term_i;
      logic signed [ACC_W-1:0] term_q;
      logic signed [ACC_W-1:0] sum_i;
      logic signed [ACC_W-1:0] sum_q;
      term_i = ACC_W'(p6_sign_q[t] ? p6_i_negated_q : p6_i_q);
      term_q = ACC_W'(p6_sign_q[t] ? p6_q_negated_q : p6_q_q);
      sum_i  = p6_sums[t].i + term_i;
      sum_q  = p6_sums[t].q + term_q;
      p7_sums_q[t].i <= p6_clear_q ? term_i : sum_i;
      p7_sums_q[t].q <= p6_clear_q ? term_q : sum_q;
    end
  end

  `AZ_ASSERT(taps_in_loaded_halves, clk_i, rst_ni,
             p4_alive |-> loaded_i[leading_half] && loaded_i[trailing_half])

  `AZ_ASSERT(one_chip_per_sample, clk_i, rst_ni, p3_valid_i |-> !p3_state_i.code_rate[PHASE_W-1])

  `AZ_COVER(wrap_seen, clk_i, rst_ni, p4_alive && p4_wrap)

  `AZ_COVER(refill_triggered, clk_i, rst_ni, trigger_valid_o)

endmodule
