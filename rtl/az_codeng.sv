// Shared code engine

`include "az_assert.svh"

module az_codeng
  import az_pkg::*;
  import az_codeng_pkg::*;
#(
    parameter int unsigned STEPS_PER_STAGE = 4
) (
    input  logic                               core_clk_i,
    input  logic                               core_rst_ni,
    input  logic                               cmd_valid_i,
    input  codeng_cmd_t                        cmd_i,
    output logic                               cmd_ready_o,
    output logic                               cmd_done_o,
    input  logic                               refill_req_valid_i,
    input  refill_req_t                        refill_req_i,
    output logic                               refill_req_ready_o,
    output logic                               refill_rsp_valid_o,
    output refill_rsp_t                        refill_rsp_o,
    input  logic                               sec_req_valid_i,
    input  sec_req_t                           sec_req_i,
    output logic                               sec_req_ready_o,
    output logic                               sec_rsp_valid_o,
    output sec_rsp_t                           sec_rsp_o,
    input  logic                               sec_wr_valid_i,
    input  logic          [               1:0] sec_wr_slot_i,
    input  logic          [    SEC_WORD_W-1:0] sec_wr_word_i,
    input  logic          [SEC_WORD_CHIPS-1:0] sec_wr_data_i,
    input  logic                               acq_code_req_valid_i,
    input  acq_code_req_t                      acq_code_req_i,
    output logic                               acq_code_req_ready_o,
    output logic                               acq_code_rsp_valid_o,
    output logic          [    HALF_CHIPS-1:0] acq_code_rsp_o,
    output logic                               weil_req_valid_o,
    output weil_req_t                          weil_req_o,
    input  logic                               weil_req_ready_i,
    input  logic                               weil_rsp_valid_i,
    input  weil_rsp_t                          weil_rsp_i,
    output logic                               weil_rsp_ready_o
);

  // Issue slots that refills may take in a row while a command pass waits
  localparam int unsigned REFILL_RUN = 8;
  localparam int unsigned REFILL_RUN_W = $clog2(REFILL_RUN);
  localparam int unsigned CREDIT_W = $clog2(WEIL_CREDITS + 1);

  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_ISSUE,
    CMD_WAIT
  } cmd_state_e;

  // Slot phase
  logic                               running_q;
  logic                               issue_slot_q;

  // Generation table
  logic          [NUM_REQUESTERS-1:0] run_live_q;
  logic          [NUM_REQUESTERS-1:0] run_live_d;
  logic          [         GEN_W-1:0] run_gen_q         [NUM_REQUESTERS];
  logic          [         GEN_W-1:0] run_gen_d         [NUM_REQUESTERS];

  // Command sequencer
  cmd_state_e                         cmd_state_q;
  cmd_state_e                         cmd_state_d;
  // The BOC and secondary fields belong to az_corr, and the start chip is kept in slew_left_q
  /* verilator lint_off UNUSEDSIGNAL */
  codeng_cmd_t                        cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [        CHIP_W-1:0] slew_left_q;
  logic          [        CHIP_W-1:0] slew_left_d;
  logic                               first_pass_q;
  logic                               cmd_done_q;
  logic                               cmd_done_d;
  logic                               cmd_accept;
  logic                               pass_issue;
  logic          [     ADVANCE_W-1:0] pass_advance;
  code_context_t                      setup_context;

  // Acquisition code requests
  logic                               acq_accept;
  logic                               acq_pending_q;
  logic                               acq_open_q;
  logic                               acq_restart_q;
  code_cfg_t                          acq_cfg_q;
  logic                               acq_waiting;
  logic                               acq_issue;
  logic                               acq_done;
  code_context_t                      acq_context;
  logic          [      CREDIT_W-1:0] acq_weil_count_q;

  // Weil windows in az_weil
  logic          [      CREDIT_W-1:0] weil_inflight_q;
  logic                               credit_ok;
  logic                               weil_emit;
  logic                               weil_take;
  logic                               weil_current;

  // Issue
  logic                               command_waiting;
  logic                               other_waiting;
  logic                               other_turn;
  logic                               command_first_q;
  logic                               slot_free;
  logic          [  REFILL_RUN_W-1:0] refill_run_q;
  logic                               refill_accept;
  logic                               issue_valid;
  pass_tag_t                          issue_tag;
  logic          [     ADVANCE_W-1:0] issue_advance;

  // Context read
  logic                               read_valid_q;
  pass_tag_t                          read_tag_q;
  logic          [     ADVANCE_W-1:0] read_advance_q;
  code_context_t                      ram_rdata;
  code_context_t                      read_context;
  pass_tag_t                          read_tag;

  // Jump input
  logic                               jump_in_valid_q;
  pass_tag_t                          jump_in_tag_q;
  logic          [     ADVANCE_W-1:0] jump_in_advance_q;
  lfsr_code_t                         jump_in_code_q;
  lfsr_state_t                        jump_in_state_q;

  // Jump output
  logic                               jump_valid;
  // The restart flag is used up by the context read
  /* verilator lint_off UNUSEDSIGNAL */
  pass_tag_t                          jump_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  lfsr_code_t                         jump_code;
  lfsr_state_t                        jump_state;
  logic          [    HALF_CHIPS-1:0] jump_chips;
  logic                               jump_current;
  logic                               jump_lfsr;
  logic                               jump_write;

  // Write-back
  logic                               wb_write_q;
  logic          [     CHANNEL_W-1:0] wb_channel_q;
  code_context_t                      wb_context_q;
  logic                               pass_done_q;
  logic                               rsp_valid_q;
  refill_rsp_t                        rsp_q;
  logic                               acq_rsp_valid_q;
  logic          [    HALF_CHIPS-1:0] acq_rsp_q;

  // Context RAM port
  logic                               ram_enable;
  logic          [     CHANNEL_W-1:0] ram_addr;

  // Build a register mask of the given stage count
  function automatic logic [LFSR_W-1:0] stage_mask(logic [STAGES_W-1:0] stages);
    return LFSR_W'((1 << stages) - 1);
  endfunction

  // Build the context of a new run. LFSR runs start at chip 0 and slew, while Weil and memory
  // runs need only their chip count, so they start at the first chip at once. The BOC and
  // secondary fields belong to az_corr.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic code_context_t fresh_context(code_cfg_t cfg, logic [CHIP_W-1:0] first_chip);
    code_context_t run;
    logic [LFSR_W-1:0] a_mask;
    logic [LFSR_W-1:0] b_mask;
    logic lfsr;
    lfsr = cfg.code_type == CODE_LFSR;
    a_mask = lfsr ? stage_mask(cfg.a_stages) : '1;
    b_mask = lfsr ? stage_mask(cfg.b_stages) : '1;
    run.code_type = cfg.code_type;
    run.code.a_taps = cfg.a_taps & a_mask;
    run.code.b_taps = cfg.b_taps & b_mask;
    run.code.a_init = cfg.a_init & a_mask;
    run.code.b_init = cfg.b_init & b_mask;
    run.code.a_short = cfg.a_short;
    run.code.b_short = cfg.b_short;
    run.code.length = cfg.length;
    run.code.a_stages = cfg.a_stages;
    run.code.b_stages = cfg.b_stages;
    run.code.b_enable = cfg.b_enable;
    run.state.a_state = cfg.a_init & a_mask;
    run.state.b_state = cfg.b_init & b_mask;
    run.state.period_left = lfsr ? cfg.length : cfg.length - first_chip;
    run.state.a_left = cfg.a_short;
    run.state.b_left = cfg.b_short;
    return run;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Check a pass against the current run of its channel, none beyond the last requester
  function automatic logic run_current(logic [NUM_REQUESTERS-1:0] live,
                                       logic [GEN_W-1:0] gens[NUM_REQUESTERS],
                                       logic [CHANNEL_W-1:0] channel, logic [GEN_W-1:0] gen);
    logic current;
    current = 1'b0;
    for (int c = 0; c < NUM_REQUESTERS; c++) begin
      if (32'(channel) == c) begin
        current = live[c] && gens[c] == gen;
      end
    end
    return current;
  endfunction

  // Toggle the slot phase
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      running_q    <= 1'b0;
      issue_slot_q <= 1'b0;
    end else begin
      running_q    <= 1'b1;
      issue_slot_q <= !issue_slot_q;
    end
  end

  // Keep two credits back, one for a pass between issue and az_weil and one for this issue
  assign credit_ok = 32'(weil_inflight_q) + 2 <= WEIL_CREDITS;

  // Accept refills on issue slots ahead of commands and acquisition passes, but give a waiting
  // one every eighth slot
  assign command_waiting = cmd_state_q == CMD_ISSUE;
  assign acq_waiting = acq_pending_q && credit_ok && (!acq_restart_q || acq_weil_count_q == '0);
  assign other_waiting = command_waiting || acq_waiting;
  assign other_turn = other_waiting && refill_run_q == REFILL_RUN_W'(REFILL_RUN - 1);
  assign refill_req_ready_o = issue_slot_q && !other_turn && credit_ok;
  assign refill_accept = refill_req_valid_i && refill_req_ready_o;
  assign slot_free = issue_slot_q && !refill_accept;
  assign pass_issue = slot_free && command_waiting && (command_first_q || !acq_waiting);
  assign acq_issue = slot_free && acq_waiting && !pass_issue;

  // Count the refills that went ahead of a waiting pass, and alternate the waiting kinds
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      refill_run_q    <= '0;
      command_first_q <= 1'b1;
    end else begin
      if (pass_issue || acq_issue) begin
        refill_run_q <= '0;
      end else if (refill_accept && other_waiting) begin
        refill_run_q <= refill_run_q + REFILL_RUN_W'(1);
      end
      if (pass_issue) begin
        command_first_q <= 1'b0;
      end else if (acq_issue) begin
        command_first_q <= 1'b1;
      end
    end
  end

  // Build the command's and the acquisition's new runs
  assign setup_context = fresh_context(cmd_q.cfg, cmd_q.first_chip);
  assign acq_context = fresh_context(acq_cfg_q, '0);

  // Slew up to one half per pass
  assign pass_advance = (slew_left_q >= CHIP_W'(HALF_CHIPS)) ? ADVANCE_W'(HALF_CHIPS) :
      ADVANCE_W'(slew_left_q);

  assign cmd_accept = cmd_valid_i && cmd_ready_o;
  assign cmd_ready_o = running_q && cmd_state_q == CMD_IDLE;

  // Sequence setup passes and teardowns
  always_comb begin
    cmd_state_d = cmd_state_q;
    slew_left_d = slew_left_q;
    cmd_done_d  = 1'b0;
    case (cmd_state_q)
      CMD_IDLE: begin
        if (cmd_accept) begin
          cmd_state_d = CMD_ISSUE;
          slew_left_d = (cmd_i.op == CODENG_SETUP && cmd_i.cfg.code_type == CODE_LFSR)
              ? cmd_i.first_chip : '0;
        end
      end
      CMD_ISSUE: begin
        if (pass_issue) begin
          if (cmd_q.op == CODENG_TEARDOWN) begin
            cmd_state_d = CMD_IDLE;
            cmd_done_d  = 1'b1;
          end else begin
            cmd_state_d = CMD_WAIT;
            slew_left_d = slew_left_q - CHIP_W'(pass_advance);
          end
        end
      end
      CMD_WAIT: begin
        if (pass_done_q) begin
          if (slew_left_q == '0) begin
            cmd_state_d = CMD_IDLE;
            cmd_done_d  = 1'b1;
          end else begin
            cmd_state_d = CMD_ISSUE;
          end
        end
      end
      default: cmd_state_d = CMD_IDLE;
    endcase
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      cmd_state_q  <= CMD_IDLE;
      slew_left_q  <= '0;
      first_pass_q <= 1'b0;
      cmd_done_q   <= 1'b0;
    end else begin
      cmd_state_q <= cmd_state_d;
      slew_left_q <= slew_left_d;
      cmd_done_q  <= cmd_done_d;
      if (cmd_accept) begin
        first_pass_q <= 1'b1;
      end else if (pass_issue) begin
        first_pass_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (cmd_accept) begin
      cmd_q <= cmd_i;
    end
  end

  assign cmd_done_o = cmd_done_q;

  // Update the generation table when a command issues
  always_comb begin
    run_live_d = run_live_q;
    run_gen_d  = run_gen_q;
    if (pass_issue) begin
      if (cmd_q.op == CODENG_TEARDOWN) begin
        run_live_d[cmd_q.channel] = 1'b0;
      end else if (first_pass_q) begin
        run_live_d[cmd_q.channel] = 1'b1;
        run_gen_d[cmd_q.channel]  = cmd_q.gen;
      end
    end
    if (acq_issue && acq_restart_q) begin
      run_live_d[ACQ_CHANNEL] = 1'b1;
      run_gen_d[ACQ_CHANNEL]  = run_gen_q[ACQ_CHANNEL] + GEN_W'(1);
    end
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      run_live_q <= '0;
      for (int c = 0; c < NUM_REQUESTERS; c++) begin
        run_gen_q[c] <= '0;
      end
    end else begin
      run_live_q <= run_live_d;
      run_gen_q  <= run_gen_d;
    end
  end

  // Issue a refill, a command pass or an acquisition pass
  assign issue_valid = refill_accept || (pass_issue && cmd_q.op == CODENG_SETUP) || acq_issue;

  always_comb begin
    issue_tag.code_type = CODE_LFSR;
    issue_tag.restart = 1'b0;
    issue_tag.half = 1'b0;
    issue_advance = ADVANCE_W'(HALF_CHIPS);
    if (refill_accept) begin
      issue_tag.kind = PASS_REFILL;
      issue_tag.channel = refill_req_i.channel;
      issue_tag.gen = refill_req_i.gen;
      issue_tag.half = refill_req_i.half;
    end else if (acq_issue) begin
      issue_tag.kind = PASS_ACQ;
      issue_tag.restart = acq_restart_q;
      issue_tag.channel = CHANNEL_W'(ACQ_CHANNEL);
      issue_tag.gen = run_gen_d[ACQ_CHANNEL];
    end else begin
      issue_tag.kind = first_pass_q ? PASS_SETUP : PASS_SLEW;
      issue_tag.channel = cmd_q.channel;
      issue_tag.gen = cmd_q.gen;
      issue_advance = pass_advance;
    end
  end

  // Hold one acquisition request until its pass has written its context back
  assign acq_code_req_ready_o = running_q && !acq_open_q;
  assign acq_accept = acq_code_req_valid_i && acq_code_req_ready_o;
  assign acq_done = jump_valid && jump_tag.kind == PASS_ACQ;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      acq_pending_q <= 1'b0;
      acq_open_q    <= 1'b0;
      acq_restart_q <= 1'b0;
    end else begin
      if (acq_accept) begin
        acq_pending_q <= 1'b1;
        acq_open_q    <= 1'b1;
        acq_restart_q <= acq_code_req_i.restart;
      end else begin
        if (acq_issue) begin
          acq_pending_q <= 1'b0;
        end
        if (acq_done) begin
          acq_open_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (acq_accept && acq_code_req_i.restart) begin
      acq_cfg_q <= acq_code_req_i.cfg;
    end
  end

  // Share the context RAM port. A pass writes back 3 + 32 / STEPS_PER_STAGE cycles after its
  // issue slot (11 at four steps a stage), so every write falls between two issue slots and never
  // meets a read.
  assign ram_enable = issue_valid || wb_write_q;
  assign ram_addr   = wb_write_q ? wb_channel_q : issue_tag.channel;

  // Check the jump depth. An odd stage count would put write-backs on issue slots, where they meet
  // a read, and LFSR responses between them, where they meet Weil responses in one register.
  if ((HALF_CHIPS / STEPS_PER_STAGE) % 2 != 0) begin : gen_depth_check
    $error("az_codeng: 32 / STEPS_PER_STAGE must be even to keep write-backs off issue slots");
  end

  az_ram_1p #(
      .WIDTH($bits(code_context_t)),
      .DEPTH(NUM_REQUESTERS)
  ) u_context_ram (
      .clk_i  (core_clk_i),
      .en_i   (ram_enable),
      .we_i   (wb_write_q),
      .addr_i (ram_addr),
      .wdata_i(wb_context_q),
      .rdata_o(ram_rdata)
  );

  // Take the stored context or a new run's
  always_comb begin
    if (read_tag_q.kind == PASS_SETUP) begin
      read_context = setup_context;
    end else if (read_tag_q.kind == PASS_ACQ && read_tag_q.restart) begin
      read_context = acq_context;
    end else begin
      read_context = ram_rdata;
    end
    read_tag = read_tag_q;
    read_tag.code_type = read_context.code_type;
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue_valid;
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (issue_valid) begin
      read_tag_q     <= issue_tag;
      read_advance_q <= issue_advance;
    end
  end

  // Register the context as it leaves the RAM
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      jump_in_valid_q <= 1'b0;
    end else begin
      jump_in_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (read_valid_q) begin
      jump_in_tag_q     <= read_tag;
      jump_in_advance_q <= read_advance_q;
      jump_in_code_q    <= read_context.code;
      jump_in_state_q   <= read_context.state;
    end
  end

  // Step the generators
  az_codeng_lfsr_jump #(
      .STEPS_PER_STAGE(STEPS_PER_STAGE)
  ) u_jump (
      .clk_i    (core_clk_i),
      .rst_ni   (core_rst_ni),
      .valid_i  (jump_in_valid_q),
      .tag_i    (jump_in_tag_q),
      .code_i   (jump_in_code_q),
      .state_i  (jump_in_state_q),
      .advance_i(jump_in_advance_q),
      .valid_o  (jump_valid),
      .tag_o    (jump_tag),
      .code_o   (jump_code),
      .state_o  (jump_state),
      .chips_o  (jump_chips)
  );

  // Send Weil and memory windows to az_weil as the context enters the jump, with the chip that
  // the context stands at
  assign weil_emit = jump_in_valid_q && jump_in_tag_q.code_type != CODE_LFSR &&
      (jump_in_tag_q.kind == PASS_REFILL || jump_in_tag_q.kind == PASS_ACQ);

  always_comb begin
    weil_req_o.ticket.channel = jump_in_tag_q.channel;
    weil_req_o.ticket.gen = jump_in_tag_q.gen;
    weil_req_o.ticket.half = jump_in_tag_q.half;
    weil_req_o.ticket.acq = jump_in_tag_q.kind == PASS_ACQ;
    weil_req_o.code_type = jump_in_tag_q.code_type;
    weil_req_o.length = jump_in_code_q.length;
    weil_req_o.first_chip = jump_in_code_q.length - jump_in_state_q.period_left;
    weil_req_o.prime = jump_in_code_q.a_taps[PRIME_W-1:0];
    weil_req_o.shift = jump_in_code_q.a_init[PRIME_W-1:0];
    weil_req_o.insert_index = jump_in_code_q.b_taps[PRIME_W-1:0];
    weil_req_o.inserted = jump_in_code_q.b_init[6:0];
    weil_req_o.slot = jump_in_code_q.a_short[CODE_SLOT_W-1:0];
  end

  assign weil_req_valid_o = weil_emit;

  // Take Weil responses on the cycles between issue slots, when no LFSR response is formed
  assign weil_rsp_ready_o = running_q && !issue_slot_q;
  assign weil_take = weil_rsp_valid_i && weil_rsp_ready_o;
  assign weil_current = run_current(
      run_live_d, run_gen_d, weil_rsp_i.ticket.channel, weil_rsp_i.ticket.gen
  );

  // Count windows held by az_weil
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      weil_inflight_q  <= '0;
      acq_weil_count_q <= '0;
    end else begin
      weil_inflight_q <= weil_inflight_q + CREDIT_W'(weil_emit) - CREDIT_W'(weil_take);
      acq_weil_count_q <= acq_weil_count_q + CREDIT_W'(weil_emit && jump_in_tag_q.kind == PASS_ACQ)
          - CREDIT_W'(weil_take && weil_rsp_i.ticket.acq);
    end
  end

  // Answer with chips and write back only for the current run of the channel
  assign jump_current = run_current(run_live_d, run_gen_d, jump_tag.channel, jump_tag.gen);
  assign jump_lfsr = jump_tag.code_type == CODE_LFSR;
  assign jump_write = jump_valid && jump_current;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      wb_write_q      <= 1'b0;
      pass_done_q     <= 1'b0;
      rsp_valid_q     <= 1'b0;
      acq_rsp_valid_q <= 1'b0;
    end else begin
      wb_write_q <= jump_write;
      pass_done_q <= jump_valid && (jump_tag.kind == PASS_SETUP || jump_tag.kind == PASS_SLEW);
      rsp_valid_q <= (jump_valid && jump_tag.kind == PASS_REFILL && jump_lfsr) ||
          (weil_take && !weil_rsp_i.ticket.acq);
      acq_rsp_valid_q <= (acq_done && jump_lfsr) || (weil_take && weil_rsp_i.ticket.acq);
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (jump_valid) begin
      wb_channel_q           <= jump_tag.channel;
      wb_context_q.code_type <= jump_tag.code_type;
      wb_context_q.code      <= jump_code;
      wb_context_q.state     <= jump_state;
      rsp_q.channel          <= jump_tag.channel;
      rsp_q.gen              <= jump_tag.gen;
      rsp_q.half             <= jump_tag.half;
      rsp_q.chips            <= (jump_current && jump_lfsr) ? jump_chips : '0;
      acq_rsp_q              <= (jump_current && jump_lfsr) ? jump_chips : '0;
    end else if (weil_take) begin
      rsp_q.channel <= weil_rsp_i.ticket.channel;
      rsp_q.gen     <= weil_rsp_i.ticket.gen;
      rsp_q.half    <= weil_rsp_i.ticket.half;
      rsp_q.chips   <= weil_current ? weil_rsp_i.chips : '0;
      acq_rsp_q     <= weil_current ? weil_rsp_i.chips : '0;
    end
  end

  assign refill_rsp_valid_o = rsp_valid_q;
  assign refill_rsp_o = rsp_q;
  assign acq_code_rsp_valid_o = acq_rsp_valid_q;
  assign acq_code_rsp_o = acq_rsp_q;

  // Answer secondary-code fetches
  az_codeng_secondary u_secondary (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .req_valid_i(sec_req_valid_i),
      .req_i      (sec_req_i),
      .req_ready_o(sec_req_ready_o),
      .rsp_valid_o(sec_rsp_valid_o),
      .rsp_o      (sec_rsp_o),
      .wr_valid_i (sec_wr_valid_i),
      .wr_slot_i  (sec_wr_slot_i),
      .wr_word_i  (sec_wr_word_i),
      .wr_data_i  (sec_wr_data_i)
  );

`ifndef SYNTHESIS
  // Track refills between acceptance and response
  logic [NUM_REQUESTERS-1:0] outstanding_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      outstanding_q <= '0;
    end else begin
      if (rsp_valid_q) begin
        outstanding_q[rsp_q.channel] <= 1'b0;
      end
      if (refill_accept) begin
        outstanding_q[refill_req_i.channel] <= 1'b1;
      end
    end
  end

  `AZ_ASSERT(one_refill_per_channel, core_clk_i, core_rst_ni,
             refill_accept |-> !outstanding_q[refill_req_i.channel])

  // Track the command between acceptance and done
  logic command_open_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      command_open_q <= 1'b0;
    end else if (cmd_accept) begin
      command_open_q <= 1'b1;
    end else if (cmd_done_o) begin
      command_open_q <= 1'b0;
    end
  end

  `AZ_ASSERT(one_done_per_command, core_clk_i, core_rst_ni, cmd_done_o |-> command_open_q)
