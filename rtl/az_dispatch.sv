// Command dispatcher

`include "az_assert.svh"

module az_dispatch
  import az_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 2,
    parameter bit HAS_WEIL = 1'b1,
    parameter bit HAS_LOOP = 1'b1,
    parameter bit HAS_WEIL_BUILT = 1'b0,
    parameter bit HAS_LOOP_BUILT = 1'b0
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
    input chan_status_t [NUM_CHANNELS-1:0] chan_status_i,
    input logic                            acq_busy_i,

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
    input  logic [AXI_DATA_W-1:0] rd_data_i,
    input  logic                  rd_data_last_i,
    input  logic                  rd_data_error_i,

    output logic   ev_valid_o,
    output event_t ev_o,
    input  logic   ev_ready_i
);

  localparam bit WEIL_PRESENT = HAS_WEIL && HAS_WEIL_BUILT;
  localparam bit LOOP_PRESENT = HAS_LOOP && HAS_LOOP_BUILT;
  localparam int unsigned CODE_CHANNELS = NUM_CHANNELS + 1;
  localparam int unsigned CODE_ADDR_W = $clog2(CODE_CHANNELS);
  localparam int unsigned CHANNEL_ENTRIES = 2 ** CHANNEL_W;
  localparam int unsigned CODE_CFG_W = $bits(code_cfg_t);
  localparam int unsigned SEC_LENGTH_W = SEC_INDEX_W + 1;
  localparam int unsigned SEC_WORD_W = 5;
  // The settle time covers the correlator's update of chan_status after it takes a command
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned PPS_STOP_BIT = 8;

  typedef enum logic [3:0] {
    S_IDLE,
    S_LOOKUP,
    S_CHECK,
    S_DECIDE,
    S_SETUP,
    S_SETUP_WAIT,
    S_CORR,
    S_TEARDOWN,
    S_TEARDOWN_WAIT,
    S_READ_CMD,
    S_READ_DATA,
    S_EVENT,
    S_SETTLE
  } state_e;

  state_e state_q;
  state_e state_d;
  cmd_entry_t entry_q;
  logic [31:0] arg0;
  logic [6:0] channel;
  logic code_channel_in_range;
  logic [CODE_ADDR_W-1:0] code_address;

  assign arg0 = entry_q.args[0];
  assign channel = arg0[6:0];
  assign code_channel_in_range = 32'(channel) < CODE_CHANNELS;
  assign code_address = code_channel_in_range ? channel : '0;

  // Per-channel records
  logic [GEN_W-1:0] gen_q[NUM_CHANNELS];
  logic [TAG_W-1:0] tag_q[NUM_CHANNELS];
  logic sec_enable_q[NUM_CHANNELS];
  logic [1:0] sec_slot_q[NUM_CHANNELS];
  logic [CODE_CHANNELS-1:0] staged_q;
  logic [SEC_LENGTH_W-1:0] sec_length_q[SEC_SLOTS];

  // Values looked up for the command in hand
  logic [GEN_W-1:0] look_gen_q;
  logic [TAG_W-1:0] look_tag_q;
  logic look_active_q;
  logic look_staged_q;
  logic look_sec_enable_q;
  logic [1:0] look_sec_slot_q;
  logic slot_in_use_q;
  logic slot_in_use;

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
  codeng_cmd_t codeng_cmd_q;
  chan_cmd_t chan_cmd_q;
  logic [SETTLE_CYCLES-1:0] settle_q;
  logic [SEC_WORD_W:0] load_word_q;
  logic ev_valid_q;
  event_t ev_q;
  logic raise_event;
  logic raise_reject;
  event_t event_d;

  // Code staging RAM
  logic code_ram_enable;
  logic code_ram_write;
  logic [CODE_CFG_W-1:0] code_ram_rdata_raw;

  assign code_ram_enable = (state_q == S_LOOKUP)
      || (state_q == S_DECIDE && cause_q == REJ_NONE && entry_q.opcode == OP_CHAN_CODE);
  assign code_ram_write = state_q == S_DECIDE;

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

  // Find an active channel on a secondary slot
  always_comb begin
    slot_in_use = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (sec_enable_q[c] && sec_slot_q[c] == arg0[1:0] && chan_status_i[c].active
          && chan_status_i[c].gen == gen_q[c]) begin
        slot_in_use = 1'b1;
      end
    end
  end

  // Pad the per-channel records with zeros, so that no channel number can read past the last one
  logic [GEN_W-1:0] gen_padded[CHANNEL_ENTRIES];
  logic [TAG_W-1:0] tag_padded[CHANNEL_ENTRIES];
  logic [CHANNEL_ENTRIES-1:0] active_padded;
  logic [CHANNEL_ENTRIES-1:0] staged_padded;
  logic [CHANNEL_ENTRIES-1:0] sec_enable_padded;
  logic [1:0] sec_slot_padded[CHANNEL_ENTRIES];

  always_comb begin
    active_padded = '0;
    staged_padded = '0;
    sec_enable_padded = '0;
    staged_padded[CODE_CHANNELS-1:0] = staged_q;
    for (int unsigned c = 0; c < CHANNEL_ENTRIES; c++) begin
      gen_padded[c] = '0;
      tag_padded[c] = '0;
      sec_slot_padded[c] = '0;
      if (c < NUM_CHANNELS) begin
        gen_padded[c] = gen_q[c];
        tag_padded[c] = tag_q[c];
        active_padded[c] = chan_status_i[c].active;
        sec_enable_padded[c] = sec_enable_q[c];
        sec_slot_padded[c] = sec_slot_q[c];
      end
    end
  end

  // Look up the channel's records
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      look_gen_q <= '0;
      look_tag_q <= '0;
      look_active_q <= 1'b0;
      look_staged_q <= 1'b0;
      look_sec_enable_q <= 1'b0;
      look_sec_slot_q <= '0;
      slot_in_use_q <= 1'b0;
    end else if (state_q == S_LOOKUP) begin
      look_gen_q <= gen_padded[channel];
      look_tag_q <= tag_padded[channel];
      look_active_q <= active_padded[channel];
      look_staged_q <= staged_padded[channel];
      look_sec_enable_q <= sec_enable_padded[channel];
      look_sec_slot_q <= sec_slot_padded[channel];
      slot_in_use_q <= slot_in_use;
    end
  end

  // Check the command
  logic [31:0] arg1;
  logic [31:0] arg2;
  logic [31:0] arg3;
  logic [COUNT_W-1:0] epoch_period;
  logic [SEC_LENGTH_W-1:0] start_sec_length;
  logic [SEC_LENGTH_W-1:0] update_sec_length;

  assign arg1 = entry_q.args[1];
  assign arg2 = entry_q.args[2];
  assign arg3 = entry_q.args[3];
  assign epoch_period = {arg1, arg0};
  assign start_sec_length = sec_length_q[code_ram_rdata.sec_slot];
  assign update_sec_length = sec_length_q[look_sec_slot_q];

  az_dispatch_check #(
      .NUM_BANDS   (NUM_BANDS),
      .WEIL_PRESENT(WEIL_PRESENT),
      .LOOP_PRESENT(LOOP_PRESENT)
  ) u_check (
      .entry_i            (entry_q),
      .staged_i           (look_staged_q),
      .active_i           (look_active_q),
      .sec_enable_i       (look_sec_enable_q),
      .update_sec_length_i(update_sec_length),
      .code_length_i      (code_ram_rdata.length),
      .code_sec_enable_i  (code_ram_rdata.sec_enable),
      .start_sec_length_i (start_sec_length),
      .slot_in_use_i      (slot_in_use_q),
      .acq_busy_i         (acq_busy_i),
      .sample_count_i     (sample_count_i),
      .cause_o            (cause_d),
      .staged_cfg_o       (staged_cfg)
  );

  // Reduce the first window chip modulo the code length
  assign first_chip = (first_sum_q >= (CHIP_W + 1)'(code_q.length))
      ? CHIP_W'(first_sum_q - (CHIP_W + 1)'(code_q.length)) : CHIP_W'(first_sum_q);
  assign next_gen = look_gen_q + 1'b1;
  assign next_tag = look_tag_q + 1'b1;

  // Sequence the command
  always_comb begin
    state_d = state_q;
    case (state_q)
      S_IDLE: begin
        if (cmd_valid_i) begin
          state_d = S_LOOKUP;
        end
      end
      S_LOOKUP: state_d = S_CHECK;
      S_CHECK:  state_d = S_DECIDE;
      S_DECIDE: begin
        if (cause_q != REJ_NONE) begin
          state_d = S_EVENT;
        end else begin
          case (entry_q.opcode)
            OP_CHAN_START: state_d = S_SETUP;
            OP_CHAN_STOP, OP_CHAN_UPDATE: state_d = S_CORR;
            OP_SECONDARY_LOAD: state_d = S_READ_CMD;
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
          state_d = S_CORR;
        end
      end
      S_CORR: begin
        if (chan_cmd_ready_i) begin
          state_d = (chan_cmd_q.op == CHAN_OP_STOP) ? S_TEARDOWN : S_SETTLE;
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
      S_READ_CMD: begin
        if (rd_cmd_ready_i) begin
          state_d = S_READ_DATA;
        end
      end
      S_READ_DATA: begin
        if (rd_data_valid_i && rd_data_last_i) begin
          state_d = S_EVENT;
        end
      end
      S_EVENT: begin
        if (ev_ready_i) begin
          state_d = S_IDLE;
        end
      end
      S_SETTLE: begin
        if (settle_q[SETTLE_CYCLES-1]) begin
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
  assign opcode_o = busy_o ? 8'(entry_q.opcode) : 8'h00;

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
        code_q <= code_ram_rdata;
        first_sum_q <= (CHIP_W + 1)'(entry_q.args[4][CHIP_W-1:0]) + (CHIP_W + 1)'(code_ram_rdata.length)
            - (CHIP_W + 1)'(2);
      end
    end
  end

  // Update the channel records of an accepted command
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        gen_q[c] <= '0;
        tag_q[c] <= '0;
        sec_enable_q[c] <= 1'b0;
        sec_slot_q[c] <= '0;
      end
      staged_q <= '0;
    end else if (state_q == S_DECIDE && cause_q == REJ_NONE) begin
      case (entry_q.opcode)
        OP_CHAN_CODE: begin
          for (int unsigned c = 0; c < CODE_CHANNELS; c++) begin
            if (32'(channel) == c) begin
              staged_q[c] <= 1'b1;
            end
          end
        end
        OP_CHAN_START: begin
          for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
            if (32'(channel) == c) begin
              gen_q[c] <= next_gen;
              tag_q[c] <= '0;
              sec_enable_q[c] <= code_q.sec_enable;
              sec_slot_q[c] <= code_q.sec_slot;
            end
          end
        end
        OP_CHAN_UPDATE: begin
          for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
            if (32'(channel) == c) begin
              tag_q[c] <= next_tag;
            end
          end
        end
        default: ;
      endcase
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
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      codeng_cmd_q <= '0;
      chan_cmd_q   <= '0;
    end else if (state_q == S_DECIDE) begin
      codeng_cmd_q.op <= (entry_q.opcode == OP_CHAN_STOP) ? CODENG_TEARDOWN : CODENG_SETUP;
      codeng_cmd_q.channel <= channel;
      codeng_cmd_q.gen <= (entry_q.opcode == OP_CHAN_START) ? next_gen : look_gen_q;
      codeng_cmd_q.cfg <= code_q;
      codeng_cmd_q.first_chip <= first_chip;

      chan_cmd_q <= '0;
      chan_cmd_q.channel <= channel;
      case (entry_q.opcode)
        OP_CHAN_START: begin
          chan_cmd_q.op <= CHAN_OP_START;
          chan_cmd_q.gen <= next_gen;
          chan_cmd_q.band <= arg0[8];
          chan_cmd_q.spacing <= arg0[12:9];
          chan_cmd_q.loop_enable <= arg0[13];
          chan_cmd_q.sec_index <= arg0[26:16];
          chan_cmd_q.carrier_rate <= arg1;
          chan_cmd_q.code_rate <= arg2;
          chan_cmd_q.code_fraction <= arg3;
          chan_cmd_q.start_chip <= entry_q.args[4][CHIP_W-1:0];
          chan_cmd_q.dump_periods <= entry_q.args[4][31:24];
          chan_cmd_q.start_count <= {entry_q.args[6], entry_q.args[5]};
          chan_cmd_q.carrier_phase <= entry_q.args[7];
          chan_cmd_q.boc <= code_q.boc;
          chan_cmd_q.sec_enable <= code_q.sec_enable;
          chan_cmd_q.sec_slot <= code_q.sec_slot;
          chan_cmd_q.sec_length_m1 <= SEC_INDEX_W'(sec_length_q[code_q.sec_slot] - 1'b1);
          chan_cmd_q.length <= code_q.length;
        end
        OP_CHAN_STOP: begin
          chan_cmd_q.op  <= CHAN_OP_STOP;
          chan_cmd_q.gen <= look_gen_q;
        end
        default: begin
          chan_cmd_q.op <= CHAN_OP_UPDATE;
          chan_cmd_q.gen <= look_gen_q;
          chan_cmd_q.tag <= next_tag;
          chan_cmd_q.mask.carrier_rate <= arg0[8];
          chan_cmd_q.mask.code_rate <= arg0[9];
          chan_cmd_q.mask.spacing <= arg0[10];
          chan_cmd_q.mask.dump_periods <= arg0[11];
          chan_cmd_q.mask.sec_index <= arg0[12];
          chan_cmd_q.mask.loop <= arg0[13];
          chan_cmd_q.carrier_rate <= arg1;
          chan_cmd_q.code_rate <= arg2;
          chan_cmd_q.dump_periods <= arg3[7:0];
          chan_cmd_q.spacing <= arg3[11:8];
          chan_cmd_q.sec_index <= arg3[26:16];
          chan_cmd_q.sec_enable <= look_sec_enable_q;
          chan_cmd_q.sec_slot <= look_sec_slot_q;
          chan_cmd_q.sec_length_m1 <= SEC_INDEX_W'(update_sec_length - 1'b1);
        end
      endcase
    end
  end

  assign codeng_cmd_valid_o = state_q == S_SETUP || state_q == S_TEARDOWN;
  assign codeng_cmd_o = codeng_cmd_q;
  assign chan_cmd_valid_o = state_q == S_CORR;
  assign chan_cmd_o = chan_cmd_q;
  assign chan_cmd_number_o = entry_q.number;

  // Program the time base
  logic epoch_cfg_valid_q;
  logic pps_cfg_valid_q;
  epoch_cfg_t epoch_cfg_q;
  pps_cfg_t pps_cfg_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      epoch_cfg_valid_q <= 1'b0;
      pps_cfg_valid_q <= 1'b0;
      epoch_cfg_q <= '0;
      pps_cfg_q <= '0;
    end else begin
      epoch_cfg_valid_q <= state_q == S_DECIDE && cause_q == REJ_NONE && entry_q.opcode == OP_EPOCH;
      pps_cfg_valid_q <= state_q == S_DECIDE && cause_q == REJ_NONE && entry_q.opcode == OP_PPS;
      if (state_q == S_DECIDE) begin
        epoch_cfg_q.valid <= epoch_period != '0;
        epoch_cfg_q.period <= epoch_period;
        epoch_cfg_q.first <= {arg3, arg2};
        pps_cfg_q.valid <= !arg2[PPS_STOP_BIT];
        pps_cfg_q.first <= {arg1, arg0};
        pps_cfg_q.phase <= arg2[SLOT_PHASE_W-1:0];
        pps_cfg_q.period <= (arg3 == '0) ? PPS_DEFAULT_PERIOD : arg3;
        pps_cfg_q.width <= entry_q.args[4][15:0];
      end
    end
  end

  assign epoch_cfg_valid_o = epoch_cfg_valid_q;
  assign epoch_cfg_o = epoch_cfg_q;
  assign pps_cfg_valid_o = pps_cfg_valid_q;
  assign pps_cfg_o = pps_cfg_q;

  // Read a secondary code
  assign rd_cmd_valid_o = state_q == S_READ_CMD;
  assign rd_cmd_addr_o = {arg2, arg1};
  assign rd_cmd_words_o = 16'(arg3[SEC_INDEX_W-1:6]) + 1'b1;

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
  assign sec_wr_slot_o = arg0[1:0];
  assign sec_wr_word_o = sec_wr_word_q;
  assign sec_wr_data_o = sec_wr_data_q;

  // Raise the command's event
  assign raise_reject = (state_q == S_DECIDE && cause_q != REJ_NONE)
      || (state_q == S_READ_DATA && rd_data_valid_i && rd_data_last_i && rd_data_error_i);
  assign raise_event = raise_reject
      || (state_q == S_READ_DATA && rd_data_valid_i && rd_data_last_i && !rd_data_error_i);

  always_comb begin
    event_d = '0;
    event_d.words23 = sample_count_i;
    if (raise_reject) begin
      event_d.event_type = EV_CMD_REJECTED;
      event_d.word1 = {
        entry_q.number, (state_q == S_READ_DATA) ? REJ_LOAD_ERROR : cause_q, entry_q.opcode
      };
      if (entry_q.opcode inside {OP_CHAN_CODE, OP_CHAN_START, OP_CHAN_STOP, OP_CHAN_UPDATE,
                                 OP_CHAN_LOOP, OP_BITSYNC, OP_SECONDARY_SEARCH}) begin
        event_d.channel = channel;
      end
    end else begin
      event_d.event_type = EV_CMD_DONE;
      event_d.word1 = {entry_q.number, 8'h00, entry_q.opcode};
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

  // Leave out the staging paths of units that this dispatcher cannot drive yet
  if (HAS_WEIL_BUILT || HAS_LOOP_BUILT) begin : gen_unbuilt_check
    $error("az_dispatch has no command path to az_weil or az_loop");
  end

  // Check the handshakes
  `AZ_ASSERT(codeng_cmd_held, core_clk_i, core_rst_ni,
             codeng_cmd_valid_o && !codeng_cmd_ready_i |=> codeng_cmd_valid_o && $stable
             (codeng_cmd_o))

  `AZ_ASSERT(chan_cmd_held, core_clk_i, core_rst_ni,
             chan_cmd_valid_o && !chan_cmd_ready_i |=> chan_cmd_valid_o && $stable(chan_cmd_o))

  `AZ_ASSERT(rd_cmd_held, core_clk_i, core_rst_ni,
             rd_cmd_valid_o && !rd_cmd_ready_i |=> rd_cmd_valid_o && $stable(rd_cmd_addr_o)
             && $stable(rd_cmd_words_o))

  `AZ_ASSERT(event_held, core_clk_i, core_rst_ni,
             ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(ev_o))

  `AZ_ASSERT(done_only_when_waiting, core_clk_i, core_rst_ni,
             codeng_cmd_done_i |-> state_q inside {S_SETUP_WAIT, S_TEARDOWN_WAIT})

  `AZ_ASSERT(read_data_only_when_loading, core_clk_i, core_rst_ni,
             rd_data_valid_i |-> state_q == S_READ_DATA)

  `AZ_ASSERT(secondary_words_in_slot, core_clk_i, core_rst_ni,
             state_q == S_READ_DATA && rd_data_valid_i |-> 32'(load_word_q) < 32'(rd_cmd_words_o))

  `AZ_ASSERT(one_event_at_a_time, core_clk_i, core_rst_ni, raise_event |-> !ev_valid_q)

  `AZ_COVER(reject_waits, core_clk_i, core_rst_ni, ev_valid_o && !ev_ready_i)

  `AZ_COVER(start_issued, core_clk_i, core_rst_ni,
            chan_cmd_valid_o && chan_cmd_ready_i && chan_cmd_o.op == CHAN_OP_START)

endmodule
