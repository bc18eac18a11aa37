// Command argument checks

`include "az_assert.svh"

module az_dispatch_check
  import az_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3,
    parameter bit HAS_WEIL = 1'b0,
    parameter bit HAS_LOOP = 1'b0,
    parameter bit HAS_ACQ = 1'b0,
    parameter bit HAS_BSYNC = 1'b0,
    localparam int unsigned SEC_LENGTH_W = SEC_INDEX_W + 1
) (
    input  cmd_entry_t                       entry_i,
    input  logic                             staged_i,
    input  logic                             active_i,
    input  logic                             sec_enable_i,
    input  logic          [SEC_LENGTH_W-1:0] update_sec_length_i,
    input  logic          [      CHIP_W-1:0] code_length_i,
    input  logic                             code_sec_enable_i,
    input  logic          [SEC_LENGTH_W-1:0] start_sec_length_i,
    input  logic                             sec_in_use_i,
    input  logic                             code_in_use_i,
    input  logic                             remainder_zero_i,
    input  logic                             acq_busy_i,
    input  logic                             acq_queue_full_i,
    input  logic                             bsync_slots_full_i,
    input  logic                             bsync_search_busy_i,
    input  logic          [     COUNT_W-1:0] sample_count_i,
    input  logic          [     COUNT_W-1:0] sample_count_next_i,
    input  logic                             slot_due_i,
    output reject_cause_e                    cause_o,
    output code_cfg_t                        staged_cfg_o
);

  localparam int unsigned CODE_CHANNELS = NUM_CHANNELS + 1;
  localparam int unsigned CODE_RAM_SLOTS = 128;
  localparam int unsigned SLOT_CHIPS_LOG2 = 12;
  localparam int unsigned SLOT_ROUND = (1 << SLOT_CHIPS_LOG2) - 1;
  localparam int unsigned MIN_STAGES = 2;
  localparam int unsigned MAX_STAGES = 17;
  localparam int unsigned MIN_LENGTH = 2;
  localparam int unsigned MIN_PRIME = 7;
  localparam int unsigned WEIL_INSERT = 7;
  localparam int unsigned MAX_SLOT_PHASE = SLOT_CYCLES - 1;
  localparam int unsigned PPS_STOP_BIT = 8;
  localparam int unsigned MAX_LOAD_CHIPS = CODE_RAM_SLOTS << SLOT_CHIPS_LOG2;
  localparam int unsigned MAX_ACQ_PRODUCT = ACQ_MAX_MS;
  localparam int unsigned MAX_BITSYNC_PERIODS = 20;
  localparam int unsigned BITSYNC_LONG_SUM = 3;
  localparam int unsigned MIN_BITSYNC_PERIODS = 2;
  localparam int unsigned MAX_BITSYNC_MIN_SUMS = 480;

  logic [31:0] arg0;
  logic [31:0] arg1;
  logic [31:0] arg2;
  logic [31:0] arg3;
  logic [31:0] arg4;
  logic [31:0] arg5;
  logic [6:0] channel;
  logic channel_in_range;
  logic code_channel_in_range;
  logic [1:0] code_type;

  assign arg0 = entry_i.args[0];
  assign arg1 = entry_i.args[1];
  assign arg2 = entry_i.args[2];
  assign arg3 = entry_i.args[3];
  assign arg4 = entry_i.args[4];
  assign arg5 = entry_i.args[5];
  assign channel = arg0[6:0];
  assign channel_in_range = 32'(channel) < NUM_CHANNELS;
  assign code_channel_in_range = 32'(channel) < CODE_CHANNELS;
  assign code_type = arg0[9:8];

  // Build the staged definition from the arguments
  always_comb begin
    staged_cfg_o = '0;
    staged_cfg_o.code_type = code_type_e'(code_type);
    staged_cfg_o.boc = arg0[13:12];
    staged_cfg_o.sec_enable = arg0[16];
    staged_cfg_o.sec_slot = arg0[19:18];
    staged_cfg_o.a_stages = arg0[24:20];
    staged_cfg_o.b_stages = arg0[29:25];
    staged_cfg_o.b_enable = arg0[30];
    staged_cfg_o.length = arg1[CHIP_W-1:0];
    case (code_type)
      CODE_LFSR: begin
        staged_cfg_o.a_taps  = arg2[LFSR_W-1:0];
        staged_cfg_o.a_init  = arg3[LFSR_W-1:0];
        staged_cfg_o.b_taps  = arg4[LFSR_W-1:0];
        staged_cfg_o.b_init  = arg5[LFSR_W-1:0];
        staged_cfg_o.a_short = entry_i.args[6][CHIP_W-1:0];
        staged_cfg_o.b_short = entry_i.args[7][CHIP_W-1:0];
      end
      CODE_WEIL: begin
        staged_cfg_o.a_taps  = LFSR_W'(arg2[PRIME_W-1:0]);
        staged_cfg_o.a_init  = LFSR_W'(arg3[PRIME_W-1:0]);
        staged_cfg_o.b_taps  = LFSR_W'(arg4[PRIME_W-1:0]);
        staged_cfg_o.b_init  = LFSR_W'(arg4[22:16]);
        staged_cfg_o.a_short = CHIP_W'(arg5[CODE_SLOT_W-1:0]);
      end
      default: begin
        staged_cfg_o.a_short = CHIP_W'(arg2[CODE_SLOT_W-1:0]);
      end
    endcase
  end

  // Check a code definition
  logic [PRIME_W-1:0] prime;
  logic [PRIME_W-1:0] weil_shift;
  logic [PRIME_W-1:0] weil_insert_index;
  logic [31:0] weil_slot_end;
  logic [31:0] memory_slot_end;
  logic code_ok;

  assign prime = arg2[PRIME_W-1:0];
  assign weil_shift = arg3[PRIME_W-1:0];
  assign weil_insert_index = arg4[PRIME_W-1:0];
  assign weil_slot_end = 32'(arg5[CODE_SLOT_W-1:0]) + ((32'(prime) + SLOT_ROUND) >> SLOT_CHIPS_LOG2);
  assign memory_slot_end = 32'(arg2[CODE_SLOT_W-1:0])
      + ((32'(staged_cfg_o.length) + SLOT_ROUND) >> SLOT_CHIPS_LOG2);

  always_comb begin
    code_ok = 32'(staged_cfg_o.length) >= MIN_LENGTH;
    case (code_type)
      CODE_LFSR: begin
        code_ok = code_ok && 32'(staged_cfg_o.a_stages) >= MIN_STAGES
            && 32'(staged_cfg_o.a_stages) <= MAX_STAGES;
        if (staged_cfg_o.b_enable) begin
          code_ok = code_ok && 32'(staged_cfg_o.b_stages) >= MIN_STAGES
              && 32'(staged_cfg_o.b_stages) <= MAX_STAGES;
        end
      end
      CODE_WEIL: begin
        code_ok = 32'(prime) >= MIN_PRIME
            && 32'(staged_cfg_o.length) == 32'(prime) + WEIL_INSERT
            && weil_shift != '0 && weil_shift < prime && weil_insert_index < prime
            && weil_slot_end <= CODE_RAM_SLOTS;
      end
      CODE_MEMORY: begin
        code_ok = code_ok && memory_slot_end <= CODE_RAM_SLOTS;
      end
      default: code_ok = 1'b0;
    endcase
  end

  // Decode the code RAM writes
  logic [19:0] load_chips;
  logic [PRIME_W-1:0] build_prime;
  logic [31:0] load_slot_end;
  logic [31:0] build_slot_end;

  assign load_chips = arg3[19:0];
  assign build_prime = arg1[PRIME_W-1:0];
  assign load_slot_end = 32'(arg0[CODE_SLOT_W-1:0]) + ((32'(load_chips) + SLOT_ROUND) >> SLOT_CHIPS_LOG2);
  assign build_slot_end = 32'(arg0[CODE_SLOT_W-1:0])
      + ((32'(build_prime) + SLOT_ROUND) >> SLOT_CHIPS_LOG2);

  // Decode the split band fields
  logic [BAND_W-1:0] start_band;
  logic [BAND_W-1:0] acq_band;

  assign start_band = {arg0[START_BAND_HIGH], arg0[START_BAND_LOW]};
  assign acq_band   = {arg0[ACQ_BAND_HIGH], arg0[ACQ_BAND_LOW]};

  // Decode the acquisition and bit-sync fields
  logic [7:0] acq_noncoh;
  logic [8:0] acq_product;
  logic [ACQ_BIN_W-1:0] acq_bins;
  logic [ACQ_CPM_W-1:0] acq_chips_per_ms;
  logic [6:0] bitsync_periods;

  assign acq_noncoh = arg0[15:8];
  assign acq_product = 9'(5'(arg0[7:4]) + 5'd1) * 9'(acq_noncoh[4:0]);
  assign acq_bins = arg2[22:16];
  assign acq_chips_per_ms = arg3[ACQ_CPM_W-1:0];
  assign bitsync_periods = 7'(arg0[15:10]) + 7'd1;

  // Decode the time base fields
  logic [COUNT_W-1:0] epoch_period;
  logic [COUNT_W-1:0] epoch_first;
  logic [31:0] pps_period;

  assign epoch_period = {arg1, arg0};
  assign epoch_first  = {arg3, arg2};
  assign pps_period   = (arg3 == '0) ? PPS_DEFAULT_PERIOD : arg3;

  // Judge the first sample against the last one that the old schedule takes
  logic [COUNT_W-1:0] schedule_first;
  logic schedule_late;

  assign schedule_first = (entry_i.opcode == OP_PPS) ? {arg1, arg0} : epoch_first;
  assign schedule_late = (schedule_first <= sample_count_i)
      || (slot_due_i && schedule_first == sample_count_next_i);

  // Take the first failing check: channel, unit, arguments, staged code, channel state, slot,
  // queue; an argument check that needs the staged code or the running channel comes after
  // the check of that code or channel
  always_comb begin
    cause_o = REJ_NONE;
    case (entry_i.opcode)
      OP_CHAN_CODE: begin
        if (!code_channel_in_range) begin
          cause_o = REJ_BAD_CHANNEL;
        end else if (code_type == 2'd3) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (code_type != CODE_LFSR && !HAS_WEIL) begin
          cause_o = REJ_UNIT_ABSENT;
        end else if (!code_ok) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (32'(channel) == ACQ_CHANNEL && acq_busy_i) begin
          cause_o = REJ_CHANNEL_BUSY;
        end
      end
      OP_CHAN_START: begin
        if (!channel_in_range) begin
          cause_o = REJ_BAD_CHANNEL;
        end else if (32'(start_band) >= NUM_BANDS || (arg0[13] && !HAS_LOOP)) begin
          cause_o = REJ_UNIT_ABSENT;
        end else if (arg2[31] || arg4[31:24] == '0) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (!staged_i) begin
          cause_o = REJ_NO_CODE;
        end else if (arg4[CHIP_W-1:0] >= code_length_i
                     || (code_sec_enable_i
                         && SEC_LENGTH_W'(arg0[26:16]) >= start_sec_length_i)) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (active_i) begin
          cause_o = REJ_CHANNEL_BUSY;
        end
      end
      OP_CHAN_STOP: begin
        if (!channel_in_range) begin
          cause_o = REJ_BAD_CHANNEL;
        end
      end
      OP_CHAN_UPDATE: begin
        if (!channel_in_range) begin
          cause_o = REJ_BAD_CHANNEL;
        end else if (arg0[13] && !HAS_LOOP) begin
          cause_o = REJ_UNIT_ABSENT;
        end else if ((arg0[9] && arg2[31]) || (arg0[11] && arg3[7:0] == '0)) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (!active_i) begin
          cause_o = REJ_CHANNEL_IDLE;
        end else if (arg0[12] && sec_enable_i
                     && SEC_LENGTH_W'(arg3[26:16]) >= update_sec_length_i) begin
          cause_o = REJ_BAD_ARGUMENT;
        end
      end
      OP_CHAN_LOOP: begin
        if (!channel_in_range) begin
          cause_o = REJ_BAD_CHANNEL;
        end else if (!HAS_LOOP) begin
          cause_o = REJ_UNIT_ABSENT;
        end else if (arg0[23:16] == '0) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (!active_i) begin
          cause_o = REJ_CHANNEL_IDLE;
        end
      end
      OP_CODE_LOAD: begin
        if (!HAS_WEIL) begin
          cause_o = REJ_UNIT_ABSENT;
        end else if (arg1[2:0] != '0 || load_chips == '0 || 32'(load_chips) > MAX_LOAD_CHIPS
                     || load_slot_end > CODE_RAM_SLOTS) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (code_in_use_i) begin
          cause_o = REJ_SLOT_IN_USE;
        end
      end
      OP_LEGENDRE_BUILD: begin
        if (!HAS_WEIL) begin
          cause_o = REJ_UNIT_ABSENT;
        end else if (32'(build_prime) < MIN_PRIME || build_slot_end > CODE_RAM_SLOTS) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (code_in_use_i) begin
          cause_o = REJ_SLOT_IN_USE;
        end
      end
      OP_ACQ: begin
        if (!HAS_ACQ || 32'(acq_band) >= NUM_BANDS) begin
          cause_o = REJ_UNIT_ABSENT;
        end else if (acq_noncoh == '0 || 32'(acq_noncoh) > MAX_ACQ_PRODUCT
                     || 32'(acq_product) > MAX_ACQ_PRODUCT || acq_bins == '0
                     || 32'(acq_bins) > ACQ_MAX_BINS || 32'(acq_chips_per_ms) < ACQ_MIN_CPM) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (!staged_i) begin
          cause_o = REJ_NO_CODE;
        end else if (!remainder_zero_i) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (acq_queue_full_i) begin
          cause_o = REJ_QUEUE_FULL;
        end
      end
      OP_BITSYNC: begin
        if (!channel_in_range) begin
          cause_o = REJ_BAD_CHANNEL;
        end else if (!HAS_BSYNC) begin
          cause_o = REJ_UNIT_ABSENT;
        end else if (32'(bitsync_periods) > MAX_BITSYNC_PERIODS
                     || 32'(bitsync_periods) < MIN_BITSYNC_PERIODS
                     || (arg0[8] && 32'(bitsync_periods) < BITSYNC_LONG_SUM)
                     || arg2[15:0] == '0 || 32'(arg2[15:0]) > MAX_BITSYNC_MIN_SUMS
                     || arg2[31:16] < arg2[15:0]) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (!active_i) begin
          cause_o = REJ_CHANNEL_IDLE;
        end else if (bsync_slots_full_i) begin
          cause_o = REJ_QUEUE_FULL;
        end
      end
      OP_SECONDARY_SEARCH: begin
        if (!channel_in_range) begin
          cause_o = REJ_BAD_CHANNEL;
        end else if (!HAS_BSYNC) begin
          cause_o = REJ_UNIT_ABSENT;
        end else if (arg1[11:0] == '0) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (!active_i) begin
          cause_o = REJ_CHANNEL_IDLE;
        end else if (sec_enable_i || update_sec_length_i == '0) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (bsync_search_busy_i) begin
          cause_o = REJ_QUEUE_FULL;
        end
      end
      OP_SECONDARY_LOAD: begin
        if (arg1[2:0] != '0 || arg3[SEC_INDEX_W]) begin
          cause_o = REJ_BAD_ARGUMENT;
        end else if (sec_in_use_i) begin
          cause_o = REJ_SLOT_IN_USE;
        end
      end
      OP_EPOCH: begin
        if (epoch_period != '0 && schedule_late) begin
          cause_o = REJ_BAD_ARGUMENT;
        end
      end
      OP_PPS: begin
        if (!arg2[PPS_STOP_BIT] && (32'(arg2[3:0]) > MAX_SLOT_PHASE || arg4[15:0] == '0
                                    || 32'(arg4[15:0]) >= pps_period || schedule_late)) begin
          cause_o = REJ_BAD_ARGUMENT;
        end
      end
      default: cause_o = REJ_BAD_OPCODE;
    endcase
  end

  // Ignore the number and the reserved argument bits
  logic unused_fields;
  assign unused_fields = ^{entry_i.number, arg4[23:CHIP_W], arg5[31:LFSR_W]};

endmodule
