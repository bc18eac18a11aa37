// Sum scaling divider

`include "az_assert.svh"

module az_bsync_divide
  import az_bsync_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  in_valid_i,
    input logic [    SLOT_W-1:0] in_slot_i,
    input logic [DIVIDEND_W-1:0] in_dividend_i,
    input logic [   TOTAL_W-1:0] in_divisor_i,
    input logic                  in_negative_i,

    output logic                     out_valid_o,
    output logic        [SLOT_W-1:0] out_slot_o,
    output logic signed [   Y_W-1:0] out_y_o
);

  localparam int unsigned STAGES = QUOTIENT_W;
  localparam int unsigned REMAINDER_W = TOTAL_W + 1;
  localparam int unsigned HIGH_W = DIVIDEND_W - QUOTIENT_W;
  localparam int unsigned LOW_W = 20;
  localparam int unsigned HIGH_PART_W = REMAINDER_W - LOW_W;

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic                   negative;
    logic                   zero;
    logic                   saturate;
    logic [REMAINDER_W-1:0] remainder;
    logic [QUOTIENT_W-1:0]  low;
    logic [QUOTIENT_W-1:0]  quotient;
    logic [TOTAL_W-1:0]     divisor;
  } stage_t;

  stage_t                       stage_q     [STAGES+1];
  logic        [      STAGES:0] valid_q;
  logic        [QUOTIENT_W-1:0] magnitude;
  logic        [       Y_W-1:0] limited;
  logic                         out_valid_q;
  logic        [    SLOT_W-1:0] out_slot_q;
  logic signed [       Y_W-1:0] out_y_q;

  // Check for a quotient beyond 17 bits and start the remainder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[0].slot <= in_slot_i;
    stage_q[0].negative <= in_negative_i;
    stage_q[0].zero <= (in_divisor_i == '0);
    stage_q[0].saturate <= (REMAINDER_W'(in_dividend_i[DIVIDEND_W-1:QUOTIENT_W])
                            >= REMAINDER_W'(in_divisor_i));
    stage_q[0].remainder <= REMAINDER_W'(in_dividend_i[DIVIDEND_W-1:QUOTIENT_W]);
    stage_q[0].low <= in_dividend_i[QUOTIENT_W-1:0];
    stage_q[0].quotient <= '0;
    stage_q[0].divisor <= in_divisor_i;
  end

  // Take one quotient bit per stage
  for (genvar s = 0; s < STAGES; s++) begin : gen_stage
    logic [REMAINDER_W-1:0] shifted;
    logic [LOW_W:0] low_difference;
    logic [HIGH_PART_W:0] high_no_borrow;
    logic [HIGH_PART_W:0] high_borrow;
    logic [HIGH_PART_W:0] high_difference;
    logic fits;

    // Subtract the halves side by side and let the low borrow select the high half
    assign shifted = {stage_q[s].remainder[REMAINDER_W-2:0], stage_q[s].low[QUOTIENT_W-1]};
    assign low_difference = {1'b0, shifted[LOW_W-1:0]} - {1'b0, stage_q[s].divisor[LOW_W-1:0]};
    assign high_no_borrow = {1'b0, shifted[REMAINDER_W-1:LOW_W]}
        + {1'b1, ~(HIGH_PART_W)'(stage_q[s].divisor[TOTAL_W-1:LOW_W])} + 1'b1;
    assign high_borrow = {1'b0, shifted[REMAINDER_W-1:LOW_W]}
        + {1'b1, ~(HIGH_PART_W)'(stage_q[s].divisor[TOTAL_W-1:LOW_W])};
    assign high_difference = low_difference[LOW_W] ? high_borrow : high_no_borrow;
    assign fits = !high_difference[HIGH_PART_W];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[s+1] <= 1'b0;
      end else begin
        valid_q[s+1] <= valid_q[s];
      end
    end

    always_ff @(posedge clk_i) begin
      stage_q[s+1].slot <= stage_q[s].slot;
      stage_q[s+1].negative <= stage_q[s].negative;
      stage_q[s+1].zero <= stage_q[s].zero;
      stage_q[s+1].saturate <= stage_q[s].saturate;
      stage_q[s+1].remainder <= fits ? {high_difference[HIGH_PART_W-1:0], low_difference[LOW_W-1:0]}
          : shifted;
      stage_q[s+1].low <= {stage_q[s].low[QUOTIENT_W-2:0], 1'b0};
      stage_q[s+1].quotient <= {stage_q[s].quotient[QUOTIENT_W-2:0], fits};
      stage_q[s+1].divisor <= stage_q[s].divisor;
    end
  end

  // Round half away from zero and saturate
  assign magnitude = (stage_q[STAGES].quotient + 1'b1) >> 1;
  assign limited = (stage_q[STAGES].saturate || magnitude > QUOTIENT_W'(Y_LIMIT))
      ? Y_LIMIT : magnitude[Y_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_q[STAGES];
    end
  end

  always_ff @(posedge clk_i) begin
    out_slot_q <= stage_q[STAGES].slot;
    if (stage_q[STAGES].zero) begin
      out_y_q <= '0;
    end else begin
      out_y_q <= stage_q[STAGES].negative ? -$signed(limited) : $signed(limited);
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_slot_o  = out_slot_q;
  assign out_y_o     = out_y_q;

  `AZ_ASSERT(
      remainder_below_divisor, clk_i, rst_ni,
      valid_q[STAGES] && !stage_q[STAGES].zero && !stage_q[STAGES].saturate |-> stage_q[STAGES].remainder < REMAINDER_W'(stage_q[STAGES].divisor))

  `AZ_ASSERT(known_valid, clk_i, rst_ni, !$isunknown(in_valid_i))

  // Keep the unused width check visible to lint
  if (HIGH_W > REMAINDER_W) begin : gen_width_check
    $error("az_bsync_divide: the remainder is narrower than the dividend's high part");
  end

endmodule
