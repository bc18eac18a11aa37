// Carrier and code loop filters

`include "az_assert.svh"

module az_loop_filter
  import az_pkg::*;
  import az_loop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       process_i,
    input logic                       pilot_i,
    input logic                       fll_i,
    input logic                       third_order_i,
    input logic                       prompt_zero_i,
    input logic signed  [ANGLE_W-1:0] angle_i,
    input loop_filter_t               state_i,

    // The monitor takes the window, thresholds and flags
    /* verilator lint_off UNUSEDSIGNAL */
    input loop_settings_t settings_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic signed [ANGLE_W-1:0] quotient_i,
    input logic                      divide_zero_i,

    output loop_filter_t               state_o,
    output logic         [PHASE_W-1:0] carrier_rate_o,
    output logic         [PHASE_W-1:0] code_rate_o
);

  // Stages, in cycles after issue
  localparam int unsigned FIRST = AT_FILTER;
  localparam int unsigned ERRORS = AT_FILTER_SETTINGS;
  localparam int unsigned COEFFICIENTS = ERRORS + 1;
  localparam int unsigned ROUNDED = COEFFICIENTS + 3;
  localparam int unsigned TERMS_READY = ROUNDED + 1;
  localparam int unsigned CARRY_SAVE = TERMS_READY + 1;
  localparam int unsigned STATE_OUT = AT_FILTER_WRITE;
  localparam int unsigned AID_INPUT = STATE_OUT + 1;
  localparam int unsigned AIDED = AID_INPUT + 3;
  localparam int unsigned CODE_ERROR = AT_CODE_ERROR;
  localparam int unsigned CODE_ROUNDED = CODE_ERROR + 3;
  localparam int unsigned CODE_STEP = CODE_ROUNDED + 3;
  localparam int unsigned RATE_OUT = AT_RATE;

  localparam int unsigned TERMS = 5;
  localparam int unsigned PRODUCT_W = MANTISSA_W + ERROR_W;
  localparam int unsigned CODE_PRODUCT_W = MANTISSA_W + CODE_ERROR_W;
  localparam int unsigned AID_W = PHASE_W + 1 + AIDING_W + 1;
  localparam int unsigned PART_W = 16;
  localparam int unsigned PARTS = STATE_W / PART_W;
  localparam int unsigned RESOLVED = CARRY_SAVE + PARTS;
  localparam int unsigned TOTALS = 3;

  typedef enum int unsigned {
    TERM_K1 = 0,
    TERM_K2 = 1,
    TERM_K3 = 2,
    TERM_F1 = 3,
    TERM_F2 = 4
  } term_e;

  typedef enum int unsigned {
    TOTAL_A       = 0,
    TOTAL_V       = 1,
    TOTAL_CARRIER = 2
  } total_e;

  // Move an angle outside a quarter cycle by half a cycle
  function automatic logic signed [ERROR_W-1:0] fold(logic signed [ERROR_W-1:0] value);
    return {value[ERROR_W-2], value[ERROR_W-2:0]};
  endfunction

  // Coefficient words use bits [28:0]
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [MANTISSA_W-1:0] mantissa(logic [COEFF_WORD_W-1:0] word);
    return $signed(word[MANTISSA_W-1:0]);
  endfunction

  function automatic logic [COEFF_SHIFT_W-1:0] shift_of(logic [COEFF_WORD_W-1:0] word);
    return word[MANTISSA_W+:COEFF_SHIFT_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [PRODUCT_W:0] half_of(logic [COEFF_SHIFT_W-1:0] shift);
    return (shift == '0) ? '0 : (PRODUCT_W + 1)'(1) <<< (shift - 1'b1);
  endfunction

  // Reduce three addends to two without a carry chain
  function automatic loop_pair_t compress(logic [STATE_W-1:0] x, logic [STATE_W-1:0] y,
                                          logic [STATE_W-1:0] z);
    loop_pair_t result;
    result.partial = x ^ y ^ z;
    result.carry   = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  logic                              process_q         [         FIRST+1:RATE_OUT];
  logic                              pilot_q;
  logic                              fll_q;
  logic                              third_order_q     [      FIRST+1:TERMS_READY];
  loop_filter_t                      state_q           [      FIRST+1:STATE_OUT-1];
  logic signed  [       ERROR_W-1:0] theta_q;
  logic signed  [       ERROR_W-1:0] phase_error_q;
  logic signed  [       ERROR_W-1:0] frequency_error_q;
  logic signed  [    MANTISSA_W-1:0] mantissa_q        [                    TERMS];
  logic signed  [       ERROR_W-1:0] error_q           [                    TERMS];
  logic signed  [     PRODUCT_W-1:0] product           [                    TERMS];
  logic         [ COEFF_SHIFT_W-1:0] shift_q           [     COEFFICIENTS:ROUNDED] [ TERMS];
  logic signed  [       PRODUCT_W:0] rounded_q         [                    TERMS];
  logic signed  [       STATE_W-1:0] term_q            [                    TERMS];
  logic signed  [       STATE_W-1:0] step_k3;
  logic signed  [       STATE_W-1:0] step_f2;
  loop_pair_t                        a_pair;
  loop_pair_t                        v_pair;
  loop_pair_t                        v_mixed;
  loop_pair_t                        v_total;
  loop_pair_t                        carrier_mixed;
  // The carry half of a total is dropped part by part as the parts resolve
  /* verilator lint_off UNUSEDSIGNAL */
  loop_pair_t                        total_q           [      CARRY_SAVE:RESOLVED] [TOTALS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              part_carry_q      [  CARRY_SAVE+1:RESOLVED-1] [TOTALS];
  logic signed  [       STATE_W-1:0] a_new;
  logic signed  [       STATE_W-1:0] v_new;
  // The rate drops the 16 fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed  [       STATE_W-1:0] carrier_full;
  /* verilator lint_on UNUSEDSIGNAL */
  loop_filter_t                      state_out_q;
  logic         [       PHASE_W-1:0] carrier_q         [       STATE_OUT:RATE_OUT];
  logic         [       PHASE_W-1:0] code_start_q      [          STATE_OUT:AIDED];
  logic         [       PHASE_W-1:0] carrier_start_q;
  logic         [  COEFF_WORD_W-1:0] code_word_q       [COEFFICIENTS:CODE_ROUNDED];
  logic         [      AIDING_W-1:0] aiding_q          [   COEFFICIENTS:AID_INPUT];
  logic signed  [         PHASE_W:0] carrier_change_q;
  logic signed  [         AID_W-1:0] aid_product;
  logic         [       PHASE_W-1:0] aid_q;
  logic         [       PHASE_W-1:0] code_base_q       [       AIDED+1:RATE_OUT-1];
  logic signed  [  CODE_ERROR_W-1:0] code_error_q;
  logic signed  [CODE_PRODUCT_W-1:0] code_product;
  logic signed  [  CODE_PRODUCT_W:0] code_rounded_q;
  logic signed  [  CODE_PRODUCT_W:0] code_shifted_q;
  logic         [       PHASE_W-1:0] code_step_q       [     CODE_STEP:RATE_OUT-1];
  logic         [       PHASE_W-1:0] code_rate_q;
  logic         [ COEFF_SHIFT_W-1:0] code_shift_q;
  logic signed  [       ERROR_W-1:0] theta_carry_q     [       ERRORS:STATE_OUT-1];

  // Quantize the prompt angle
  always_ff @(posedge clk_i) begin
    process_q[FIRST+1]     <= process_i;
    pilot_q                <= pilot_i;
    fll_q                  <= fll_i;
    third_order_q[FIRST+1] <= third_order_i;
    state_q[FIRST+1]       <= state_i;
    theta_q                <= prompt_zero_i ? '0 : ERROR_W'((angle_i + ANGLE_W'(128)) >>> 8);
  end

  for (genvar s = FIRST + 2; s <= RATE_OUT; s++) begin : gen_process
    always_ff @(posedge clk_i) begin
      process_q[s] <= process_q[s-1];
    end
  end

  for (genvar s = FIRST + 2; s <= TERMS_READY; s++) begin : gen_order
    always_ff @(posedge clk_i) begin
      third_order_q[s] <= third_order_q[s-1];
    end
  end

  for (genvar s = FIRST + 2; s <= STATE_OUT - 1; s++) begin : gen_state
    always_ff @(posedge clk_i) begin
      state_q[s] <= state_q[s-1];
    end
  end

  // Form the phase and frequency errors
  always_ff @(posedge clk_i) begin
    phase_error_q <= pilot_q ? theta_q : fold(theta_q);
    if (fll_q && state_q[FIRST+1].theta_valid) begin
      frequency_error_q <= pilot_q ? theta_q - state_q[FIRST+1].theta :
          fold(theta_q - state_q[FIRST+1].theta);
    end else begin
      frequency_error_q <= '0;
    end
  end

  // Multiply the errors by the coefficients
  for (genvar t = 0; t < TERMS; t++) begin : gen_term
    logic [COEFF_WORD_W-1:0] word;
    logic signed [ERROR_W-1:0] error;

    always_comb begin
      case (t)
        TERM_K1: word = settings_i.k1;
        TERM_K2: word = settings_i.k2;
        TERM_K3: word = settings_i.k3;
        TERM_F1: word = settings_i.f1;
        default: word = settings_i.f2;
      endcase
    end

    assign error = (t >= TERM_F1) ? frequency_error_q : phase_error_q;

    // Register the settings word ahead of the multiplier, since it comes straight from a RAM
    always_ff @(posedge clk_i) begin
      mantissa_q[t] <= mantissa(word);
      error_q[t] <= error;
    end

    az_loop_mul #(
        .A_W  (ERROR_W),
        .B_W  (MANTISSA_W),
        .LOW_W(12)
    ) u_product (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .a_i(error_q[t]),
        .b_i(mantissa_q[t]),
        .p_o(product[t])
    );

    always_ff @(posedge clk_i) begin
      shift_q[COEFFICIENTS][t] <= shift_of(word);
      for (int unsigned s = COEFFICIENTS + 1; s <= ROUNDED; s++) begin
        shift_q[s][t] <= shift_q[s-1][t];
      end
    end

    // Round to nearest, then shift
    always_ff @(posedge clk_i) begin
      rounded_q[t] <= (PRODUCT_W + 1)'(product[t]) + half_of(shift_q[ROUNDED-1][t]);
    end

    always_ff @(posedge clk_i) begin
      term_q[t] <= STATE_W'(rounded_q[t] >>> shift_q[ROUNDED][t]);
    end
  end

  // Keep the code coefficient and the aiding ratio for later
  always_ff @(posedge clk_i) begin
    code_word_q[COEFFICIENTS] <= settings_i.d1;
    aiding_q[COEFFICIENTS]    <= settings_i.aiding_ratio;
  end

  for (genvar s = COEFFICIENTS + 1; s <= CODE_ROUNDED; s++) begin : gen_code_word
    always_ff @(posedge clk_i) begin
      code_word_q[s] <= code_word_q[s-1];
    end
  end

  for (genvar s = COEFFICIENTS + 1; s <= AID_INPUT; s++) begin : gen_aiding
    always_ff @(posedge clk_i) begin
      aiding_q[s] <= aiding_q[s-1];
    end
  end

  // Gather the new states and the carrier in carry-save form
  //   The third-order state a' = a + k3 + f2, the second-order state v' = v + a' + k2 + f1 and the
  //   carrier v' + k1 + 2^15 are each reduced to a partial sum and a carry word, so that no 48-bit
  //   carry chain has to settle in one cycle. All three wrap at 48 bits, as the model does.
  always_comb begin
    step_k3       = third_order_q[TERMS_READY] ? term_q[TERM_K3] : '0;
    step_f2       = third_order_q[TERMS_READY] ? term_q[TERM_F2] : '0;
    a_pair        = compress(state_q[TERMS_READY].a, step_k3, step_f2);
    v_pair        = compress(state_q[TERMS_READY].v, term_q[TERM_K2], term_q[TERM_F1]);
    v_mixed       = compress(a_pair.partial, a_pair.carry, v_pair.partial);
    v_total       = compress(v_mixed.partial, v_mixed.carry, v_pair.carry);
    carrier_mixed = compress(v_total.partial, v_total.carry, term_q[TERM_K1]);
  end

  always_ff @(posedge clk_i) begin
    total_q[CARRY_SAVE][TOTAL_A] <= a_pair;
    total_q[CARRY_SAVE][TOTAL_V] <= v_total;
    total_q[CARRY_SAVE][TOTAL_CARRIER] <= compress(
        carrier_mixed.partial, carrier_mixed.carry, STATE_W'(1 << 15)
    );
  end

  // Resolve one 16-bit part of each total per stage, low part first
  for (genvar s = CARRY_SAVE + 1; s <= RESOLVED; s++) begin : gen_part
    localparam int unsigned LOW = (s - CARRY_SAVE - 1) * PART_W;

    for (genvar t = 0; t < TOTALS; t++) begin : gen_total
      // The top part's carry out is dropped, since the state wraps
      /* verilator lint_off UNUSEDSIGNAL */
      logic [PART_W:0] part;
      /* verilator lint_on UNUSEDSIGNAL */
      logic            carry_in;

      if (s == CARRY_SAVE + 1) begin : gen_first
        assign carry_in = 1'b0;
      end else begin : gen_next
        assign carry_in = part_carry_q[s-1][t];
      end

      assign part = (PART_W + 1)'(total_q[s-1][t].partial[LOW+:PART_W]) +
          (PART_W + 1)'(total_q[s-1][t].carry[LOW+:PART_W]) + (PART_W + 1)'(carry_in);

      always_ff @(posedge clk_i) begin
        total_q[s][t] <= total_q[s-1][t];
        total_q[s][t].partial[LOW+:PART_W] <= part[PART_W-1:0];
      end

      // Pass the carry to the next part
      if (s < RESOLVED) begin : gen_carry
        always_ff @(posedge clk_i) begin
          part_carry_q[s][t] <= part[PART_W];
        end
      end
    end
  end

  assign a_new        = total_q[RESOLVED][TOTAL_A].partial;
  assign v_new        = total_q[RESOLVED][TOTAL_V].partial;
  assign carrier_full = total_q[RESOLVED][TOTAL_CARRIER].partial;

  // Hand back the new state and carrier rate
  always_ff @(posedge clk_i) begin
    state_out_q <= state_q[STATE_OUT-1];
    if (process_q[STATE_OUT-1]) begin
      state_out_q.v <= v_new;
      state_out_q.a <= a_new;
      state_out_q.theta <= theta_carry_q[STATE_OUT-1];
      state_out_q.theta_valid <= 1'b1;
    end else begin
      state_out_q.theta_valid <= 1'b0;
    end
    carrier_q[STATE_OUT] <= carrier_full[STATE_W-1:16];
    code_start_q[STATE_OUT] <= state_q[STATE_OUT-1].code_start;
    carrier_start_q <= state_q[STATE_OUT-1].carrier_start;
  end

  assign state_o = state_out_q;

  always_ff @(posedge clk_i) begin
    theta_carry_q[ERRORS] <= theta_q;
    for (int unsigned s = ERRORS + 1; s <= STATE_OUT - 1; s++) begin
      theta_carry_q[s] <= theta_carry_q[s-1];
    end
  end

  for (genvar s = STATE_OUT + 1; s <= RATE_OUT; s++) begin : gen_carrier
    always_ff @(posedge clk_i) begin
      carrier_q[s] <= carrier_q[s-1];
    end
  end

  for (genvar s = STATE_OUT + 1; s <= AIDED; s++) begin : gen_code_start
    always_ff @(posedge clk_i) begin
      code_start_q[s] <= code_start_q[s-1];
    end
  end

  // Aid the code loop with the carrier rate change
  always_ff @(posedge clk_i) begin
    carrier_change_q <= $signed({carrier_q[STATE_OUT][PHASE_W-1], carrier_q[STATE_OUT]}) -
        $signed({carrier_start_q[PHASE_W-1], carrier_start_q});
  end

  az_loop_mul #(
      .A_W  (PHASE_W + 1),
      .B_W  (AIDING_W + 1),
      .LOW_W(8)
  ) u_aid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(carrier_change_q),
      .b_i($signed({1'b0, aiding_q[AID_INPUT]})),
      .p_o(aid_product)
  );

  always_ff @(posedge clk_i) begin
    aid_q <= PHASE_W'((aid_product + AID_W'(1 << 19)) >>> 20);
  end

  always_ff @(posedge clk_i) begin
    code_base_q[AIDED+1] <= code_start_q[AIDED] + aid_q;
  end

  for (genvar s = AIDED + 2; s <= RATE_OUT - 1; s++) begin : gen_code_base
    always_ff @(posedge clk_i) begin
      code_base_q[s] <= code_base_q[s-1];
    end
  end

  // Round the code error term and add it to the aided rate
  always_ff @(posedge clk_i) begin
    code_error_q <= divide_zero_i ? '0 : CODE_ERROR_W'((quotient_i + ANGLE_W'(128)) >>> 8);
  end

  az_loop_mul #(
      .A_W  (MANTISSA_W),
      .B_W  (CODE_ERROR_W),
      .LOW_W(9)
  ) u_code (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(mantissa(code_word_q[CODE_ERROR+1])),
      .b_i(code_error_q),
      .p_o(code_product)
  );

  always_ff @(posedge clk_i) begin
    code_rounded_q <= (CODE_PRODUCT_W + 1)'(code_product) + (CODE_PRODUCT_W + 1)'(half_of(
        shift_of(code_word_q[CODE_ROUNDED])
    ));
    code_shift_q <= shift_of(code_word_q[CODE_ROUNDED]);
  end

  always_ff @(posedge clk_i) begin
    code_shifted_q <= code_rounded_q >>> code_shift_q;
  end

  always_ff @(posedge clk_i) begin
    code_step_q[CODE_STEP]   <= PHASE_W'((code_shifted_q + (CODE_PRODUCT_W + 1)'(1 << 15)) >>> 16);
    code_step_q[CODE_STEP+1] <= code_step_q[CODE_STEP];
  end

  always_ff @(posedge clk_i) begin
    code_rate_q <= code_base_q[RATE_OUT-1] + code_step_q[RATE_OUT-1];
  end

  assign carrier_rate_o = carrier_q[RATE_OUT];
  assign code_rate_o    = code_rate_q;

  // Checks skip the cycles whose pipeline registers never held a job
  `AZ_ASSERT(theta_valid_marks_process, clk_i, rst_ni,
             !$isunknown(process_q[STATE_OUT]) |-> state_o.theta_valid == process_q[STATE_OUT])

