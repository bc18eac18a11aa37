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

  // Advance both registers and the restart counters by one chip
  /* verilator lint_off UNUSEDSIGNAL */
  // The step needs every code field except the stage counts and the B enable
  function automatic lfsr_state_t step(lfsr_code_t code, lfsr_state_t state, logic a_short_enable,
                                       logic b_short_enable);
    lfsr_state_t next;
    logic period_hit;
    logic a_restart;
    logic b_restart;

    // Find the restarts after this chip
    period_hit = state.period_left == CHIP_W'(1);
    a_restart = period_hit || (a_short_enable && state.a_left == CHIP_W'(1));
    b_restart = period_hit || (b_short_enable && state.b_left == CHIP_W'(1));

    // Shift or reload the registers
    next.a_state = a_restart ? code.a_init : {state.a_state[LFSR_W-2:0], ^(state.a_state & code.a_taps)};
    next.b_state = b_restart ? code.b_init : {state.b_state[LFSR_W-2:0], ^(state.b_state & code.b_taps)};

    // Count down to the next restarts
    next.period_left = period_hit ? code.length : state.period_left - CHIP_W'(1);
    next.a_left = a_restart ? code.a_short : state.a_left - CHIP_W'(1);
    next.b_left = b_restart ? code.b_short : state.b_left - CHIP_W'(1);
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

    // Run this stage's steps
    always_comb begin
      logic [LFSR_W-1:0] a_select;
      logic [LFSR_W-1:0] b_select;
      logic a_short_enable;
      logic b_short_enable;
      a_select = output_select(in_code.a_stages);
      b_select = output_select(in_code.b_stages);
      a_short_enable = in_code.a_short != '0;
      b_short_enable = in_code.b_short != '0;
      out_state = in_state;
      for (int k = 0; k < STEPS_PER_STAGE; k++) begin
        out_chips[k] =
            output_chip(in_code.b_enable, out_state.a_state, out_state.b_state, a_select, b_select);
        if (32'(in_advance) > CHIPS_IN + k) begin
          out_state = step(in_code, out_state, a_short_enable, b_short_enable);
        end
      end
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
