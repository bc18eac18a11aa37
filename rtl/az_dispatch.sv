// Command dispatcher

`include "az_assert.svh"

module az_dispatch
  import az_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3,
    parameter bit HAS_WEIL = 1'b0,
    parameter bit HAS_LOOP = 1'b0,
    parameter bit HAS_ACQ = 1'b0,
    parameter bit HAS_BSYNC = 1'b0
) (
    input logic core_clk_i,
    input logic core_rst_ni,

    input  logic             cmd_valid_i,
    input  cmd_entry_t       cmd_i,
    output logic             cmd_ready_o,
    output logic             busy_o,
    output logic       [7:0] opcode_o,
    output logic             reject_o,

    input logic         [     COUNT_W-1:0] sample_count_i,
    input logic         [SLOT_PHASE_W-1:0] slot_phase_i,
    input chan_status_t [NUM_CHANNELS-1:0] chan_status_i,

    output logic        codeng_cmd_valid_o,
    output codeng_cmd_t codeng_cmd_o,
    input  logic        codeng_cmd_ready_i,
    input  logic        codeng_cmd_done_i,

    output logic        sec_wr_valid_o,
    output logic [ 1:0] sec_wr_slot_o,
    output logic [ 4:0] sec_wr_word_o,
    output logic [63:0] sec_wr_data_o,

    output logic                         chan_cmd_valid_o,
    output chan_cmd_t                    chan_cmd_o,
    output logic      [CMD_NUMBER_W-1:0] chan_cmd_number_o,
    input  logic                         chan_cmd_ready_i,

    output logic       epoch_cfg_valid_o,
    output epoch_cfg_t epoch_cfg_o,
    output logic       pps_cfg_valid_o,
    output pps_cfg_t   pps_cfg_o,

    output logic                  rd_cmd_valid_o,
    output logic [AXI_ADDR_W-1:0] rd_cmd_addr_o,
    output logic [          15:0] rd_cmd_words_o,
    input  logic                  rd_cmd_ready_i,
    input  logic                  rd_data_valid_i,
    output logic                  rd_data_ready_o,
    input  logic [AXI_DATA_W-1:0] rd_data_i,
    input  logic                  rd_data_last_i,
    input  logic                  rd_data_error_i,

    output logic     acq_job_valid_o,
    output acq_job_t acq_job_o,
    input  logic     acq_job_ready_i,
    input  logic     acq_queue_full_i,
    input  logic     acq_busy_i,

    output logic      weil_cmd_valid_o,
    output weil_cmd_t weil_cmd_o,
    input  logic      weil_cmd_ready_i,
    input  logic      weil_done_i,
    input  logic      weil_done_error_i,

    output logic        load_valid_o,
    output logic [63:0] load_data_o,
    output logic        load_last_o,
    output logic        load_error_o,
    input  logic        load_ready_i,

    output logic      loop_cmd_valid_o,
    output loop_cmd_t loop_cmd_o,
    input  logic      loop_cmd_ready_i,

    output logic       bsync_cmd_valid_o,
    output bsync_cmd_t bsync_cmd_o,
    input  logic       bsync_cmd_ready_i,
    input  logic       bsync_slots_full_i,
    input  logic       bsync_search_busy_i,

    output logic   ev_valid_o,
    output event_t ev_o,
    input  logic   ev_ready_i
);

  localparam int unsigned CODE_CHANNELS = NUM_CHANNELS + 1;
  localparam int unsigned CODE_ADDR_W = $clog2(CODE_CHANNELS);
  localparam int unsigned CODE_CFG_W = $bits(code_cfg_t);
  localparam int unsigned SEC_LENGTH_W = SEC_INDEX_W + 1;
  localparam int unsigned SEC_WORD_W = 5;
  localparam int unsigned SLOT_END_W = CODE_SLOT_W + 1;
  localparam int unsigned SLOT_CHIPS_LOG2 = 12;
  localparam int unsigned SLOT_ROUND = (1 << SLOT_CHIPS_LOG2) - 1;
  localparam int unsigned LOAD_CHIPS_W = 20;
  localparam int unsigned REMAINDER_W = ACQ_CPM_W + 1;
  localparam int unsigned STEP_W = $clog2(ACQ_CPM_W + 2);
  localparam int unsigned SETTLE_CYCLES = 4;

  typedef enum logic [4:0] {
    S_IDLE,
    S_LOOKUP,
    S_SCAN,
    S_CHECK,
    S_DECIDE,
    S_SETUP,
    S_SETUP_WAIT,
    S_LOOP,
    S_CORR,
    S_BSYNC,
    S_TEARDOWN,
    S_TEARDOWN_WAIT,
    S_READ_CMD,
    S_READ_DATA,
    S_WEIL_CMD,
    S_LOAD_DATA,
    S_WEIL_WAIT,
    S_ACQ,
    S_EVENT,
    S_SETTLE
  } state_e;

  state_e state_q;
  state_e state_d;
  cmd_entry_t entry_q;
  opcode_e opcode;
  logic [31:0] arg0;
  logic [31:0] arg1;
  logic [31:0] arg2;
  logic [31:0] arg3;
  logic [CHANNEL_W-1:0] channel;
  logic [CODE_ADDR_W-1:0] code_address;

  assign opcode = entry_q.opcode;
  assign arg0 = entry_q.args[0];
  assign arg1 = entry_q.args[1];
  assign arg2 = entry_q.args[2];
  assign arg3 = entry_q.args[3];
  assign channel = arg0[CHANNEL_W-1:0];

  // An acquisition job reads the code staged for pseudo-channel 104
  always_comb begin
    code_address = '0;
    if (opcode == OP_ACQ) begin
      code_address = CODE_ADDR_W'(ACQ_CHANNEL);
    end else if (32'(channel) < CODE_CHANNELS) begin
      code_address = channel;
    end
  end

  // Decisions and work registers
  reject_cause_e cause_d;
  reject_cause_e cause_q;
  code_cfg_t code_q;
  code_cfg_t code_ram_rdata;
  code_cfg_t staged_cfg;
  logic [CHIP_W:0] first_sum_q;
  logic [CHIP_W-1:0] first_chip;
  logic [GEN_W-1:0] next_gen;
  logic [TAG_W-1:0] next_tag;
  logic accepted;
  logic [SETTLE_CYCLES-1:0] settle_q;
  logic [SEC_LENGTH_W-1:0] sec_length_q[SEC_SLOTS];

  assign accepted = state_q == S_DECIDE && cause_q == REJ_NONE;

  // Code staging RAM
  logic code_ram_enable;
  logic code_ram_write;
  logic [CODE_CFG_W-1:0] code_ram_rdata_raw;

  assign code_ram_enable = (state_q == S_LOOKUP) || (accepted && opcode == OP_CHAN_CODE);
  assign code_ram_write  = state_q == S_DECIDE;

  az_ram_1p #(
      .WIDTH(CODE_CFG_W),
      .DEPTH(CODE_CHANNELS)
  ) u_code_ram (
      .clk_i  (core_clk_i),
      .en_i   (code_ram_enable),
      .we_i   (code_ram_write),
      .addr_i (code_address),
      .wdata_i(staged_cfg),
      .rdata_o(code_ram_rdata_raw)
  );

  assign code_ram_rdata = code_cfg_t'(code_ram_rdata_raw);

  // Work out the code RAM slots that a load or table build writes
  logic [LOAD_CHIPS_W-1:0] write_bits;
  logic [  SLOT_END_W-1:0] write_first_q;
  logic [  SLOT_END_W-1:0] write_end_q;

  assign write_bits = (opcode == OP_CODE_LOAD) ? arg3[LOAD_CHIPS_W-1:0]
      : LOAD_CHIPS_W'(arg1[PRIME_W-1:0]);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      write_first_q <= '0;
      write_end_q   <= '0;
    end else if (state_q == S_LOOKUP) begin
      write_first_q <= SLOT_END_W'(arg0[CODE_SLOT_W-1:0]);
      write_end_q <= SLOT_END_W'(arg0[CODE_SLOT_W-1:0])
          + SLOT_END_W'((21'(write_bits) + 21'(SLOT_ROUND)) >> SLOT_CHIPS_LOG2);
    end
  end

  // Keep the channel records
  logic [GEN_W-1:0] look_gen;
  logic [TAG_W-1:0] look_tag;
  logic look_active;
  logic look_staged;
  logic look_sec_enable;
  logic [1:0] look_sec_slot;
  logic sec_in_use;
  logic code_in_use;
  logic status_active;
  logic [GEN_W-1:0] status_gen;

  az_dispatch_records u_records (
      .core_clk_i     (core_clk_i),
      .core_rst_ni    (core_rst_ni),
      .chan_status_i  (chan_status_i),
      .acq_busy_i     (acq_busy_i),
      .channel_i      ((opcode == OP_ACQ) ? CHANNEL_W'(ACQ_CHANNEL) : channel),
      .lookup_i       (state_q == S_LOOKUP),
      .scan_i         (state_q == S_SCAN),
      .sec_slot_i     (arg0[1:0]),
      .write_first_i  (write_first_q),
      .write_end_i    (write_end_q),
      .gen_o          (look_gen),
      .tag_o          (look_tag),
      .active_o       (look_active),
      .staged_o       (look_staged),
      .sec_enable_o   (look_sec_enable),
      .sec_slot_o     (look_sec_slot),
      .sec_in_use_o   (sec_in_use),
      .code_in_use_o  (code_in_use),
      .status_active_o(status_active),
      .status_gen_o   (status_gen),
      .stage_i        (accepted && opcode == OP_CHAN_CODE),
      .stage_cfg_i    (staged_cfg),
      .start_i        (accepted && opcode == OP_CHAN_START),
      .start_gen_i    (next_gen),
      .start_cfg_i    (code_q),
      .update_i       (accepted && opcode == OP_CHAN_UPDATE),
      .update_tag_i   (next_tag),
      .search_apply_i (accepted && opcode == OP_SECONDARY_SEARCH && arg0[8])
  );

  // Use a code RAM word only while its channel holds a staged code. The word of any other channel
  // is unwritten or left from before a reset.
  code_cfg_t stored_code;

  assign stored_code = look_staged ? code_ram_rdata : '0;

  // Reduce chips per millisecond modulo the code length, one quotient bit per cycle
  logic [REMAINDER_W-1:0] remainder_q;
  logic [REMAINDER_W-1:0] remainder_shifted;
  logic dividend_bit;
  logic [STEP_W-1:0] step_q;
  logic [CHIP_W-1:0] divisor_q;
  logic dividing;

  assign dividing = state_q == S_SCAN && opcode == OP_ACQ && step_q != '0;
  assign dividend_bit = |(arg3[ACQ_CPM_W-1:0] & (ACQ_CPM_W'(1) << (step_q - 1'b1)));
  assign remainder_shifted = {remainder_q[REMAINDER_W-2:0], dividend_bit};

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      remainder_q <= '0;
      step_q <= '0;
      divisor_q <= '0;
    end else if (state_q == S_LOOKUP) begin
      remainder_q <= '0;
      step_q <= STEP_W'(ACQ_CPM_W + 1);
    end else if (dividing) begin
      step_q <= step_q - 1'b1;
      if (step_q == STEP_W'(ACQ_CPM_W + 1)) begin
        divisor_q <= stored_code.length;
      end else begin
        remainder_q <= (CHIP_W'(remainder_shifted) >= divisor_q)
            ? REMAINDER_W'(CHIP_W'(remainder_shifted) - divisor_q) : remainder_shifted;
      end
    end
  end

  // Register the sample count, since the time base checks compare all 64 bits of it
  localparam int unsigned SETTING_LAG = 3;

  logic [COUNT_W-1:0] sample_count_q;
  logic [COUNT_W-1:0] sample_count_next_q;
  logic [SLOT_PHASE_W-1:0] slot_phase_q;
  logic slot_due;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      sample_count_q      <= '0;
      sample_count_next_q <= COUNT_W'(1);
      slot_phase_q        <= '0;
    end else begin
      sample_count_q      <= sample_count_i;
      sample_count_next_q <= sample_count_i + 1'b1;
      slot_phase_q        <= slot_phase_i;
    end
  end

  // A setting reaches the time base SETTING_LAG cycles after the count that the check reads, so
  // a slot that starts in between still takes its sample under the old schedule. The sequencer
  // holds phase 0 while it is not running, and its first slot can then start on any cycle.
  assign slot_due = (slot_phase_q == '0)
      || (slot_phase_q > SLOT_PHASE_W'(SLOT_CYCLES - SETTING_LAG));

  // Check the command
  logic [SEC_LENGTH_W-1:0] start_sec_length;
  logic [SEC_LENGTH_W-1:0] update_sec_length;

  assign start_sec_length  = sec_length_q[code_ram_rdata.sec_slot];
  assign update_sec_length = sec_length_q[look_sec_slot];

  az_dispatch_check #(
      .NUM_BANDS(NUM_BANDS),
      .HAS_WEIL (HAS_WEIL),
      .HAS_LOOP (HAS_LOOP),
      .HAS_ACQ  (HAS_ACQ),
      .HAS_BSYNC(HAS_BSYNC)
  ) u_check (
      .entry_i            (entry_q),
      .staged_i           (look_staged),
      .active_i           (look_active),
      .sec_enable_i       (look_sec_enable),
      .update_sec_length_i(update_sec_length),
      .code_length_i      (code_ram_rdata.length),
      .code_sec_enable_i  (code_ram_rdata.sec_enable),
      .start_sec_length_i (start_sec_length),
      .sec_in_use_i       (sec_in_use),
      .code_in_use_i      (code_in_use),
      .remainder_zero_i   (remainder_q == '0),
      .acq_busy_i         (acq_busy_i),
      .acq_queue_full_i   (acq_queue_full_i),
      .bsync_slots_full_i (bsync_slots_full_i),
      .bsync_search_busy_i(bsync_search_busy_i),
      .sample_count_i     (sample_count_q),
      .sample_count_next_i(sample_count_next_q),
      .slot_due_i         (slot_due),
      .cause_o            (cause_d),
      .staged_cfg_o       (staged_cfg)
  );

  // Reduce the first window chip modulo the code length
  assign first_chip = (first_sum_q >= (CHIP_W + 1)'(code_q.length))
      ? CHIP_W'(first_sum_q - (CHIP_W + 1)'(code_q.length)) : CHIP_W'(first_sum_q);
  assign next_gen = look_gen + 1'b1;
  assign next_tag = look_tag + 1'b1;

  // Sequence the command
  logic done_seen_q;
  logic done_error_q;
  logic stop_loop;
  logic stop_bsync;
  logic update_loop;
  logic applied;

  assign stop_loop   = HAS_LOOP;
  assign stop_bsync  = HAS_BSYNC;
  assign update_loop = HAS_LOOP && (arg0[13] || arg0[8] || arg0[9]);

  // The correlator holds a stop until the context's next slot and a start until its staging is
  // free, so wait until its status shows the command before the next one checks the channel
  always_comb begin
    case (opcode)
      OP_CHAN_START: applied = status_gen == next_gen;
      OP_CHAN_STOP: applied = !status_active;
      default: applied = 1'b1;
    endcase
  end

  always_comb begin
    state_d = state_q;
    case (state_q)
      S_IDLE: begin
        if (cmd_valid_i) begin
          state_d = S_LOOKUP;
        end
      end
      S_LOOKUP: state_d = S_SCAN;
      S_SCAN: begin
        if (!dividing) begin
          state_d = S_CHECK;
        end
      end
      S_CHECK:  state_d = S_DECIDE;
      S_DECIDE: begin
        if (cause_q != REJ_NONE) begin
          state_d = S_EVENT;
        end else begin
          case (opcode)
            OP_CHAN_START: state_d = S_SETUP;
            OP_CHAN_STOP: state_d = S_CORR;
            OP_CHAN_UPDATE: state_d = update_loop ? S_LOOP : S_CORR;
            OP_CHAN_LOOP: state_d = S_LOOP;
            OP_SECONDARY_LOAD: state_d = S_READ_CMD;
            OP_CODE_LOAD, OP_LEGENDRE_BUILD: state_d = S_WEIL_CMD;
            OP_ACQ: state_d = S_ACQ;
            OP_BITSYNC, OP_SECONDARY_SEARCH: state_d = S_BSYNC;
            default: state_d = S_IDLE;
          endcase
        end
      end
      S_SETUP: begin
        if (codeng_cmd_ready_i) begin
          state_d = S_SETUP_WAIT;
        end
      end
      S_SETUP_WAIT: begin
        if (codeng_cmd_done_i) begin
          state_d = HAS_LOOP ? S_LOOP : S_CORR;
        end
      end
      S_LOOP: begin
        if (loop_cmd_ready_i) begin
          case (opcode)
            OP_CHAN_LOOP: state_d = S_IDLE;
            OP_CHAN_STOP: state_d = stop_bsync ? S_BSYNC : S_TEARDOWN;
            default: state_d = S_CORR;
          endcase
        end
      end
      S_CORR: begin
        if (chan_cmd_ready_i) begin
          if (opcode != OP_CHAN_STOP) begin
            state_d = S_SETTLE;
          end else if (stop_loop) begin
            state_d = S_LOOP;
          end else begin
            state_d = stop_bsync ? S_BSYNC : S_TEARDOWN;
          end
        end
      end
      S_BSYNC: begin
        if (bsync_cmd_ready_i) begin
          state_d = (opcode == OP_CHAN_STOP) ? S_TEARDOWN : S_IDLE;
        end
      end
      S_TEARDOWN: begin
        if (codeng_cmd_ready_i) begin
          state_d = S_TEARDOWN_WAIT;
        end
      end
      S_TEARDOWN_WAIT: begin
        if (codeng_cmd_done_i) begin
          state_d = S_SETTLE;
        end
      end
      S_WEIL_CMD: begin
        if (weil_cmd_ready_i) begin
          state_d = (opcode == OP_CODE_LOAD) ? S_READ_CMD : S_WEIL_WAIT;
        end
      end
      S_READ_CMD: begin
        if (rd_cmd_ready_i) begin
          state_d = (opcode == OP_CODE_LOAD) ? S_LOAD_DATA : S_READ_DATA;
        end
      end
      S_READ_DATA: begin
        if (rd_data_valid_i && rd_data_last_i) begin
          state_d = S_EVENT;
        end
      end
      S_LOAD_DATA: begin
        if (rd_data_valid_i && load_ready_i && rd_data_last_i) begin
          state_d = S_WEIL_WAIT;
        end
      end
      S_WEIL_WAIT: begin
        if (done_seen_q) begin
          state_d = S_EVENT;
        end
      end
      S_ACQ: begin
        if (acq_job_ready_i) begin
          state_d = S_IDLE;
        end
      end
      S_EVENT: begin
        if (ev_ready_i) begin
          state_d = S_IDLE;
        end
      end
      S_SETTLE: begin
        if (settle_q[SETTLE_CYCLES-1] && applied) begin
          state_d = S_IDLE;
        end
      end
      default:  state_d = S_IDLE;
    endcase
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      state_q  <= S_IDLE;
      settle_q <= '0;
    end else begin
      state_q  <= state_d;
      settle_q <= (state_q == S_SETTLE) ? {settle_q[SETTLE_CYCLES-2:0], 1'b1} : '0;
    end
  end

  assign cmd_ready_o = state_q == S_IDLE;
  assign busy_o = state_q != S_IDLE;
  assign opcode_o = busy_o ? 8'(opcode) : 8'h00;

  // Catch the code RAM's completion from the command on, since it can come before the last word
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      done_seen_q  <= 1'b0;
      done_error_q <= 1'b0;
    end else if (state_q == S_DECIDE) begin
      done_seen_q  <= 1'b0;
      done_error_q <= 1'b0;
    end else if (weil_done_i) begin
      done_seen_q  <= 1'b1;
      done_error_q <= weil_done_error_i;
    end
  end

  // Take the entry and the check results
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      entry_q <= '0;
      cause_q <= REJ_NONE;
      code_q <= '0;
      first_sum_q <= '0;
    end else begin
      if (cmd_valid_i && cmd_ready_o) begin
        entry_q <= cmd_i;
      end
      if (state_q == S_CHECK) begin
        cause_q <= cause_d;

        // Give a stop's teardown no code fields
        if (opcode == OP_CHAN_STOP) begin
          code_q <= '0;
          first_sum_q <= '0;
        end else begin
          code_q <= stored_code;
          first_sum_q <= (CHIP_W + 1)'(entry_q.args[4][CHIP_W-1:0])
              + (CHIP_W + 1)'(stored_code.length) - (CHIP_W + 1)'(2);
        end
      end
    end
  end

  // Record secondary lengths
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      for (int unsigned s = 0; s < SEC_SLOTS; s++) begin
        sec_length_q[s] <= '0;
      end
    end else if (state_q == S_READ_DATA && rd_data_valid_i && rd_data_last_i) begin
      sec_length_q[arg0[1:0]] <= rd_data_error_i ? '0 : SEC_LENGTH_W'(arg3[SEC_INDEX_W-1:0]) + 1'b1;
    end
  end

  // Form the unit commands
  az_dispatch_units u_units (
      .core_clk_i         (core_clk_i),
      .core_rst_ni        (core_rst_ni),
      .form_i             (state_q == S_DECIDE),
      .accepted_i         (accepted),
      .entry_i            (entry_q),
      .sample_count_i     (sample_count_q),
      .code_i             (code_q),
      .first_chip_i       (first_chip),
      .gen_i              (look_gen),
      .next_gen_i         (next_gen),
      .next_tag_i         (next_tag),
      .sec_enable_i       (look_sec_enable),
      .sec_slot_i         (look_sec_slot),
      .start_sec_length_i (sec_length_q[code_q.sec_slot]),
      .update_sec_length_i(update_sec_length),
      .codeng_cmd_o       (codeng_cmd_o),
      .chan_cmd_o         (chan_cmd_o),
      .loop_cmd_o         (loop_cmd_o),
      .bsync_cmd_o        (bsync_cmd_o),
      .acq_job_o          (acq_job_o),
      .weil_cmd_o         (weil_cmd_o),
      .epoch_cfg_valid_o  (epoch_cfg_valid_o),
      .epoch_cfg_o        (epoch_cfg_o),
      .pps_cfg_valid_o    (pps_cfg_valid_o),
      .pps_cfg_o          (pps_cfg_o)
  );

  assign codeng_cmd_valid_o = state_q == S_SETUP || state_q == S_TEARDOWN;
  assign chan_cmd_valid_o = state_q == S_CORR;
  assign chan_cmd_number_o = entry_q.number;
  assign loop_cmd_valid_o = state_q == S_LOOP;
  assign bsync_cmd_valid_o = state_q == S_BSYNC;
  assign acq_job_valid_o = state_q == S_ACQ;
  assign weil_cmd_valid_o = state_q == S_WEIL_CMD;

  // Issue the memory read of a secondary code or a code load
  logic [LOAD_CHIPS_W-1:0] load_chips;

  assign load_chips = arg3[LOAD_CHIPS_W-1:0];
  assign rd_cmd_valid_o = state_q == S_READ_CMD;
  assign rd_cmd_addr_o = {arg2, arg1};
  assign rd_cmd_words_o = (opcode == OP_CODE_LOAD) ? 16'((21'(load_chips) + 21'd63) >> 6)
      : 16'(arg3[SEC_INDEX_W-1:6]) + 1'b1;

  // Route code load words to the code RAM as they come
  assign load_valid_o = state_q == S_LOAD_DATA && rd_data_valid_i;
  assign load_data_o = rd_data_i;
  assign load_last_o = rd_data_last_i;
  assign load_error_o = rd_data_error_i;
  assign rd_data_ready_o = (state_q == S_LOAD_DATA) ? load_ready_i : 1'b1;

  // Write secondary code words
  logic [SEC_WORD_W:0] load_word_q;
  logic sec_wr_valid_q;
  logic [SEC_WORD_W-1:0] sec_wr_word_q;
  logic [AXI_DATA_W-1:0] sec_wr_data_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      load_word_q <= '0;
      sec_wr_valid_q <= 1'b0;
      sec_wr_word_q <= '0;
      sec_wr_data_q <= '0;
    end else begin
      sec_wr_valid_q <= state_q == S_READ_DATA && rd_data_valid_i;
      if (state_q == S_READ_CMD) begin
        load_word_q <= '0;
      end else if (state_q == S_READ_DATA && rd_data_valid_i) begin
        load_word_q   <= load_word_q + 1'b1;
        sec_wr_word_q <= SEC_WORD_W'(load_word_q);
        sec_wr_data_q <= rd_data_i;
      end
    end
  end

  assign sec_wr_valid_o = sec_wr_valid_q;
  assign sec_wr_slot_o  = arg0[1:0];
  assign sec_wr_word_o  = sec_wr_word_q;
  assign sec_wr_data_o  = sec_wr_data_q;

  // Raise the command's event
  logic   secondary_end;
  logic   weil_end;
  logic   load_error;
  logic   raise_reject;
  logic   raise_event;
  logic   ev_valid_q;
  event_t ev_q;
  event_t event_d;

  assign secondary_end = state_q == S_READ_DATA && rd_data_valid_i && rd_data_last_i;
  assign weil_end = state_q == S_WEIL_WAIT && done_seen_q;
  assign load_error = (secondary_end && rd_data_error_i) || (weil_end && done_error_q);
  assign raise_reject = (state_q == S_DECIDE && cause_q != REJ_NONE) || load_error;
  assign raise_event = raise_reject || secondary_end || weil_end;

  always_comb begin
    event_d = '0;
    event_d.words23 = sample_count_i;
    if (raise_reject) begin
      event_d.event_type = EV_CMD_REJECTED;
      event_d.word1 = {entry_q.number, load_error ? REJ_LOAD_ERROR : cause_q, opcode};
      if (opcode inside {OP_CHAN_CODE, OP_CHAN_START, OP_CHAN_STOP, OP_CHAN_UPDATE,
                         OP_CHAN_LOOP, OP_BITSYNC, OP_SECONDARY_SEARCH}) begin
        event_d.channel = channel;
      end
    end else begin
      event_d.event_type = EV_CMD_DONE;
      event_d.word1 = {entry_q.number, 8'h00, opcode};
    end
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      ev_valid_q <= 1'b0;
      ev_q <= '0;
    end else begin
      if (raise_event) begin
        ev_valid_q <= 1'b1;
        ev_q <= event_d;
      end else if (ev_ready_i) begin
        ev_valid_q <= 1'b0;
      end
    end
  end

  assign ev_valid_o = ev_valid_q;
  assign ev_o = ev_q;
  assign reject_o = raise_reject;

  // The other argument bits reach the units through their commands
  logic unused_args;
  assign unused_args = ^{arg0[31:14], arg0[12:7], arg3[31:LOAD_CHIPS_W]};

  // Check the handshakes
  `AZ_ASSERT(codeng_cmd_held, core_clk_i, core_rst_ni,
             codeng_cmd_valid_o && !codeng_cmd_ready_i |=> codeng_cmd_valid_o && $stable
             (codeng_cmd_o))

  `AZ_ASSERT(codeng_cmd_known, core_clk_i, core_rst_ni, codeng_cmd_valid_o |-> !$isunknown
                                                        (codeng_cmd_o))

  `AZ_ASSERT(chan_cmd_held, core_clk_i, core_rst_ni,
             chan_cmd_valid_o && !chan_cmd_ready_i |=> chan_cmd_valid_o && $stable(chan_cmd_o))

  `AZ_ASSERT(loop_cmd_held, core_clk_i, core_rst_ni,
             loop_cmd_valid_o && !loop_cmd_ready_i |=> loop_cmd_valid_o && $stable(loop_cmd_o))

  `AZ_ASSERT(bsync_cmd_held, core_clk_i, core_rst_ni,
             bsync_cmd_valid_o && !bsync_cmd_ready_i |=> bsync_cmd_valid_o && $stable(bsync_cmd_o))

  `AZ_ASSERT(acq_job_held, core_clk_i, core_rst_ni,
             acq_job_valid_o && !acq_job_ready_i |=> acq_job_valid_o && $stable(acq_job_o))

  `AZ_ASSERT(weil_cmd_held, core_clk_i, core_rst_ni,
             weil_cmd_valid_o && !weil_cmd_ready_i |=> weil_cmd_valid_o && $stable(weil_cmd_o))

  `AZ_ASSERT(rd_cmd_held, core_clk_i, core_rst_ni,
             rd_cmd_valid_o && !rd_cmd_ready_i |=> rd_cmd_valid_o && $stable(rd_cmd_addr_o)
             && $stable(rd_cmd_words_o))

  `AZ_ASSERT(load_held, core_clk_i, core_rst_ni,
             load_valid_o && !load_ready_i |=> load_valid_o && $stable
             ({load_data_o, load_last_o, load_error_o}))

  `AZ_ASSERT(event_held, core_clk_i, core_rst_ni,
             ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(ev_o))

  `AZ_ASSERT(done_only_when_waiting, core_clk_i, core_rst_ni,
             codeng_cmd_done_i |-> state_q inside {S_SETUP_WAIT, S_TEARDOWN_WAIT})

  `AZ_ASSERT(weil_done_only_when_writing, core_clk_i, core_rst_ni,
             weil_done_i |-> state_q inside {S_READ_CMD, S_LOAD_DATA, S_WEIL_WAIT})

  `AZ_ASSERT(read_data_only_when_loading, core_clk_i, core_rst_ni,
             rd_data_valid_i |-> state_q inside {S_READ_DATA, S_LOAD_DATA})

  `AZ_ASSERT(secondary_words_in_slot, core_clk_i, core_rst_ni,
             state_q == S_READ_DATA && rd_data_valid_i |-> 32'(load_word_q) < 32'(rd_cmd_words_o))

  `AZ_ASSERT(one_event_at_a_time, core_clk_i, core_rst_ni, raise_event |-> !ev_valid_q)

  `AZ_ASSERT(load_words_until_last, core_clk_i, core_rst_ni,
             state_q == S_WEIL_WAIT |-> !rd_data_valid_i)

  // Check that a band the build lacks never reaches a unit
  `AZ_ASSERT(start_band_in_build, core_clk_i, core_rst_ni,
             chan_cmd_valid_o && chan_cmd_o.op == CHAN_OP_START |-> 32'(chan_cmd_o.band) < NUM_BANDS)

  `AZ_ASSERT(acq_band_in_build, core_clk_i, core_rst_ni,
             acq_job_valid_o |-> 32'(acq_job_o.band) < NUM_BANDS)

  `AZ_COVER(reject_waits, core_clk_i, core_rst_ni, ev_valid_o && !ev_ready_i)

  `AZ_COVER(stop_waits_for_slot, core_clk_i, core_rst_ni,
            state_q == S_SETTLE && settle_q[SETTLE_CYCLES-1] && opcode == OP_CHAN_STOP && !applied)

  `AZ_COVER(start_waits_for_context, core_clk_i, core_rst_ni,
            state_q == S_SETTLE && settle_q[SETTLE_CYCLES-1] && opcode == OP_CHAN_START && !applied)

  `AZ_COVER(start_issued, core_clk_i, core_rst_ni,
            chan_cmd_valid_o && chan_cmd_ready_i && chan_cmd_o.op == CHAN_OP_START)

  `AZ_COVER(start_on_band_two, core_clk_i, core_rst_ni,
            chan_cmd_valid_o && chan_cmd_ready_i && chan_cmd_o.op == CHAN_OP_START
            && chan_cmd_o.band == BAND_W'(2))

  `AZ_COVER(acq_on_band_two, core_clk_i, core_rst_ni,
            acq_job_valid_o && acq_job_ready_i && acq_job_o.band == BAND_W'(2))

  `AZ_COVER(load_backpressure, core_clk_i, core_rst_ni, load_valid_o && !load_ready_i)

  `AZ_COVER(done_before_last_word, core_clk_i, core_rst_ni, weil_done_i && state_q == S_LOAD_DATA)

endmodule