`ifndef SYNTHESIS
  // Keep the state that entered the output stage
  loop_filter_t state_in_q;

  always_ff @(posedge clk_i) begin
    state_in_q <= state_q[STATE_OUT-1];
  end

  `AZ_ASSERT(
      state_kept_without_loop, clk_i, rst_ni,
      process_q[STATE_OUT] == 1'b0 && !$isunknown(state_in_q)
      |-> state_o.v == state_in_q.v && state_o.a == state_in_q.a && state_o.code_start == state_in_q.code_start)
`endif

  `AZ_ASSERT(no_frequency_error_without_fll, clk_i, rst_ni, $past(fll_q)
                                                            == 1'b0 |-> frequency_error_q == '0)

  `AZ_ASSERT(no_code_error_without_divide, clk_i, rst_ni, $past(divide_zero_i)
                                                          == 1'b1 |-> code_error_q == '0)

  `AZ_COVER(third_order_step, clk_i, rst_ni, process_q[STATE_OUT] && third_order_q[TERMS_READY])

  // Check that the totals resolve by the stage before the state leaves
  if (RESOLVED != STATE_OUT - 1 || PARTS * PART_W != STATE_W) begin : gen_part_check
    $error("az_loop_filter: the state parts must resolve by the stage before the state leaves");
  end

endmodule
