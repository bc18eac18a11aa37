// Loop engine job issue

`include "az_assert.svh"

module az_loop_issue
  import az_pkg::*;
  import az_loop_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic running_i,

    input logic                     cmd_valid_i,
    input logic     [CHANNEL_W-1:0] cmd_channel_i,
    input logic     [    GEN_W-1:0] cmd_gen_i,
    input loop_op_e                 cmd_op_i,

    input logic                 queue_valid_i,
    input logic [CHANNEL_W-1:0] queue_channel_i,
    input logic [    GEN_W-1:0] queue_gen_i,

    input logic rate_pop_i,
    input logic credit_return_i,

    output logic        [    SLOT-1:0] phase_o,
    output logic                       cmd_take_o,
    output logic                       queue_take_o,
    output logic                       issue_o,
    output loop_token_t                token_o,
    output logic        [CREDIT_W-1:0] credits_o
);

  localparam int unsigned LAST_RATES_DISTANCE = AT_RATE - AT_FILTER_READ;
  localparam int unsigned HAZARD_CYCLES = (AT_CONTROL_WRITE > LAST_RATES_DISTANCE) ?
      AT_CONTROL_WRITE : LAST_RATES_DISTANCE;
  localparam int unsigned HAZARD_SLOTS = (HAZARD_CYCLES + SLOT) / SLOT - 1;

  logic        [        SLOT-1:0] phase_q;
  logic                           slot_start;
  logic        [HAZARD_SLOTS-1:0] recent_valid_q;
  logic        [   CHANNEL_W-1:0] recent_channel_q[HAZARD_SLOTS];
  logic                           cmd_blocked;
  logic                           dump_blocked;
  logic                           cmd_take;
  logic                           queue_take;
  logic                           issue;
  loop_token_t                    token;
  logic        [    CREDIT_W-1:0] credits_q;

  // Count slot phases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= SLOT'(1);
    end else begin
      phase_q <= {phase_q[SLOT-2:0], phase_q[SLOT-1]};
    end
  end

  assign slot_start = phase_q[0];

  // Hold a job whose channel is still in flight
  always_comb begin
    cmd_blocked  = 1'b0;
    dump_blocked = 1'b0;
    for (int unsigned s = 0; s < HAZARD_SLOTS; s++) begin
      if (recent_valid_q[s] && recent_channel_q[s] == cmd_channel_i) begin
        cmd_blocked = 1'b1;
      end
      if (recent_valid_q[s] && recent_channel_q[s] == queue_channel_i) begin
        dump_blocked = 1'b1;
      end
    end
  end

  // Take operations ahead of queued dumps
  assign cmd_take = slot_start && running_i && cmd_valid_i && !cmd_blocked;
  assign queue_take = slot_start && !cmd_take && queue_valid_i && !dump_blocked && credits_q != '0;
  assign issue = cmd_take || queue_take;

  always_comb begin
    token = '0;
    if (cmd_take) begin
      token.channel = cmd_channel_i;
      token.gen = cmd_gen_i;
      case (cmd_op_i)
        LOOP_OP_START: token.kind = JOB_START;
        LOOP_OP_STOP: token.kind = JOB_STOP;
        LOOP_OP_STAGE: token.kind = JOB_STAGE;
        default: token.kind = JOB_BIND;
      endcase
    end else if (queue_take) begin
      token.channel = queue_channel_i;
      token.gen = queue_gen_i;
      token.kind = JOB_DUMP;
    end
  end

  // Remember the channels of the last slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
    end else if (slot_start) begin
      recent_valid_q <= {recent_valid_q[HAZARD_SLOTS-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_start) begin
      recent_channel_q[0] <= token.channel;
      for (int unsigned s = 1; s < HAZARD_SLOTS; s++) begin
        recent_channel_q[s] <= recent_channel_q[s-1];
      end
    end
  end

  // Reserve a rate FIFO entry for every dump in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CREDIT_W'(RATE_DEPTH);
    end else begin
      credits_q <= credits_q - CREDIT_W'(queue_take) + CREDIT_W'(rate_pop_i) +
          CREDIT_W'(credit_return_i);
    end
  end

  assign phase_o      = phase_q;
  assign cmd_take_o   = cmd_take;
  assign queue_take_o = queue_take;
  assign issue_o      = issue;
  assign token_o      = token;
  assign credits_o    = credits_q;

  `AZ_ASSERT(one_job_per_channel, clk_i, rst_ni, issue |-> !(cmd_take ? cmd_blocked : dump_blocked))

  `AZ_ASSERT(one_hot_phase, clk_i, rst_ni, $onehot(phase_q))

  `AZ_ASSERT(credits_in_range, clk_i, rst_ni, 32'(credits_q) <= RATE_DEPTH)

  `AZ_ASSERT(issue_on_slot_start, clk_i, rst_ni, issue |-> slot_start)

  `AZ_COVER(hazard_wait, clk_i, rst_ni, slot_start && queue_valid_i && dump_blocked)

  `AZ_COVER(no_credit, clk_i, rst_ni, slot_start && queue_valid_i && credits_q == '0)

endmodule
