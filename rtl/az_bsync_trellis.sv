// Bit-sync trellis pipeline

`include "az_assert.svh"

module az_bsync_trellis
  import az_bsync_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     in_valid_i,
    input logic        [SLOT_W-1:0] in_slot_i,
    input logic signed [   X_W-1:0] in_x_i,

    input slot_view_t [BSYNC_SLOTS-1:0] view_i,

    output logic         result_valid_o,
    output step_result_t result_o
);

  localparam int unsigned VALUE_W = METRIC_W + 1;
  localparam int unsigned LEVELS = 5;
  localparam logic [BIT_COUNT_W-1:0] FULL_COUNT = BIT_COUNT_W'(REPORTED_BITS);

  typedef struct packed {
    logic signed [VALUE_W-1:0] value;
    logic signed [VALUE_W-1:0] second;
    logic [ALIGN_W-1:0]        alignment;
    logic [REPORTED_BITS-1:0]  bits;
  } candidate_t;

  // Magnitude of the sum
  logic                   a_valid_q;
  logic [     SLOT_W-1:0] a_slot_q;
  logic [        X_W-2:0] a_magnitude_q;
  logic                   a_negative_q;
  logic [NUMERATOR_W-1:0] a_numerator_q;
  logic [    TOTAL_W-1:0] a_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    a_slot_q <= in_slot_i;
    a_negative_q <= in_x_i < 0;
    a_numerator_q <= view_i[in_slot_i].numerator;
    a_total_q <= view_i[in_slot_i].total;
    a_magnitude_q <= (in_x_i < 0) ? (X_W - 1)'(-in_x_i) : (X_W - 1)'(in_x_i);
  end

  // Form the dividend 512 x tint x N x |x|, one more bit for the rounding
  logic                  b_valid_q;
  logic [    SLOT_W-1:0] b_slot_q;
  logic [DIVIDEND_W-1:0] b_dividend_q;
  logic                  b_negative_q;
  logic [   TOTAL_W-1:0] b_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b_slot_q <= a_slot_q;
    b_negative_q <= a_negative_q;
    b_dividend_q <= DIVIDEND_W'(a_magnitude_q * a_numerator_q) << 9;
    b_total_q <= a_total_q;
  end

  // Scale the sum
  logic                     y_valid;
  logic        [SLOT_W-1:0] y_slot;
  logic signed [   Y_W-1:0] y;

  az_bsync_divide u_divide (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (b_valid_q),
      .in_slot_i    (b_slot_q),
      .in_dividend_i(b_dividend_q),
      .in_divisor_i (b_total_q),
      .in_negative_i(b_negative_q),
      .out_valid_o  (y_valid),
      .out_slot_o   (y_slot),
      .out_y_o      (y)
  );

  // Multiples of the scaled sum
  logic                       c_valid_q;
  logic        [  SLOT_W-1:0] c_slot_q;
  logic signed [BRANCH_W-1:0] c_twice_q;
  logic signed [BRANCH_W-1:0] c_six_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= y_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    c_slot_q  <= y_slot;
    c_twice_q <= BRANCH_W'(y) <<< 1;
    c_six_q   <= (BRANCH_W'(y) <<< 2) + (BRANCH_W'(y) <<< 1);
  end

  // Branch costs 256 T^2 - 2 T y, index 0 for T = +3, 1 for +1, 2 for -1, 3 for -3
  logic                       d_valid_q;
  logic        [  SLOT_W-1:0] d_slot_q;
  logic signed [BRANCH_W-1:0] c_cost    [4];

  assign c_cost[0] = BRANCH_W'(2304) - c_six_q;
  assign c_cost[1] = BRANCH_W'(256) - c_twice_q;
  assign c_cost[2] = BRANCH_W'(256) + c_twice_q;
  assign c_cost[3] = BRANCH_W'(2304) + c_six_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    d_slot_q <= c_slot_q;
  end

  // Read the slot's alignments a stage early and register them, so that the RAM's output select
  // does not feed the path-metric adders. The read is three stages ahead of the write back, so a
  // slot's next sum must not enter before the result of its previous step is out.
  alignment_t [ALIGNMENTS-1:0] c_alignments;
  alignment_t d_old_q[ALIGNMENTS];
  logic e_write;
  logic [SLOT_W-1:0] e_write_slot;
  alignment_t [ALIGNMENTS-1:0] f_alignments;

  az_ram_1r1w #(
      .WIDTH($bits(alignment_t) * ALIGNMENTS),
      .DEPTH(BSYNC_SLOTS)
  ) u_states (
      .clk_i  (clk_i),
      .we_i   (e_write),
      .waddr_i(e_write_slot),
      .wdata_i(f_alignments),
      .re_i   (y_valid),
      .raddr_i(y_slot),
      .rdata_o(c_alignments)
  );

  // Offer each alignment its four paths
  logic e_valid_q;
  logic [SLOT_W-1:0] e_slot_q;
  logic signed [METRIC_W-1:0] e_plus_plus_q[ALIGNMENTS];
  logic signed [METRIC_W-1:0] e_minus_minus_q[ALIGNMENTS];
  logic signed [METRIC_W-1:0] e_minus_plus_q[ALIGNMENTS];
  logic signed [METRIC_W-1:0] e_plus_minus_q[ALIGNMENTS];
  logic [ALIGNMENTS-1:0] e_edge_q;
  logic [ALIGNMENTS-1:0] e_used_q;
  logic [REPORTED_BITS-1:0] e_bits_plus_q[ALIGNMENTS];
  logic [REPORTED_BITS-1:0] e_bits_minus_q[ALIGNMENTS];
  logic [BIT_COUNT_W-1:0] e_count_q[ALIGNMENTS];

  // Decode each alignment's bit edge and select its branch costs a step ahead of the adders, so
  // that the adders take their costs straight from registers
  logic c_tint3;
  logic [ALIGN_W-1:0] c_ppb;
  logic [ALIGN_W-1:0] c_phase;
  logic c_first;
  logic [1:0] c_tint;
  logic signed [BRANCH_W-1:0] d_stay_plus_cost_q;
  logic signed [BRANCH_W-1:0] d_stay_minus_cost_q;
  logic [ALIGNMENTS-1:0] d_edge_q;
  logic [ALIGNMENTS-1:0] d_used_q;
  logic signed [BRANCH_W-1:0] d_to_plus_cost_q[ALIGNMENTS];
  logic signed [BRANCH_W-1:0] d_to_minus_cost_q[ALIGNMENTS];

  assign c_tint3 = view_i[c_slot_q].tint3;
  assign c_ppb   = view_i[c_slot_q].ppb;
  assign c_phase = view_i[c_slot_q].phase;
  assign c_first = view_i[c_slot_q].taken == '0;
  assign c_tint  = c_tint3 ? 2'd3 : 2'd1;

  always_ff @(posedge clk_i) begin
    d_stay_plus_cost_q  <= c_tint3 ? c_cost[0] : c_cost[1];
    d_stay_minus_cost_q <= c_tint3 ? c_cost[3] : c_cost[2];
  end

  for (genvar a = 0; a < ALIGNMENTS; a++) begin : gen_decode
    logic signed [ALIGN_W+1:0] offset;
    logic [ALIGN_W-1:0] first_new;
    logic [1:0] plus_index;
    logic [1:0] minus_index;

    // First millisecond of a new bit within the sum, (a + 1 - r) mod ppb
    always_comb begin
      offset = (ALIGN_W + 2)'(a + 1) - (ALIGN_W + 2)'(c_phase);
      if (offset < 0) begin
        offset = offset + (ALIGN_W + 2)'(c_ppb);
      end else if (offset >= (ALIGN_W + 2)'(c_ppb)) begin
        offset = offset - (ALIGN_W + 2)'(c_ppb);
      end
      first_new = offset[ALIGN_W-1:0];
    end

    // T = tint - 2d for an old -1 and a new +1, and its negation for the reverse
    always_comb begin
      if (!c_tint3) begin
        plus_index  = 2'd1;
        minus_index = 2'd2;
      end else begin
        case (first_new)
          5'd0:    {plus_index, minus_index} = {2'd0, 2'd3};
          5'd1:    {plus_index, minus_index} = {2'd1, 2'd2};
          default: {plus_index, minus_index} = {2'd2, 2'd1};
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      d_edge_q[a] <= first_new < ALIGN_W'(c_tint) && !(c_first && first_new == '0);
      d_used_q[a] <= ALIGN_W'(a) < c_ppb;
      d_to_plus_cost_q[a] <= c_cost[plus_index];
      d_to_minus_cost_q[a] <= c_cost[minus_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= d_valid_q;
    end
  end

  // The first step starts from metric 0 and the single bit of the state's sign
  localparam alignment_t FIRST_STATE = '{
      count: BIT_COUNT_W'(1),
      bits_minus: REPORTED_BITS'(1),
      default: '0
  };

  for (genvar a = 0; a < ALIGNMENTS; a++) begin : gen_paths
    alignment_t old;

    always_ff @(posedge clk_i) begin
      d_old_q[a] <= c_first ? FIRST_STATE : c_alignments[a];
    end

    assign old = d_old_q[a];

    always_ff @(posedge clk_i) begin
      e_edge_q[a] <= d_edge_q[a];
      e_used_q[a] <= d_used_q[a];
      e_plus_plus_q[a] <= old.metric_plus + METRIC_W'(d_stay_plus_cost_q);
      e_minus_minus_q[a] <= old.metric_minus + METRIC_W'(d_stay_minus_cost_q);
      e_minus_plus_q[a] <= old.metric_minus + METRIC_W'(d_to_plus_cost_q[a]);
      e_plus_minus_q[a] <= old.metric_plus + METRIC_W'(d_to_minus_cost_q[a]);
      e_bits_plus_q[a] <= old.bits_plus;
      e_bits_minus_q[a] <= old.bits_minus;
      e_count_q[a] <= old.count;
    end
  end

  always_ff @(posedge clk_i) begin
    e_slot_q <= d_slot_q;
  end

  // Keep the survivors, old sign +1 on a tie, and pick each alignment's better state
  logic f_valid_q;
  logic [SLOT_W-1:0] f_slot_q;
  candidate_t f_best_q[ALIGNMENTS];

  for (genvar a = 0; a < ALIGNMENTS; a++) begin : gen_select
    logic plus_stays;
    logic minus_from_plus;
    logic plus_wins;
    logic [REPORTED_BITS-1:0] new_bit;
    alignment_t next;

    assign plus_stays = e_plus_plus_q[a] <= e_minus_plus_q[a];
    assign minus_from_plus = e_plus_minus_q[a] <= e_minus_minus_q[a];
    assign new_bit = (e_count_q[a] < FULL_COUNT) ? REPORTED_BITS'(1) << e_count_q[a] : '0;

    always_comb begin
      next = '0;
      if (!e_edge_q[a]) begin
        next.metric_plus = e_plus_plus_q[a];
        next.metric_minus = e_minus_minus_q[a];
        next.bits_plus = e_bits_plus_q[a];
        next.bits_minus = e_bits_minus_q[a];
        next.count = e_count_q[a];
        plus_wins = e_plus_plus_q[a] <= e_minus_minus_q[a];
      end else begin
        next.metric_plus = plus_stays ? e_plus_plus_q[a] : e_minus_plus_q[a];
        next.bits_plus = plus_stays ? e_bits_plus_q[a] : e_bits_minus_q[a];
        next.metric_minus = minus_from_plus ? e_plus_minus_q[a] : e_minus_minus_q[a];
        next.bits_minus = (minus_from_plus ? e_bits_plus_q[a] : e_bits_minus_q[a]) | new_bit;
        next.count = (e_count_q[a] < FULL_COUNT) ? e_count_q[a] + 1'b1 : FULL_COUNT;
        case ({
          plus_stays, minus_from_plus
        })
          2'b11:   plus_wins = e_plus_plus_q[a] <= e_plus_minus_q[a];
          2'b10:   plus_wins = e_plus_plus_q[a] <= e_minus_minus_q[a];
          2'b01:   plus_wins = e_minus_plus_q[a] <= e_plus_minus_q[a];
          default: plus_wins = e_minus_plus_q[a] <= e_minus_minus_q[a];
        endcase
      end
    end

    assign f_alignments[a] = next;

    always_ff @(posedge clk_i) begin
      f_best_q[a].value <= !e_used_q[a] ? METRIC_NONE
          : VALUE_W'(plus_wins ? next.metric_plus : next.metric_minus);
      f_best_q[a].second <= METRIC_NONE;
      f_best_q[a].alignment <= ALIGN_W'(a);
      f_best_q[a].bits <= plus_wins ? next.bits_plus : next.bits_minus;
    end
  end

  assign e_write = e_valid_q;
  assign e_write_slot = e_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_valid_q <= 1'b0;
    end else begin
      f_valid_q <= e_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    f_slot_q <= e_slot_q;
  end

  // Merge two neighbours, keeping the lower alignment on a tie
  function automatic candidate_t merge(candidate_t left, candidate_t right);
    candidate_t merged;
    if (left.value <= right.value) begin
      merged = left;
      merged.second = (left.second <= right.value) ? left.second : right.value;
    end else begin
      merged = right;
      merged.second = (right.second <= left.value) ? right.second : left.value;
    end
    return merged;
  endfunction

  // Find the best alignment and the runner-up
  logic [LEVELS-1:0] level_valid_q;
  logic [SLOT_W-1:0] level_slot_q[LEVELS];
  candidate_t level1_q[10];
  candidate_t level2_q[5];
  candidate_t level3_q[3];
  candidate_t level4_q[2];
  candidate_t level5_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 10; k++) begin
      level1_q[k] <= merge(f_best_q[2*k], f_best_q[2*k+1]);
    end
    for (int k = 0; k < 5; k++) begin
      level2_q[k] <= merge(level1_q[2*k], level1_q[2*k+1]);
    end
    level3_q[0] <= merge(level2_q[0], level2_q[1]);
    level3_q[1] <= merge(level2_q[2], level2_q[3]);
    level3_q[2] <= level2_q[4];
    level4_q[0] <= merge(level3_q[0], level3_q[1]);
    level4_q[1] <= level3_q[2];
    level5_q <= merge(level4_q[0], level4_q[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_valid_q <= '0;
    end else begin
      level_valid_q <= {level_valid_q[LEVELS-2:0], f_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    level_slot_q[0] <= f_slot_q;
    for (int l = 1; l < LEVELS; l++) begin
      level_slot_q[l] <= level_slot_q[l-1];
    end
  end

  // Take the low half of the margin of the best alignment
  localparam int unsigned LOW_W = 19;
  localparam int unsigned HIGH_W = VALUE_W + 1 - LOW_W;
  logic h_valid_q;
  logic [SLOT_W-1:0] h_slot_q;
  logic [LOW_W:0] h_low_q;
  candidate_t h_best_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_valid_q <= 1'b0;
    end else begin
      h_valid_q <= level_valid_q[LEVELS-1];
    end
  end

  always_ff @(posedge clk_i) begin
    h_slot_q <= level_slot_q[LEVELS-1];
    h_best_q <= level5_q;
    h_low_q  <= {1'b0, level5_q.second[LOW_W-1:0]} - {1'b0, level5_q.value[LOW_W-1:0]};
  end

  // Decide, or give up at the maximum
  logic [COUNT16_W:0] h_sums;
  logic signed [HIGH_W-1:0] second_high;
  logic signed [HIGH_W-1:0] value_high;
  logic signed [HIGH_W-1:0] h_high;
  logic h_above;
  logic h_decided;
  logic result_valid_q;
  step_result_t result_q;

  assign h_sums = (COUNT16_W + 1)'(view_i[h_slot_q].taken) + 1'b1;
  assign second_high = {h_best_q.second[VALUE_W-1], h_best_q.second[VALUE_W-1:LOW_W]};
  assign value_high = {h_best_q.value[VALUE_W-1], h_best_q.value[VALUE_W-1:LOW_W]};
  assign h_high = second_high - value_high - HIGH_W'(h_low_q[LOW_W]);

  // The margin fits the low half, so a positive high half always beats it
  assign h_above = h_high > 0
      || h_high == 0 && h_low_q[LOW_W-1:0] > LOW_W'(view_i[h_slot_q].margin);
  assign h_decided = h_sums >= (COUNT16_W + 1)'(view_i[h_slot_q].min_sums) && h_above;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= h_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    result_q.slot <= h_slot_q;
    result_q.decided <= h_decided;
    result_q.undecided <= !h_decided && h_sums >= (COUNT16_W + 1)'(view_i[h_slot_q].max_sums);
    result_q.edge_index <= h_decided ? h_best_q.alignment : '0;
    result_q.signs <= h_decided ? h_best_q.bits : '0;
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;

  `AZ_ASSERT(known_input, clk_i, rst_ni, !$isunknown(in_valid_i))

  `AZ_ASSERT(
      state_written_before_read, clk_i, rst_ni,
      y_valid |-> !(c_valid_q && c_slot_q == y_slot) && !(d_valid_q && d_slot_q == y_slot) && !(e_valid_q && e_slot_q == y_slot))

`ifndef SYNTHESIS
  // Track the slots with a step between input and result
  logic [BSYNC_SLOTS-1:0] stepping_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stepping_q <= '0;
    end else begin
      if (result_valid_o) begin
        stepping_q[result_o.slot] <= 1'b0;
      end
      if (in_valid_i) begin
        stepping_q[in_slot_i] <= 1'b1;
      end
    end
  end

  `AZ_ASSERT(one_step_per_slot, clk_i, rst_ni, in_valid_i |-> !stepping_q[in_slot_i])
`endif

  `AZ_ASSERT(runner_up_not_better, clk_i, rst_ni, h_valid_q |-> h_best_q.value <= h_best_q.second)

  `AZ_ASSERT(
      split_margin_exact, clk_i, rst_ni,
      h_valid_q |-> h_above == ((VALUE_W + 1)'(h_best_q.second) - (VALUE_W + 1)'(h_best_q.value) > (VALUE_W + 1)'(view_i[h_slot_q].margin)))

  `AZ_COVER(decided_step, clk_i, rst_ni, result_valid_q && result_q.decided)

  `AZ_COVER(undecided_step, clk_i, rst_ni, result_valid_q && result_q.undecided)

endmodule
