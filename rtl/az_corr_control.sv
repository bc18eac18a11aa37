// Correlator slice context control

`include "az_assert.svh"

module az_corr_control
  import az_pkg::*;
  import az_corr_pkg::*;
#(
    parameter int unsigned SLICE_INDEX = 0,
    parameter int unsigned CONTEXTS = 13,
    localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int unsigned CONTEXT_ENTRIES = context_entries(CONTEXTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                cmd_valid_i,
    input  chan_cmd_t                           cmd_i,
    input  logic             [CMD_NUMBER_W-1:0] cmd_number_i,
    output logic                                cmd_ready_o,
    input  logic                                rate_valid_i,
    input  rate_write_t                         rate_i,
    input  logic                                phase_valid_i,
    input  sec_phase_write_t                    phase_i,
    output logic                                phase_ready_o,

    output logic                     sec_req_valid_o,
    output sec_req_t                 sec_req_o,
    input  logic                     sec_req_ready_i,
    input  logic                     sec_rsp_valid_i,
    input  logic     [CONTEXT_W-1:0] sec_rsp_context_i,
    input  sec_rsp_t                 sec_rsp_i,

    output logic                 start_o,
    output logic                 stop_o,
    output logic [CONTEXT_W-1:0] command_context_o,

    input  logic                   state_write_i,
    output logic                   stage_write_o,
    output logic   [CONTEXT_W-1:0] stage_context_o,
    output state_t                 stage_state_o,

    input logic                 slot_start_i,
    input logic                 sequence_busy_i,
    input logic [CONTEXT_W-1:0] sequence_context_i,
    input logic                 p1_valid_i,
    input logic [CONTEXT_W-1:0] p1_context_i,
    input logic [  COUNT_W-1:0] p1_count_i,

    input  logic                             p2_valid_i,
    input  logic       [      CONTEXT_W-1:0] p2_context_i,
    input  logic       [        COUNT_W-1:0] p2_count_i,
    input  state_t                           p2_state_i,
    input  logic       [CONTEXT_ENTRIES-1:0] windows_loaded_i,
    output logic                             p2_write_o,
    output logic                             p2_starting_o,
    output logic                             p2_close_o,
    output state_t                           p2_next_o,
    output dump_head_t                       p2_head_o,
    output logic       [                2:0] p2_sec_chips_o,
    output logic                             event_valid_o,
    input  logic                             event_ready_i,
    output event_t                           event_o,
    output logic                             late_start_o,

    output logic         [CONTEXT_ENTRIES-1:0] armed_o,
    output logic         [CONTEXT_ENTRIES-1:0] active_o,
    output logic         [          GEN_W-1:0] gen_o       [CONTEXT_ENTRIES],
    output logic         [         BAND_W-1:0] band_o      [CONTEXT_ENTRIES],
    output logic         [                1:0] boc_o       [CONTEXT_ENTRIES],
    output logic         [CONTEXT_ENTRIES-1:0] sec_enable_o,
    output logic         [         CHIP_W-1:0] length_m1_o [CONTEXT_ENTRIES],
    output chan_status_t [       CONTEXTS-1:0] status_o
);

  localparam int unsigned CHANNEL_BASE = SLICE_INDEX * CONTEXTS;
  localparam int unsigned START_POS = 2;

  // Channel control
  logic             [CONTEXT_ENTRIES-1:0] armed_q;
  logic             [CONTEXT_ENTRIES-1:0] active_q;
  logic             [CONTEXT_ENTRIES-1:0] init_done_q;
  logic             [          GEN_W-1:0] gen_q             [CONTEXT_ENTRIES];
  logic             [          TAG_W-1:0] tag_q             [CONTEXT_ENTRIES];
  logic             [         BAND_W-1:0] band_q            [CONTEXT_ENTRIES];
  logic             [                1:0] boc_q             [CONTEXT_ENTRIES];
  logic             [         CHIP_W-1:0] length_m1_q       [CONTEXT_ENTRIES];

  // Pending sets
  logic             [CONTEXT_ENTRIES-1:0] update_q;
  update_t                                update_set_q      [CONTEXT_ENTRIES];
  logic             [CONTEXT_ENTRIES-1:0] loop_q;
  logic             [        PHASE_W-1:0] loop_carrier_q    [CONTEXT_ENTRIES];
  logic             [        PHASE_W-1:0] loop_code_q       [CONTEXT_ENTRIES];

  // Command decode
  logic                                   cmd_valid_q;
  chan_cmd_t                              cmd_q;
  logic             [   CMD_NUMBER_W-1:0] cmd_number_q;
  logic                                   cmd_ready;
  logic                                   cmd_accept;
  logic             [      CONTEXT_W-1:0] cmd_context_q;
  logic             [       CONTEXTS-1:0] cmd_select_q;
  logic                                   cmd_slot_seen_q;
  logic                                   stop_ready;
  logic                                   cmd_start;
  logic                                   cmd_stop;
  logic                                   cmd_update;
  logic                                   cmd_needs_fetch;
  logic                                   held_valid_q;
  update_t                                held_q;
  logic             [      CONTEXT_W-1:0] held_context_q;
  update_t                                cmd_update_fields;
  logic                                   update_write;
  update_t                                update_source;
  logic             [      CONTEXT_W-1:0] update_context;
  logic                                   rate_valid_q;
  rate_write_t                            rate_q;
  logic             [      CONTEXT_W-1:0] rate_context_q;
  logic                                   rate_accept;
  logic                                   phase_valid_q;
  sec_phase_write_t                       phase_q;
  logic             [      CONTEXT_W-1:0] phase_context_q;
  logic                                   phase_ready;
  logic                                   phase_accept;
  logic                                   phase_fetch;

  // Secondary chips
  logic                                   sec_busy;
  logic             [CONTEXT_ENTRIES-1:0] sec_enable;
  logic             [CONTEXT_ENTRIES-1:0] sec_outstanding;
  logic             [CONTEXT_ENTRIES-1:0] sec_run_ready;
  logic                                   sec_fetch_done;
  logic                                   sec_apply;

  // Context initialisation
  logic                                   stage_valid_q;
  logic             [      CONTEXT_W-1:0] stage_context_q;
  state_t                                 stage_state_q;
  logic                                   stage_write;

  // Start decision
  start_t                                 p1_start;
  logic                                   p1_known_q;
  logic                                   p2_known_q;
  logic             [   CMD_NUMBER_W-1:0] p2_number_q;
  logic                                   p2_high_equal_q;
  logic                                   p2_high_greater_q;
  logic                                   p2_low_equal_q;
  logic                                   p2_low_greater_q;
  logic                                   late_start_q;

  logic                                   p2_ready;
  logic                                   p2_starting;
  logic                                   p2_late;
  logic                                   p2_running;
  logic                                   p2_write;
  logic                                   p2_wrap;
  logic                                   p2_boundary;
  logic                                   p2_update_apply;
  logic                                   p2_loop_apply;
  logic                                   p2_loop_use;
  logic                                   p2_full;
  logic                                   p2_close;
  logic             [ DUMP_PERIODS_W-1:0] p2_periods_done;
  state_t                                 p2_next;
  dump_head_t                             p2_head;
  update_t                                p2_update;
  logic                                   p2_set_carrier;
  logic                                   p2_set_code;
  logic                                   p2_set_spacing;
  logic                                   p2_set_periods;

  function automatic logic [CHANNEL_W-1:0] channel_of(logic [CONTEXT_W-1:0] context_index);
    return CHANNEL_W'(CHANNEL_BASE) + CHANNEL_W'(context_index);
  endfunction

  // Register the command, which arrives late in the cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      cmd_valid_q <= 1'b1;
    end else if (cmd_ready) begin
      cmd_valid_q <= 1'b0;
    end
  end

  // Note whether a slot has begun since the command arrived
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_slot_seen_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      cmd_slot_seen_q <= 1'b0;
    end else if (slot_start_i) begin
      cmd_slot_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      cmd_q <= cmd_i;
      cmd_number_q <= cmd_number_i;
      cmd_context_q <= CONTEXT_W'(cmd_i.channel - CHANNEL_W'(CHANNEL_BASE));
      cmd_select_q <= CONTEXTS'(1) << (cmd_i.channel - CHANNEL_W'(CHANNEL_BASE));
    end
  end

  assign cmd_ready_o = !cmd_valid_q;

  // Decode the channel command, selecting its context by a one-hot mask because the decision
  // fans out to every context
  assign cmd_needs_fetch = (cmd_q.op == CHAN_OP_START) ? cmd_q.sec_enable :
      (cmd_q.op == CHAN_OP_UPDATE) && cmd_q.mask.sec_index &&
      ((armed_q[CONTEXTS-1:0] | active_q[CONTEXTS-1:0]) & cmd_select_q) != '0;

  // A stop lets every context finish the slot in which it arrived, so it waits until its context
  // is read in a later slot, or until no context is in the pipeline
  assign stop_ready = (!sequence_busy_i && !p1_valid_i && !p2_valid_i) ||
      (sequence_busy_i && sequence_context_i == cmd_context_q && cmd_slot_seen_q);

  always_comb begin
    cmd_ready = !sec_busy;
    if (cmd_q.op == CHAN_OP_START && stage_valid_q) begin
      cmd_ready = 1'b0;
    end
    if (cmd_q.op == CHAN_OP_STOP && !stop_ready) begin
      cmd_ready = 1'b0;
    end
    if (cmd_needs_fetch && (sec_outstanding[CONTEXTS-1:0] & cmd_select_q) != '0) begin
      cmd_ready = 1'b0;
    end
  end

  assign cmd_accept = cmd_valid_q && cmd_ready;
  assign cmd_start = cmd_accept && cmd_q.op == CHAN_OP_START;
  assign cmd_stop = cmd_accept && cmd_q.op == CHAN_OP_STOP;
  assign cmd_update = cmd_accept && cmd_q.op == CHAN_OP_UPDATE &&
      ((armed_q[CONTEXTS-1:0] | active_q[CONTEXTS-1:0]) & cmd_select_q) != '0;

  assign start_o = cmd_start;
  assign stop_o = cmd_stop;
  assign command_context_o = cmd_context_q;

  // Hold an update while its secondary chips are fetched
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (cmd_update && cmd_needs_fetch) begin
      held_valid_q <= 1'b1;
    end else if (sec_fetch_done) begin
      held_valid_q <= 1'b0;
    end
  end

  assign cmd_update_fields = '{
          carrier_rate_set: cmd_q.mask.carrier_rate,
          code_rate_set: cmd_q.mask.code_rate,
          spacing_set: cmd_q.mask.spacing,
          dump_periods_set: cmd_q.mask.dump_periods,
          tag: cmd_q.tag,
          carrier_rate: cmd_q.carrier_rate,
          code_rate: cmd_q.code_rate,
          spacing: cmd_q.spacing,
          dump_periods: cmd_q.dump_periods
      };

  always_ff @(posedge clk_i) begin
    if (cmd_update && cmd_needs_fetch) begin
      held_q <= cmd_update_fields;
      held_context_q <= cmd_context_q;
    end
  end

  assign update_write   = (cmd_update && !cmd_needs_fetch) || (held_valid_q && sec_fetch_done);
  assign update_source  = held_valid_q ? held_q : cmd_update_fields;
  assign update_context = held_valid_q ? held_context_q : cmd_context_q;

  // Loop settings concern az_loop only, which sees them through the update tag
  logic unused_loop_fields;
  assign unused_loop_fields = cmd_q.loop_enable ^ cmd_q.mask.loop;

  // Register loop rates and secondary phases like commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_valid_q  <= 1'b0;
      phase_valid_q <= 1'b0;
    end else begin
      rate_valid_q <= rate_valid_i;
      if (phase_valid_i && phase_ready_o) begin
        phase_valid_q <= 1'b1;
      end else if (phase_ready) begin
        phase_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rate_valid_i) begin
      rate_q <= rate_i;
      rate_context_q <= CONTEXT_W'(rate_i.channel - CHANNEL_W'(CHANNEL_BASE));
    end
    if (phase_valid_i && phase_ready_o) begin
      phase_q <= phase_i;
      phase_context_q <= CONTEXT_W'(phase_i.channel - CHANNEL_W'(CHANNEL_BASE));
    end
  end

  // Accept loop rates and secondary phases, commands first
  assign rate_accept = rate_valid_q && rate_q.gen == gen_q[rate_context_q] &&
      (armed_q[rate_context_q] || active_q[rate_context_q]);

  assign phase_ready_o = !phase_valid_q;
  assign phase_ready = !sec_busy && !cmd_valid_q && !sec_outstanding[phase_context_q];
  assign phase_accept = phase_valid_q && phase_ready;
  assign phase_fetch = phase_accept && phase_q.gen == gen_q[phase_context_q] &&
      (armed_q[phase_context_q] || active_q[phase_context_q]);

  az_corr_secondary #(
      .SLICE_INDEX(SLICE_INDEX),
      .CONTEXTS   (CONTEXTS)
  ) u_secondary (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (cmd_start),
      .start_context_i  (cmd_context_q),
      .start_enable_i   (cmd_q.sec_enable),
      .start_slot_i     (cmd_q.sec_slot),
      .start_length_m1_i(cmd_q.sec_length_m1),
      .start_index_i    (cmd_q.sec_index),
      .stop_i           (cmd_stop),
      .stop_context_i   (cmd_context_q),
      .fetch_i          ((cmd_update && cmd_needs_fetch) || phase_fetch),
      .fetch_enable_i   (phase_fetch),
      .fetch_context_i  (cmd_valid_q ? cmd_context_q : phase_context_q),
      .fetch_index_i    (cmd_valid_q ? cmd_q.sec_index : phase_q.sec_index),
      .busy_o           (sec_busy),
      .enable_o         (sec_enable),
      .outstanding_o    (sec_outstanding),
      .run_ready_o      (sec_run_ready),
      .fetch_done_o     (sec_fetch_done),
      .p2_write_i       (p2_write),
      .p2_context_i     (p2_context_i),
      .p2_boundary_i    (p2_boundary),
      .p2_wrap_i        (p2_wrap),
      .p2_apply_o       (sec_apply),
      .p2_chips_o       (p2_sec_chips_o),
      .sec_req_valid_o  (sec_req_valid_o),
      .sec_req_o        (sec_req_o),
      .sec_req_ready_i  (sec_req_ready_i),
      .sec_rsp_valid_i  (sec_rsp_valid_i),
      .sec_rsp_context_i(sec_rsp_context_i),
      .sec_rsp_i        (sec_rsp_i)
  );

  // Stage the initial state of a started context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (cmd_start) begin
      stage_valid_q <= 1'b1;
    end else if (stage_write) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_start) begin
      stage_context_q <= cmd_context_q;
      stage_state_q <= '{
          carrier_phase: cmd_q.carrier_phase,
          carrier_rate: cmd_q.carrier_rate,
          code_fraction: cmd_q.code_fraction,
          code_rate: cmd_q.code_rate,
          carrier_cycles: '0,
          chip: cmd_q.start_chip,
          window_pos: WINDOW_POS_W'(START_POS),
          period_count: '0,
          periods: '0,
          samples: '0,
          wrapped: 1'b0,
          first_dump: cmd_q.start_chip != '0,
          spacing: cmd_q.spacing,
          dump_periods: cmd_q.dump_periods,
          seq: '0
      };
    end
  end

  // The datapath writes the state RAM in every cycle of a running context, so the staged
  // state goes in a cycle that it leaves free
  assign stage_write = stage_valid_q && !state_write_i;
  assign stage_write_o = stage_write;
  assign stage_context_o = stage_context_q;
  assign stage_state_o = stage_state_q;

  // Read the start sample and command number
  az_ram_1r1w #(
      .WIDTH($bits(start_t)),
      .DEPTH(CONTEXTS)
  ) u_start_ram (
      .clk_i  (clk_i),
      .we_i   (cmd_start),
      .waddr_i(cmd_context_q),
      .wdata_i({cmd_q.start_count, cmd_number_q}),
      .re_i   (sequence_busy_i),
      .raddr_i(sequence_context_i),
      .rdata_o(p1_start)
  );

  // A start written in the cycle of a read, or in the next one, is missing from that read while
  // its armed flag is already seen at the decision, so such a read decides nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_known_q <= 1'b0;
      p2_known_q <= 1'b0;
    end else begin
      p1_known_q <= !(cmd_start && cmd_context_q == sequence_context_i);
      p2_known_q <= p1_known_q && !(cmd_start && cmd_context_q == p1_context_i);
    end
  end

  // Compare the start sample in halves
  always_ff @(posedge clk_i) begin
    p2_number_q <= p1_start.number;
    p2_high_equal_q <= p1_count_i[63:32] == p1_start.count[63:32];
    p2_high_greater_q <= p1_count_i[63:32] > p1_start.count[63:32];
    p2_low_equal_q <= p1_count_i[31:0] == p1_start.count[31:0];
    p2_low_greater_q <= p1_count_i[31:0] > p1_start.count[31:0];
  end

  // Decide start, late start and boundary
  assign p2_ready = init_done_q[p2_context_i] && windows_loaded_i[p2_context_i] &&
      sec_run_ready[p2_context_i];

  always_comb begin
    logic count_equal;
    logic count_greater;
    count_equal = p2_high_equal_q && p2_low_equal_q;
    count_greater = p2_high_greater_q || (p2_high_equal_q && p2_low_greater_q);
    p2_starting = p2_valid_i && p2_known_q && armed_q[p2_context_i] && count_equal && p2_ready;
    p2_late = p2_valid_i && p2_known_q && armed_q[p2_context_i] && event_ready_i &&
        (count_greater || (count_equal && !p2_ready));
  end

  assign p2_running = p2_valid_i && active_q[p2_context_i];
  assign p2_write = p2_starting || p2_running;
  assign p2_wrap = p2_running && p2_state_i.wrapped;
  assign p2_boundary = p2_wrap || (p2_starting && p2_state_i.chip == '0);
  assign p2_update_apply = p2_boundary && update_q[p2_context_i];
  assign p2_loop_apply = p2_boundary && loop_q[p2_context_i];

  // A command at the same boundary discards the loop's rates
  assign p2_loop_use = p2_loop_apply && !p2_update_apply;
  assign p2_update = update_set_q[p2_context_i];
  assign p2_set_carrier = p2_update_apply && p2_update.carrier_rate_set;
  assign p2_set_code = p2_update_apply && p2_update.code_rate_set;
  assign p2_set_spacing = p2_update_apply && p2_update.spacing_set;
  assign p2_set_periods = p2_update_apply && p2_update.dump_periods_set;

  // Close the dump
  always_comb begin
    state_t state;
    logic   forced;
    state = p2_state_i;
    forced = p2_update_apply || sec_apply;
    p2_full = !state.first_dump && ({1'b0, state.periods} + 1'b1 >= {1'b0, state.dump_periods});
    p2_close = p2_wrap && (state.first_dump || p2_full || forced);
    p2_periods_done = state.first_dump ? state.periods : state.periods + 1'b1;

    p2_head.seq = state.seq;
    p2_head.tag = tag_q[p2_context_i];
    p2_head.periods = p2_periods_done;
    p2_head.short_dump = !p2_full;
    p2_head.long_dump = state.samples > SAMPLES_W'(DUMP_MAX_SAMPLES);
    p2_head.boundary_count = p2_count_i;

    p2_next = state;
    if (p2_set_carrier) begin
      p2_next.carrier_rate = p2_update.carrier_rate;
    end else if (p2_loop_use) begin
      p2_next.carrier_rate = loop_carrier_q[p2_context_i];
    end
    if (p2_set_code) begin
      p2_next.code_rate = p2_update.code_rate;
    end else if (p2_loop_use) begin
      p2_next.code_rate = loop_code_q[p2_context_i];
    end
    if (p2_set_spacing) begin
      p2_next.spacing = p2_update.spacing;
    end
    if (p2_set_periods) begin
      p2_next.dump_periods = p2_update.dump_periods;
    end
    p2_next.wrapped = 1'b0;
    if (p2_close) begin
      p2_next.periods = '0;
      p2_next.samples = SAMPLES_W'(1);
      p2_next.first_dump = 1'b0;
      p2_next.seq = state.seq + 1'b1;
    end else begin
      if (p2_wrap) begin
        p2_next.periods = state.periods + 1'b1;
      end
      if (state.samples != '1) begin
        p2_next.samples = state.samples + 1'b1;
      end
    end
  end

  assign p2_write_o = p2_write;
  assign p2_starting_o = p2_starting;
  assign p2_close_o = p2_close;
  assign p2_next_o = p2_next;
  assign p2_head_o = p2_head;

  // Report a late start
  assign event_valid_o = p2_late;
  assign event_o = '{
          event_type: EV_LATE_START,
          channel: channel_of(p2_context_i),
          word1: {p2_number_q, 12'd0, gen_q[p2_context_i]},
          words23: p2_count_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_start_q <= 1'b0;
    end else begin
      late_start_q <= p2_late;
    end
  end

  assign late_start_o = late_start_q;

  // Track the contexts and their pending sets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
      active_q <= '0;
      init_done_q <= '0;
      update_q <= '0;
      loop_q <= '0;
      for (int unsigned c = 0; c < CONTEXT_ENTRIES; c++) begin
        gen_q[c] <= '0;
        tag_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        // Start, give up or apply at a boundary
        if (p2_context_i == CONTEXT_W'(c)) begin
          if (p2_starting || p2_late) begin
            armed_q[c] <= 1'b0;
          end
          if (p2_starting) begin
            active_q[c] <= 1'b1;
          end
          if (p2_write && p2_update_apply) begin
            update_q[c] <= 1'b0;
            tag_q[c] <= p2_update.tag;
          end
          if (p2_write && p2_loop_apply) begin
            loop_q[c] <= 1'b0;
          end
        end

        // Write the pending sets
        if (update_write && update_context == CONTEXT_W'(c)) begin
          update_q[c] <= 1'b1;
        end
        if (rate_accept && rate_context_q == CONTEXT_W'(c)) begin
          loop_q[c] <= 1'b1;
        end

        if (stage_write && stage_context_q == CONTEXT_W'(c)) begin
          init_done_q[c] <= 1'b1;
        end

        // Commands win over the pipeline
        if (cmd_start && cmd_select_q[c]) begin
          armed_q[c] <= 1'b1;
          active_q[c] <= 1'b0;
          init_done_q[c] <= 1'b0;
          gen_q[c] <= cmd_q.gen;
          tag_q[c] <= '0;
          update_q[c] <= 1'b0;
          loop_q[c] <= 1'b0;
        end
        if (cmd_stop && cmd_select_q[c]) begin
          armed_q[c]  <= 1'b0;
          active_q[c] <= 1'b0;
          update_q[c] <= 1'b0;
          loop_q[c]   <= 1'b0;
        end
      end
    end
  end

  // Store channel settings and pending values
  for (genvar c = 0; c < CONTEXT_ENTRIES; c++) begin : gen_settings
    if (c < CONTEXTS) begin : gen_context
      always_ff @(posedge clk_i) begin
        // A write in the cycle of the apply stays pending with only its own fields
        if (update_write && update_context == CONTEXT_W'(c)) begin
          if (!update_q[c] || (p2_write && p2_update_apply && p2_context_i == CONTEXT_W'(c))) begin
            update_set_q[c] <= update_source;
          end else begin
            update_set_q[c].tag <= update_source.tag;
            if (update_source.carrier_rate_set) begin
              update_set_q[c].carrier_rate_set <= 1'b1;
              update_set_q[c].carrier_rate <= update_source.carrier_rate;
            end
            if (update_source.code_rate_set) begin
              update_set_q[c].code_rate_set <= 1'b1;
              update_set_q[c].code_rate <= update_source.code_rate;
            end
            if (update_source.spacing_set) begin
              update_set_q[c].spacing_set <= 1'b1;
              update_set_q[c].spacing <= update_source.spacing;
            end
            if (update_source.dump_periods_set) begin
              update_set_q[c].dump_periods_set <= 1'b1;
              update_set_q[c].dump_periods <= update_source.dump_periods;
            end
          end
        end

        if (rate_accept && rate_context_q == CONTEXT_W'(c)) begin
          loop_carrier_q[c] <= rate_q.carrier_rate;
          loop_code_q[c] <= rate_q.code_rate;
        end

        if (cmd_start && cmd_select_q[c]) begin
          band_q[c] <= cmd_q.band;
          boc_q[c] <= cmd_q.boc;
          length_m1_q[c] <= cmd_q.length - 1'b1;
        end
      end
    end else begin : gen_unused
      // Tie the entries past the last context to zero
      assign update_set_q[c] = '0;
      assign loop_carrier_q[c] = '0;
      assign loop_code_q[c] = '0;
      assign band_q[c] = '0;
      assign boc_q[c] = '0;
      assign length_m1_q[c] = '0;
    end
  end

  // Show the settings and the channel status
  always_comb begin
    for (int unsigned c = 0; c < CONTEXT_ENTRIES; c++) begin
      gen_o[c] = gen_q[c];
      band_o[c] = band_q[c];
      boc_o[c] = boc_q[c];
      length_m1_o[c] = length_m1_q[c];
    end
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      status_o[c] = '{active: armed_q[c] || active_q[c], gen: gen_q[c], tag: tag_q[c]};
    end
  end

  assign armed_o = armed_q;
  assign active_o = active_q;
  assign sec_enable_o = sec_enable;

  `AZ_ASSERT(start_is_idle, clk_i, rst_ni,
             cmd_start |-> !armed_q[cmd_context_q] && !active_q[cmd_context_q])

  `AZ_ASSERT(command_in_slice, clk_i, rst_ni, cmd_valid_q |-> 32'(cmd_context_q) < CONTEXTS)

  `AZ_ASSERT(command_selects_context, clk_i, rst_ni,
             cmd_valid_q |-> cmd_select_q == CONTEXTS'(1) << cmd_context_q)

  `AZ_ASSERT(command_context_kept, clk_i, rst_ni, cmd_valid_q |-> cmd_q.channel == channel_of(
                                                  cmd_context_q))

  `AZ_ASSERT(rate_context_kept, clk_i, rst_ni, rate_valid_q |-> rate_q.channel == channel_of(
                                               rate_context_q))

  `AZ_ASSERT(phase_context_kept, clk_i, rst_ni, phase_valid_q |-> phase_q.channel == channel_of(
                                                phase_context_q))

  `AZ_ASSERT(command_held, clk_i, rst_ni, cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable
                                          (cmd_i))

  `AZ_ASSERT(phase_held, clk_i, rst_ni,
             phase_valid_i && !phase_ready_o |=> phase_valid_i && $stable(phase_i))

  `AZ_ASSERT(armed_or_active, clk_i, rst_ni, (armed_q & active_q) == '0)

  `AZ_COVER(late_start, clk_i, rst_ni, p2_late)

  `AZ_COVER(stop_at_read, clk_i, rst_ni, cmd_stop && sequence_busy_i)

  `AZ_COVER(update_meets_apply, clk_i, rst_ni,
            update_write && p2_write && p2_update_apply && update_context == p2_context_i)

endmodule
