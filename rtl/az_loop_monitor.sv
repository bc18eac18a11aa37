// C/N0 window and lock detectors

`include "az_assert.svh"

module az_loop_monitor
  import az_pkg::*;
  import az_loop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                            in_valid_i,
    input logic                            in_process_i,
    input loop_control_t                   in_control_i,
    input logic                            in_pilot_i,
    input logic          [   WINDOW_W-1:0] in_window_i,
    input logic          [THRESHOLD_W-1:0] in_phase_threshold_i,
    input logic          [THRESHOLD_W-1:0] in_code_threshold_i,
    input logic signed   [      ACC_W-1:0] in_i_i,
    input logic signed   [      ACC_W-1:0] in_q_i,
    input logic          [   LENGTH_W-1:0] in_length_i,
    input logic                            in_length_valid_i,

    output logic          out_valid_o,
    output logic          out_last_o,
    output loop_control_t out_control_o,
    output loop_lock_t    out_lock_o
);

  // Stages, in cycles after issue
  localparam int unsigned FIRST = AT_MONITOR + 1;
  localparam int unsigned SCALE = FIRST + 1;
  localparam int unsigned SQUARE = SCALE + 1;
  localparam int unsigned NARROW = SQUARE + 1;
  localparam int unsigned WIDE = NARROW + 1;
  localparam int unsigned PRODUCTS = WIDE + 2;
  localparam int unsigned POWERS = PRODUCTS + 1;
  localparam int unsigned COMPARE = POWERS + 1;
  localparam int unsigned POSITIONS = COMPARE + 1;
  localparam int unsigned LOGS = POSITIONS + 1;
  localparam int unsigned DECIBELS = LOGS + 1;
  localparam int unsigned SCALED = DECIBELS + 1;
  localparam int unsigned LAST = SCALED + 1;
  localparam int unsigned PRODUCT_W = POWER_W + 1;
  localparam int unsigned PART_W = 20;

  // Wide-band sum as two words that add up to it
  typedef struct packed {
    logic [DIFF_W-1:0] partial;
    logic [DIFF_W-1:0] carry;
  } pair_t;

  // Bit length of a magnitude
  function automatic logic [BITS_W-1:0] bit_length(logic [ACC_W-1:0] magnitude);
    logic [BITS_W-1:0] length;
    length = '0;
    for (int unsigned b = 0; b < ACC_W; b++) begin
      if (magnitude[b]) begin
        length = BITS_W'(b + 1);
      end
    end
    return length;
  endfunction

  function automatic logic [ACC_W-1:0] magnitude_of(logic signed [ACC_W-1:0] value);
    return (value < 0) ? $unsigned(-value) : $unsigned(value);
  endfunction

  function automatic logic signed [SCALED_W-1:0] saturate(logic signed [ACC_W-1:0] value);
    localparam logic signed [ACC_W-1:0] HIGH = ACC_W'((1 << (SCALED_W - 1)) - 1);
    localparam logic signed [ACC_W-1:0] LOW = -ACC_W'(1 << (SCALED_W - 1));
    if (value > HIGH) begin
      return SCALED_W'(HIGH);
    end
    if (value < LOW) begin
      return SCALED_W'(LOW);
    end
    return SCALED_W'(value);
  endfunction

  // Reduce three addends to two without a carry chain
  function automatic pair_t compress(logic [DIFF_W-1:0] x, logic [DIFF_W-1:0] y,
                                     logic [DIFF_W-1:0] z);
    pair_t result;
    result.partial = x ^ y ^ z;
    result.carry   = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  // Position of the leading one, 0 for zero
  function automatic logic [POSITION_W-1:0] leading_one(logic [POWER_W-1:0] value);
    logic [POSITION_W-1:0] position;
    position = '0;
    for (int unsigned b = 0; b < POWER_W; b++) begin
      if (value[b]) begin
        position = POSITION_W'(b);
      end
    end
    return position;
  endfunction

  // log2(1 + j / 64) x 1024
  function automatic logic [LOG_FRACTION_W-1:0] log_table(logic [LOG_INDEX_W-1:0] index);
    logic [LOG_FRACTION_W-1:0] value;
    case (index)
      6'd0: value = 0;
      6'd1: value = 23;
      6'd2: value = 45;
      6'd3: value = 68;
      6'd4: value = 90;
      6'd5: value = 111;
      6'd6: value = 132;
      6'd7: value = 153;
      6'd8: value = 174;
      6'd9: value = 194;
      6'd10: value = 214;
      6'd11: value = 234;
      6'd12: value = 254;
      6'd13: value = 273;
      6'd14: value = 292;
      6'd15: value = 311;
      6'd16: value = 330;
      6'd17: value = 348;
      6'd18: value = 366;
      6'd19: value = 384;
      6'd20: value = 402;
      6'd21: value = 419;
      6'd22: value = 436;
      6'd23: value = 454;
      6'd24: value = 470;
      6'd25: value = 487;
      6'd26: value = 504;
      6'd27: value = 520;
      6'd28: value = 536;
      6'd29: value = 552;
      6'd30: value = 568;
      6'd31: value = 584;
      6'd32: value = 599;
      6'd33: value = 614;
      6'd34: value = 629;
      6'd35: value = 644;
      6'd36: value = 659;
      6'd37: value = 674;
      6'd38: value = 689;
      6'd39: value = 703;
      6'd40: value = 717;
      6'd41: value = 731;
      6'd42: value = 745;
      6'd43: value = 759;
      6'd44: value = 773;
      6'd45: value = 787;
      6'd46: value = 800;
      6'd47: value = 813;
      6'd48: value = 827;
      6'd49: value = 840;
      6'd50: value = 853;
      6'd51: value = 866;
      6'd52: value = 879;
      6'd53: value = 891;
      6'd54: value = 904;
      6'd55: value = 916;
      6'd56: value = 929;
      6'd57: value = 941;
      6'd58: value = 953;
      6'd59: value = 965;
      6'd60: value = 977;
      6'd61: value = 989;
      6'd62: value = 1001;
      default: value = 1012;
    endcase
    return value;
  endfunction

  // Only the six bits below the aligned leading one are looked up
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LOG_W-1:0] log_value(logic [POWER_W-1:0] value,
                                                 logic [POSITION_W-1:0] position);
    logic [POWER_W-1:0] aligned;
    aligned = value << (POSITION_W'(POWER_W - 1) - position);
    return {position, LOG_FRACTION_W'(0)} + LOG_W'(log_table(aligned[POWER_W-2-:LOG_INDEX_W]));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Control travelling with each stage
  logic                            valid_q                 [    FIRST:LAST];
  logic                            process_q               [    FIRST:LAST];
  logic                            last_q                  [    FIRST:LAST];
  loop_control_t                   control_q               [    FIRST:LAST];
  logic                            estimate_q              [    FIRST:LAST];
  logic                            pilot_q                 [   FIRST:SCALE];
  logic          [     WINDOW_W:0] window_length_q;
  logic signed   [     DIFF_W-1:0] difference_q            [ WIDE+1:POWERS];
  logic          [   WINDOW_W-1:0] window_q                [  FIRST:NARROW];
  logic          [THRESHOLD_W-1:0] phase_threshold_q       [    FIRST:WIDE];
  logic          [THRESHOLD_W-1:0] code_threshold_q        [    FIRST:WIDE];
  logic          [   LENGTH_W-1:0] length_q                [ FIRST:COMPARE];

  // Datapath registers named by the cycle that uses them
  logic signed   [      ACC_W-1:0] prompt_i_q;
  logic signed   [      ACC_W-1:0] prompt_q_q;
  logic          [     BITS_W-1:0] shift_q;
  logic signed   [   SCALED_W-1:0] scaled_i_q;
  logic signed   [   SCALED_W-1:0] scaled_q_q;
  logic          [ 2*SCALED_W-1:0] square_i_q;
  logic          [ 2*SCALED_W-1:0] square_q_q;
  logic signed   [   NARROW_W-1:0] add_i_q;
  logic signed   [   NARROW_W-1:0] add_q_q;
  // The wide sum's pair has one bit more than the sum
  /* verilator lint_off UNUSEDSIGNAL */
  pair_t                           wide_pair;
  /* verilator lint_on UNUSEDSIGNAL */
  pair_t                           difference_pair;
  logic          [       PART_W:0] wide_low;
  logic          [       PART_W:0] difference_low;
  logic          [WIDE_W-1:PART_W] wide_partial_q;
  logic          [WIDE_W-1:PART_W] wide_carry_q;
  logic          [DIFF_W-1:PART_W] difference_partial_q;
  logic          [DIFF_W-1:PART_W] difference_carry_q;
  logic                            wide_part_carry_q;
  logic                            difference_part_carry_q;
  logic signed   [  PRODUCT_W-1:0] narrow_i_square;
  logic signed   [  PRODUCT_W-1:0] narrow_q_square;
  logic signed   [  PRODUCT_W-1:0] window_wide;
  logic signed   [  PRODUCT_W-1:0] phase_limit;
  logic signed   [  PRODUCT_W-1:0] code_limit;
  logic          [    POWER_W-1:0] narrow_q;
  logic signed   [  PRODUCT_W-1:0] window_wide_q;
  logic signed   [  PRODUCT_W-1:0] phase_limit_q;
  logic signed   [  PRODUCT_W-1:0] code_limit_q;
  logic signed   [  PRODUCT_W-1:0] numerator_q;
  logic signed   [  PRODUCT_W-1:0] denominator_q;
  logic                            phase_lock_q            [  COMPARE:LAST];
  logic                            code_lock_q             [  COMPARE:LAST];
  logic          [ POSITION_W-1:0] numerator_position_q;
  logic          [ POSITION_W-1:0] denominator_position_q;
  logic          [ POSITION_W-1:0] length_position_q;
  logic          [    POWER_W-1:0] numerator_value_q;
  logic          [    POWER_W-1:0] denominator_value_q;
  logic          [    POWER_W-1:0] length_value_q;
  logic          [            1:0] special_q               [POSITIONS:LAST];
  logic          [      LOG_W-1:0] numerator_log_q;
  logic          [      LOG_W-1:0] denominator_log_q;
  logic          [      LOG_W-1:0] length_log_q;
  logic signed   [       DB_W-1:0] db_q;
  logic signed   [      DB_W+16:0] db_product_q;
  logic          [      CN0_W-1:0] cn0_q;

  logic          [     BITS_W-1:0] prompt_bits;
  logic          [     BITS_W-1:0] reference_bits;
  logic                            window_first;
  logic          [     WINDOW_W:0] window_length;
  logic signed   [      DB_W+16:0] db_rounded;
  logic signed   [      DB_W+16:0] db_offset;

  // Choose the window's scale at its first dump
  assign prompt_bits = (bit_length(
      magnitude_of(in_i_i)
  ) > bit_length(
      magnitude_of(in_q_i)
  )) ? bit_length(
      magnitude_of(in_i_i)
  ) : bit_length(
      magnitude_of(in_q_i)
  );
  assign window_first = in_control_i.window_count == '0;
  assign reference_bits = (prompt_bits > in_control_i.previous_bits) ? prompt_bits :
      in_control_i.previous_bits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[FIRST] <= 1'b0;
    end else begin
      valid_q[FIRST] <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    process_q[FIRST]         <= in_process_i;
    last_q[FIRST]            <= 1'b0;
    estimate_q[FIRST]        <= in_length_valid_i;
    control_q[FIRST]         <= in_control_i;
    pilot_q[FIRST]           <= in_pilot_i;
    window_q[FIRST]          <= in_window_i;
    phase_threshold_q[FIRST] <= in_phase_threshold_i;
    code_threshold_q[FIRST]  <= in_code_threshold_i;
    length_q[FIRST]          <= in_length_i;
    prompt_i_q               <= in_i_i;
    prompt_q_q               <= in_q_i;
    if (in_process_i) begin
      if (window_first) begin
        shift_q <= (reference_bits > BITS_W'(SCALE_BITS)) ?
            reference_bits - BITS_W'(SCALE_BITS) : '0;
        control_q[FIRST].window_bits <= prompt_bits;
        control_q[FIRST].shift <= (reference_bits > BITS_W'(SCALE_BITS)) ?
            reference_bits - BITS_W'(SCALE_BITS) : '0;
      end else begin
        shift_q <= in_control_i.shift;
        control_q[FIRST].window_bits <= (prompt_bits > in_control_i.window_bits) ? prompt_bits :
            in_control_i.window_bits;
      end
    end else begin
      shift_q <= in_control_i.shift;
    end
  end

  // Carry the control record along
  for (genvar s = FIRST + 1; s <= LAST; s++) begin : gen_carry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[s] <= 1'b0;
      end else begin
        valid_q[s] <= valid_q[s-1];
      end
    end

    always_ff @(posedge clk_i) begin
      process_q[s]  <= process_q[s-1];
      estimate_q[s] <= estimate_q[s-1];
      if (s != WIDE) begin
        last_q[s] <= last_q[s-1];
      end
      if (s != NARROW && s != WIDE && s != LAST) begin
        control_q[s] <= control_q[s-1];
      end
    end
  end

  for (genvar s = FIRST + 1; s <= NARROW; s++) begin : gen_window
    always_ff @(posedge clk_i) begin
      window_q[s] <= window_q[s-1];
    end
  end

  for (genvar s = FIRST + 1; s <= WIDE; s++) begin : gen_threshold
    always_ff @(posedge clk_i) begin
      phase_threshold_q[s] <= phase_threshold_q[s-1];
      code_threshold_q[s]  <= code_threshold_q[s-1];
    end
  end

  for (genvar s = FIRST + 1; s <= COMPARE; s++) begin : gen_length
    always_ff @(posedge clk_i) begin
      length_q[s] <= length_q[s-1];
    end
  end

  // Scale to 16 bits
  always_ff @(posedge clk_i) begin
    pilot_q[SCALE] <= pilot_q[FIRST];
    scaled_i_q <= saturate(prompt_i_q >>> shift_q);
    scaled_q_q <= saturate(prompt_q_q >>> shift_q);
  end

  // Square and wipe the data sign
  always_ff @(posedge clk_i) begin
    square_i_q <= $unsigned(32'(scaled_i_q) * 32'(scaled_i_q));
    square_q_q <= $unsigned(32'(scaled_q_q) * 32'(scaled_q_q));
    if (pilot_q[SCALE] || scaled_i_q >= 0) begin
      add_i_q <= NARROW_W'(scaled_i_q);
      add_q_q <= NARROW_W'(scaled_q_q);
    end else begin
      add_i_q <= -NARROW_W'(scaled_i_q);
      add_q_q <= -NARROW_W'(scaled_q_q);
    end
  end

  // Gather the wide-band sums in carry-save form
  //   Each sum resolves its low 20 bits here and its high bits a stage later, with the carry
  //   between the parts registered, so that no wide carry chain settles in one cycle. The
  //   difference adds the complement of q^2, and its low part adds the one that negates it.
  always_comb begin
    wide_pair = compress(DIFF_W'(control_q[SQUARE].wide), DIFF_W'(square_i_q), DIFF_W'(square_q_q));
    difference_pair =
        compress(control_q[SQUARE].difference, DIFF_W'(square_i_q), ~DIFF_W'(square_q_q));
  end

  assign wide_low = (PART_W + 1)'(wide_pair.partial[PART_W-1:0]) +
      (PART_W + 1)'(wide_pair.carry[PART_W-1:0]);
  assign difference_low = (PART_W + 1)'(difference_pair.partial[PART_W-1:0]) +
      (PART_W + 1)'(difference_pair.carry[PART_W-1:0]) + (PART_W + 1)'(1);

  // Accumulate the narrow-band sums and the wide-band low parts
  always_ff @(posedge clk_i) begin
    control_q[NARROW] <= control_q[SQUARE];
    wide_partial_q <= wide_pair.partial[WIDE_W-1:PART_W];
    wide_carry_q <= wide_pair.carry[WIDE_W-1:PART_W];
    wide_part_carry_q <= wide_low[PART_W];
    difference_partial_q <= difference_pair.partial[DIFF_W-1:PART_W];
    difference_carry_q <= difference_pair.carry[DIFF_W-1:PART_W];
    difference_part_carry_q <= difference_low[PART_W];
    if (process_q[SQUARE]) begin
      control_q[NARROW].sum_i <= control_q[SQUARE].sum_i + add_i_q;
      control_q[NARROW].sum_q <= control_q[SQUARE].sum_q + add_q_q;
      control_q[NARROW].wide[PART_W-1:0] <= wide_low[PART_W-1:0];
      control_q[NARROW].difference[PART_W-1:0] <= difference_low[PART_W-1:0];
    end
  end

  // Resolve the wide-band high parts and count the window
  assign window_length = (window_q[NARROW] == '0) ? (WINDOW_W + 1)'(1) : {1'b0, window_q[NARROW]};

  always_ff @(posedge clk_i) begin
    window_length_q <= window_length;
  end

  always_ff @(posedge clk_i) begin
    control_q[WIDE] <= control_q[NARROW];
    last_q[WIDE] <= 1'b0;
    if (process_q[NARROW]) begin
      control_q[WIDE].wide[WIDE_W-1:PART_W] <= wide_partial_q + wide_carry_q +
          (WIDE_W - PART_W)'(wide_part_carry_q);
      control_q[WIDE].difference[DIFF_W-1:PART_W] <= difference_partial_q + difference_carry_q +
          (DIFF_W - PART_W)'(difference_part_carry_q);
      control_q[WIDE].window_count <= control_q[NARROW].window_count + 1'b1;
      last_q[WIDE] <= {1'b0, control_q[NARROW].window_count} + 1'b1 >= window_length;
    end
  end

  // Form the window powers and limits
  az_loop_mul #(
      .A_W  (NARROW_W),
      .B_W  (NARROW_W),
      .LOW_W(12)
  ) u_square_i (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(control_q[WIDE].sum_i),
      .b_i(control_q[WIDE].sum_i),
      .p_o(narrow_i_square[2*NARROW_W-1:0])
  );

  az_loop_mul #(
      .A_W  (NARROW_W),
      .B_W  (NARROW_W),
      .LOW_W(12)
  ) u_square_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i(control_q[WIDE].sum_q),
      .b_i(control_q[WIDE].sum_q),
      .p_o(narrow_q_square[2*NARROW_W-1:0])
  );

  assign narrow_i_square[PRODUCT_W-1] = narrow_i_square[2*NARROW_W-1];
  assign narrow_q_square[PRODUCT_W-1] = narrow_q_square[2*NARROW_W-1];

  az_loop_mul #(
      .A_W  (WIDE_W + 1),
      .B_W  (9),
      .LOW_W(4)
  ) u_window_wide (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i($signed({1'b0, control_q[WIDE].wide})),
      .b_i($signed(window_length_q)),
      .p_o(window_wide)
  );

  az_loop_mul #(
      .A_W  (WIDE_W + 1),
      .B_W  (9),
      .LOW_W(4)
  ) u_phase_limit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i($signed({1'b0, control_q[WIDE].wide})),
      .b_i($signed({1'b0, phase_threshold_q[WIDE]})),
      .p_o(phase_limit)
  );

  az_loop_mul #(
      .A_W  (WIDE_W + 1),
      .B_W  (9),
      .LOW_W(4)
  ) u_code_limit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_i($signed({1'b0, control_q[WIDE].wide})),
      .b_i($signed({1'b0, code_threshold_q[WIDE]})),
      .p_o(code_limit)
  );

  always_ff @(posedge clk_i) begin
    difference_q[WIDE+1]   <= control_q[WIDE].difference;
    difference_q[PRODUCTS] <= difference_q[WIDE+1];
  end

  // Add the narrow-band powers
  always_ff @(posedge clk_i) begin
    narrow_q             <= POWER_W'(narrow_i_square + narrow_q_square);
    window_wide_q        <= window_wide;
    phase_limit_q        <= phase_limit;
    code_limit_q         <= code_limit;
    difference_q[POWERS] <= difference_q[PRODUCTS];
  end

  // Compare against the thresholds and form the ratio terms
  always_ff @(posedge clk_i) begin
    numerator_q <= $signed({1'b0, narrow_q}) - $signed(PRODUCT_W'(control_q[POWERS].wide));
    denominator_q <= window_wide_q - $signed({1'b0, narrow_q});
    phase_lock_q[COMPARE] <= $signed(
        {difference_q[POWERS][DIFF_W-1], difference_q[POWERS], 8'd0}
    ) > phase_limit_q;
    code_lock_q[COMPARE] <= $signed({1'b0, narrow_q, 4'd0}) > (PRODUCT_W + 4)'(code_limit_q);
  end

  // Find the leading ones
  always_ff @(posedge clk_i) begin
    numerator_value_q <= POWER_W'(numerator_q);
    denominator_value_q <= POWER_W'(denominator_q);
    length_value_q <= POWER_W'(length_q[COMPARE]);
    numerator_position_q <= leading_one(POWER_W'(numerator_q));
    denominator_position_q <= leading_one(POWER_W'(denominator_q));
    length_position_q <= leading_one(POWER_W'(length_q[COMPARE]));
    if (numerator_q <= 0 || !estimate_q[COMPARE]) begin
      special_q[POSITIONS] <= 2'd1;
    end else if (denominator_q <= 0) begin
      special_q[POSITIONS] <= 2'd2;
    end else begin
      special_q[POSITIONS] <= 2'd0;
    end
  end

  // Look up the logarithms
  always_ff @(posedge clk_i) begin
    numerator_log_q   <= log_value(numerator_value_q, numerator_position_q);
    denominator_log_q <= log_value(denominator_value_q, denominator_position_q);
    length_log_q      <= log_value(length_value_q, length_position_q);
  end

  // Combine the logarithms and scale to 1/256 dB-Hz
  always_ff @(posedge clk_i) begin
    db_q <= $signed({2'b00, numerator_log_q}) - $signed({2'b00, denominator_log_q}) -
        $signed({2'b00, length_log_q});
  end

  always_ff @(posedge clk_i) begin
    db_product_q <= db_q * $signed({1'b0, 16'(DB_FACTOR)});
  end

  assign db_rounded = (db_product_q + (DB_W + 17)'(1 << 15)) >>> 16;
  assign db_offset  = db_rounded + (DB_W + 17)'(DB_OFFSET);

  always_ff @(posedge clk_i) begin
    if (special_q[SCALED] == 2'd1 || db_offset < 0) begin
      cn0_q <= '0;
    end else if (special_q[SCALED] == 2'd2 || db_offset > (DB_W + 17)'(65535)) begin
      cn0_q <= '1;
    end else begin
      cn0_q <= CN0_W'(db_offset);
    end
  end

  for (genvar s = COMPARE + 1; s <= LAST; s++) begin : gen_lock_carry
    always_ff @(posedge clk_i) begin
      phase_lock_q[s] <= phase_lock_q[s-1];
      code_lock_q[s]  <= code_lock_q[s-1];
      if (s > POSITIONS) begin
        special_q[s] <= special_q[s-1];
      end
    end
  end

  // Restart the sums after the window's last dump
  always_ff @(posedge clk_i) begin
    control_q[LAST] <= control_q[LAST-1];
    if (process_q[LAST-1] && last_q[LAST-1]) begin
      control_q[LAST].window_count <= '0;
      control_q[LAST].previous_bits <= control_q[LAST-1].window_bits;
      control_q[LAST].window_bits <= '0;
      control_q[LAST].sum_i <= '0;
      control_q[LAST].sum_q <= '0;
      control_q[LAST].wide <= '0;
      control_q[LAST].difference <= '0;
    end
  end

  assign out_valid_o           = valid_q[LAST];
  assign out_last_o            = process_q[LAST] && last_q[LAST];
  assign out_control_o         = control_q[LAST];
  assign out_lock_o.phase_lock = phase_lock_q[LAST];
  assign out_lock_o.code_lock  = code_lock_q[LAST];
  assign out_lock_o.cn0        = cn0_q;

  `AZ_ASSERT(shift_in_range, clk_i, rst_ni,
             valid_q[FIRST] && process_q[FIRST] |-> control_q[FIRST].shift <= 5'd16)

  `AZ_ASSERT(
      window_restarts, clk_i, rst_ni,
      out_valid_o && out_last_o |-> out_control_o.window_count == '0 && out_control_o.wide == '0)

  `AZ_COVER(window_ends, clk_i, rst_ni, out_valid_o && out_last_o)

endmodule