`endif

  `AZ_ASSERT(refill_request_held, core_clk_i, core_rst_ni,
             refill_req_valid_i && !refill_req_ready_o |=> refill_req_valid_i && $stable
             (refill_req_i))

  `AZ_ASSERT(command_held, core_clk_i, core_rst_ni,
             cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(cmd_i))

  `AZ_ASSERT(refill_channel_in_range, core_clk_i, core_rst_ni,
             refill_req_valid_i |-> 32'(refill_req_i.channel) < NUM_REQUESTERS)

  `AZ_ASSERT(command_channel_in_range, core_clk_i, core_rst_ni,
             cmd_valid_i |-> 32'(cmd_i.channel) < NUM_REQUESTERS)

  `AZ_ASSERT(known_code_type, core_clk_i, core_rst_ni,
             cmd_valid_i && cmd_i.op == CODENG_SETUP |-> cmd_i.cfg.code_type != 2'd3)

  `AZ_ASSERT(command_state_known, core_clk_i, core_rst_ni, !$isunknown({cmd_state_q, slew_left_q}))

`ifndef SYNTHESIS
  // Name the setup ranges
  logic setup_offered;
  logic setup_length_ok;
  logic setup_stages_ok;

  assign setup_offered = cmd_valid_i && cmd_i.op == CODENG_SETUP;
  assign setup_length_ok = cmd_i.cfg.length >= 2 && cmd_i.first_chip < cmd_i.cfg.length;

  // Check register B's stage count only with B enabled, as the dispatcher does. An m-sequence
  // leaves it 0, and the generator then never reads register B.
  assign setup_stages_ok = cmd_i.cfg.a_stages >= 2 && 32'(cmd_i.cfg.a_stages) <= LFSR_W &&
      (!cmd_i.cfg.b_enable || (cmd_i.cfg.b_stages >= 2 && 32'(cmd_i.cfg.b_stages) <= LFSR_W));

  `AZ_ASSERT(table_setup_in_range, core_clk_i, core_rst_ni,
             setup_offered && cmd_i.cfg.code_type != CODE_LFSR |-> setup_length_ok)

  `AZ_ASSERT(
      setup_in_range, core_clk_i, core_rst_ni,
      setup_offered && cmd_i.cfg.code_type == CODE_LFSR |-> setup_length_ok && setup_stages_ok)
`endif

  `AZ_ASSERT(read_on_issue_slot, core_clk_i, core_rst_ni, issue_valid |-> issue_slot_q)

  `AZ_ASSERT(write_between_issue_slots, core_clk_i, core_rst_ni, wb_write_q |-> !issue_slot_q)

  `AZ_ASSERT(
      command_pass_written, core_clk_i, core_rst_ni,
      jump_valid && (jump_tag.kind == PASS_SETUP || jump_tag.kind == PASS_SLEW) |-> jump_write)

  `AZ_ASSERT(weil_request_taken, core_clk_i, core_rst_ni, weil_req_valid_o |-> weil_req_ready_i)

  `AZ_ASSERT(weil_credits_kept, core_clk_i, core_rst_ni, 32'(weil_inflight_q) <= WEIL_CREDITS)

  `AZ_ASSERT(weil_response_known, core_clk_i, core_rst_ni,
             weil_rsp_valid_i |-> weil_inflight_q != '0)

  `AZ_ASSERT(one_response_source, core_clk_i, core_rst_ni, !(jump_valid && weil_take))

  `AZ_ASSERT(acquisition_request_held, core_clk_i, core_rst_ni,
             acq_code_req_valid_i && !acq_code_req_ready_o |=> acq_code_req_valid_i && $stable
             (acq_code_req_i))

  `AZ_ASSERT(weil_response_held, core_clk_i, core_rst_ni,
             weil_rsp_valid_i && !weil_rsp_ready_o |=> weil_rsp_valid_i && $stable(weil_rsp_i))

  `AZ_COVER(weil_refill_answered, core_clk_i, core_rst_ni, weil_take && !weil_rsp_i.ticket.acq)

  `AZ_COVER(acquisition_restart, core_clk_i, core_rst_ni, acq_issue && acq_restart_q)

  `AZ_COVER(credits_exhausted, core_clk_i, core_rst_ni, refill_req_valid_i && !credit_ok)

  `AZ_COVER(stale_refill, core_clk_i, core_rst_ni, rsp_valid_q && rsp_q.chips == '0)

  `AZ_COVER(refill_during_slew, core_clk_i, core_rst_ni, refill_accept && cmd_state_q != CMD_IDLE)

  `AZ_COVER(command_turn_taken, core_clk_i, core_rst_ni, pass_issue && refill_req_valid_i)

  `AZ_COVER(acquisition_turn_taken, core_clk_i, core_rst_ni, acq_issue && refill_req_valid_i)

endmodule
