// LFSR 32-step jump pipeline

`include "az_assert.svh"

module az_codeng_lfsr_jump
  import az_pkg::*;
  import az_codeng_pkg::*;
#(
    parameter int unsigned STEPS_PER_STAGE = 4,
    localparam int unsigned STAGES = HALF_CHIPS / STEPS_PER_STAGE
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  pass_tag_t                    tag_i,
    input  lfsr_code_t                   code_i,
    input  lfsr_state_t                  state_i,
    input  logic        [ ADVANCE_W-1:0] advance_i,
    output logic                         valid_o,
    output pass_tag_t                    tag_o,
    output lfsr_code_t                   code_o,
    output lfsr_state_t                  state_o,
    output logic        [HALF_CHIPS-1:0] chips_o
);

  // Select the output stage of a register
  function automatic logic [LFSR_W-1:0] output_select(logic [STAGES_W-1:0] stages);
    return LFSR_W'(1) << (stages - STAGES_W'(1));
  endfunction

  // Form the chip of the current state
  function automatic logic output_chip(logic b_enable, logic [LFSR_W-1:0] a_state,
                                       logic [LFSR_W-1:0] b_state, logic [LFSR_W-1:0] a_select,
                                       logic [LFSR_W-1:0] b_select);
    return |(a_state & a_select) ^ (b_enable & |(b_state & b_select));
  endfunction

  // Restarts of one counter over a stage's steps, and the count left after them
  typedef struct packed {
    logic [STEPS_PER_STAGE-1:0] restart;
    logic [CHIP_W-1:0]          left;
  } count_t;

  // Find each step's restart from comparisons of the stage's inputs with small constants, which
  // avoids a chain of decrements and compares through the stage
  function automatic count_t count_steps(logic [CHIP_W-1:0] left, logic [CHIP_W-1:0] reload,
                                         logic self_enable, logic [STEPS_PER_STAGE-1:0] forced,
                                         logic [STEPS_PER_STAGE-1:0] taken);
    count_t result;
    logic [STEPS_PER_STAGE:0] left_is;
    logic [STEPS_PER_STAGE-1:0] reload_is;
    logic [STEPS_PER_STAGE-1:0] last;
    logic none;
    logic one;
    logic [CHIP_W-1:0] steps;

    // Compare the counts with the step numbers
    for (int m = 1; m <= STEPS_PER_STAGE; m++) begin
      left_is[m] = left == CHIP_W'(m);
    end
    for (int m = 1; m < STEPS_PER_STAGE; m++) begin
      reload_is[m] = reload == CHIP_W'(m);
    end

    // Track the last restart, since the count reaches 1 a fixed number of steps after it
    none  = 1'b1;
    last  = '0;
    steps = '0;
    for (int k = 0; k < STEPS_PER_STAGE; k++) begin
      one = none && left_is[k+1];
      for (int j = 0; j < k; j++) begin
        one = one || (last[j] && reload_is[k-j]);
      end
      result.restart[k] = taken[k] && (forced[k] || (self_enable && one));
      if (result.restart[k]) begin
        none = 1'b0;
        last = '0;
        last[k] = 1'b1;
      end
      steps = steps + CHIP_W'(taken[k]);
    end

    // Count down from the last reload, or from the stage input
    result.left = left - steps;
    for (int j = 0; j < STEPS_PER_STAGE; j++) begin
      if (last[j]) begin
        result.left = reload - (steps - CHIP_W'(j + 1));
      end
    end
    return result;
  endfunction

  // Shift a register by one chip
  function automatic logic [LFSR_W-1:0] shift(logic [LFSR_W-1:0] state, logic [LFSR_W-1:0] taps);
    return {state[LFSR_W-2:0], ^(state & taps)};
  endfunction

  for (genvar s = 0; s < STAGES; s++) begin : gen_stage
    localparam int unsigned CHIPS_IN = s * STEPS_PER_STAGE;
    localparam int unsigned CHIPS_OUT = CHIPS_IN + STEPS_PER_STAGE;

    logic                              in_valid;
    pass_tag_t                         in_tag;
    lfsr_code_t                        in_code;
    lfsr_state_t                       in_state;
    logic        [      ADVANCE_W-1:0] in_advance;
    lfsr_state_t                       out_state;
    logic        [STEPS_PER_STAGE-1:0] out_chips;
    logic                              valid_q;
    pass_tag_t                         tag_q;
    lfsr_code_t                        code_q;
    lfsr_state_t                       state_q;
    logic        [      CHIPS_OUT-1:0] chips_q;

    // Take the previous stage
    if (s == 0) begin : gen_first
      assign in_valid   = valid_i;
      assign in_tag     = tag_i;
      assign in_code    = code_i;
      assign in_state   = state_i;
      assign in_advance = advance_i;
    end else begin : gen_next
      assign in_valid   = gen_stage[s-1].valid_q;
      assign in_tag     = gen_stage[s-1].tag_q;
      assign in_code    = gen_stage[s-1].code_q;
      assign in_state   = gen_stage[s-1].state_q;
      assign in_advance = gen_stage[s-1].gen_advance.advance_q;
    end

    // Run this stage's steps, restarting a register after its count reaches 1 and both
    // registers after the period count does
    always_comb begin
      logic [LFSR_W-1:0] a_select;
      logic [LFSR_W-1:0] b_select;
      logic [STEPS_PER_STAGE-1:0] taken;
      count_t period;
      count_t a_count;
      count_t b_count;
      a_select = output_select(in_code.a_stages);
      b_select = output_select(in_code.b_stages);
      for (int k = 0; k < STEPS_PER_STAGE; k++) begin
        taken[k] = 32'(in_advance) > CHIPS_IN + k;
      end
      period = count_steps(in_state.period_left, in_code.length, 1'b1, '0, taken);
      a_count = count_steps(in_state.a_left, in_code.a_short, in_code.a_short != '0, period.restart,
                            taken);
      b_count = count_steps(in_state.b_left, in_code.b_short, in_code.b_short != '0, period.restart,
                            taken);
      out_state = in_state;
      for (int k = 0; k < STEPS_PER_STAGE; k++) begin
        out_chips[k] =
            output_chip(in_code.b_enable, out_state.a_state, out_state.b_state, a_select, b_select);
        if (taken[k]) begin
          out_state.a_state = a_count.restart[k] ? in_code.a_init :
              shift(out_state.a_state, in_code.a_taps);
          out_state.b_state = b_count.restart[k] ? in_code.b_init :
              shift(out_state.b_state, in_code.b_taps);
        end
      end
      out_state.period_left = period.left;
      out_state.a_left = a_count.left;
      out_state.b_left = b_count.left;
    end

    // Register the stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= in_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (in_valid) begin
        tag_q   <= in_tag;
        code_q  <= in_code;
        state_q <= out_state;
      end
    end

    // Pass the chip count on to the later stages
    if (s < STAGES - 1) begin : gen_advance
      logic [ADVANCE_W-1:0] advance_q;

      always_ff @(posedge clk_i) begin
        if (in_valid) begin
          advance_q <= in_advance;
        end
      end
    end

    if (s == 0) begin : gen_first_chips
      always_ff @(posedge clk_i) begin
        if (in_valid) begin
          chips_q <= out_chips;
        end
      end
    end else begin : gen_next_chips
      always_ff @(posedge clk_i) begin
        if (in_valid) begin
          chips_q <= {out_chips, gen_stage[s-1].chips_q};
        end
      end
    end
  end

  assign valid_o = gen_stage[STAGES-1].valid_q;
  assign tag_o   = gen_stage[STAGES-1].tag_q;
  assign code_o  = gen_stage[STAGES-1].code_q;
  assign state_o = gen_stage[STAGES-1].state_q;
  assign chips_o = gen_stage[STAGES-1].chips_q;

  // Check the stage split
  if (STAGES * STEPS_PER_STAGE != HALF_CHIPS) begin : gen_split_check
    $error("STEPS_PER_STAGE must divide the half window");
  end

  `AZ_ASSERT(advance_in_range, clk_i, rst_ni, valid_i |-> 32'(advance_i) <= HALF_CHIPS)

endmodule
