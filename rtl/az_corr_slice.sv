// Correlator slice

`include "az_assert.svh"

module az_corr_slice
  import az_pkg::*;
  import az_corr_pkg::*;
#(
    parameter int unsigned SLICE_INDEX = 0,
    parameter int unsigned CONTEXTS = 13,
    parameter int unsigned NUM_BANDS = 2,
    localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             token_valid_i,
    input slot_token_t                      token_i,
    input logic        [EPOCH_NUMBER_W-1:0] epoch_number_i,

    input  logic                                cmd_valid_i,
    input  chan_cmd_t                           cmd_i,
    input  logic             [CMD_NUMBER_W-1:0] cmd_number_i,
    output logic                                cmd_ready_o,
    input  logic                                rate_valid_i,
    input  rate_write_t                         rate_i,
    input  logic                                phase_valid_i,
    input  sec_phase_write_t                    phase_i,
    output logic                                phase_ready_o,

    output logic                        refill_req_valid_o,
    output refill_req_t                 refill_req_o,
    input  logic                        refill_req_ready_i,
    input  logic                        refill_rsp_valid_i,
    input  logic        [CONTEXT_W-1:0] refill_rsp_context_i,
    input  refill_rsp_t                 refill_rsp_i,

    output logic                     sec_req_valid_o,
    output sec_req_t                 sec_req_o,
    input  logic                     sec_req_ready_i,
    input  logic                     sec_rsp_valid_i,
    input  logic     [CONTEXT_W-1:0] sec_rsp_context_i,
    input  sec_rsp_t                 sec_rsp_i,

    output logic   dump_valid_o,
    input  logic   dump_ready_i,
    output dump_t  dump_o,
    output logic   meas_valid_o,
    input  logic   meas_ready_i,
    output meas_t  meas_o,
    output logic   loss_valid_o,
    input  logic   loss_ready_i,
    output loss_t  loss_o,
    output logic   event_valid_o,
    input  logic   event_ready_i,
    output event_t event_o,
    output logic   late_start_o,

    output chan_status_t [CONTEXTS-1:0] status_o
);

  localparam int unsigned CHANNEL_BASE = SLICE_INDEX * CONTEXTS;
  localparam int unsigned DUMP_FIFO_DEPTH = 16;
  localparam int unsigned MEAS_FIFO_DEPTH = 13;
  localparam int unsigned EVENT_FIFO_DEPTH = 2;
  localparam int unsigned START_POS = 2;
  localparam int unsigned LOSS_COUNT_W = 16;

  // Channel control
  logic       [                  CONTEXTS-1:0] armed_q;
  logic       [                  CONTEXTS-1:0] active_q;
  logic       [                  CONTEXTS-1:0] init_done_q;
  logic       [                     GEN_W-1:0] gen_q                [CONTEXTS];
  logic       [                     TAG_W-1:0] tag_q                [CONTEXTS];
  logic       [                  CONTEXTS-1:0] band_q;
  logic       [                           1:0] boc_q                [CONTEXTS];
  logic       [                  CONTEXTS-1:0] sec_enable_q;
  logic       [                    CHIP_W-1:0] length_m1_q          [CONTEXTS];
  logic       [                  CONTEXTS-1:0] lost_q;
  logic       [                  CONTEXTS-1:0] dump_loss_q;

  // Windows and refills
  logic       [                           1:0] need_q               [CONTEXTS];
  logic       [                  CONTEXTS-1:0] outstanding_q;
  logic       [                           1:0] loaded_q             [CONTEXTS];
  logic       [              WINDOW_CHIPS-1:0] window_q             [CONTEXTS];

  // Pending sets
  logic       [                  CONTEXTS-1:0] update_q;
  update_t                                     update_set_q         [CONTEXTS];
  logic       [                  CONTEXTS-1:0] loop_q;
  logic       [                   PHASE_W-1:0] loop_carrier_q       [CONTEXTS];
  logic       [                   PHASE_W-1:0] loop_code_q          [CONTEXTS];

  // Command decode
  logic                                        cmd_valid_q;
  chan_cmd_t                                   cmd_q;
  logic       [              CMD_NUMBER_W-1:0] cmd_number_q;
  logic                                        cmd_ready;
  logic                                        cmd_accept;
  logic       [                 CONTEXT_W-1:0] cmd_context_q;
  logic                                        cmd_start;
  logic                                        cmd_stop;
  logic                                        cmd_update;
  logic                                        cmd_needs_fetch;
  logic                                        held_valid_q;
  update_t                                     held_q;
  logic       [                 CONTEXT_W-1:0] held_context_q;
  update_t                                     cmd_update_fields;
  logic                                        update_write;
  update_t                                     update_source;
  logic       [                 CONTEXT_W-1:0] update_context;
  logic       [                 CONTEXT_W-1:0] rate_context;
  logic                                        rate_accept;
  logic       [                 CONTEXT_W-1:0] phase_context;
  logic                                        phase_accept;
  logic                                        phase_fetch;

  // Secondary chips
  logic                                        sec_busy;
  logic       [                  CONTEXTS-1:0] sec_outstanding;
  logic       [                  CONTEXTS-1:0] sec_run_ready;
  logic                                        sec_fetch_done;
  logic                                        sec_apply;
  logic       [                           2:0] sec_chips;

  // Context initialisation
  logic                                        stage_valid_q;
  logic       [                 CONTEXT_W-1:0] stage_context_q;
  state_t                                      stage_state_q;
  logic                                        stage_write;

  // Sequencer
  logic                                        sequence_busy_q;
  logic       [                 CONTEXT_W-1:0] sequence_context_q;
  logic       [                   COUNT_W-1:0] token_count_q;
  logic                                        token_epoch_q;
  sample_t    [             NUM_BANDS_MAX-1:0] token_sample_q;
  logic       [            EPOCH_NUMBER_W-1:0] epoch_number_q;

  // Pipeline registers
  logic                                        p1_valid_q;
  logic                                        p1_known_q;
  logic                                        p2_known_q;
  logic       [                 CONTEXT_W-1:0] p1_context_q;
  logic       [                   COUNT_W-1:0] p1_count_q;
  logic                                        p1_epoch_q;
  logic       [            EPOCH_NUMBER_W-1:0] p1_epoch_number_q;
  sample_t                                     p1_sample_q;
  state_t                                      p1_state;
  start_t                                      p1_start;

  logic                                        p2_valid_q;
  logic       [                 CONTEXT_W-1:0] p2_context_q;
  logic       [                   COUNT_W-1:0] p2_count_q;
  logic                                        p2_epoch_q;
  logic       [            EPOCH_NUMBER_W-1:0] p2_epoch_number_q;
  sample_t                                     p2_sample_q;
  state_t                                      p2_state_q;
  logic       [              CMD_NUMBER_W-1:0] p2_number_q;
  logic                                        p2_high_equal_q;
  logic                                        p2_high_greater_q;
  logic                                        p2_low_equal_q;
  logic                                        p2_low_greater_q;

  logic                                        p2_ready;
  logic                                        p2_starting;
  logic                                        p2_late;
  logic                                        p2_running;
  logic                                        p2_write;
  logic                                        p2_wrap;
  logic                                        p2_boundary;
  logic                                        p2_update_apply;
  logic                                        p2_loop_apply;
  logic                                        p2_loop_use;
  logic                                        p2_full;
  logic                                        p2_close;
  logic       [            DUMP_PERIODS_W-1:0] p2_periods_done;
  state_t                                      p2_next;
  dump_head_t                                  p2_head;
  update_t                                     p2_update;
  logic                                        p2_set_carrier;
  logic                                        p2_set_code;
  logic                                        p2_set_spacing;
  logic                                        p2_set_periods;

  logic                                        p3_valid_q;
  logic       [                 CONTEXT_W-1:0] p3_context_q;
  logic       [                     GEN_W-1:0] p3_gen_q;
  sample_t                                     p3_sample_q;
  state_t                                      p3_state_q;
  logic       [                           2:0] p3_sec_chips_q;
  logic                                        p3_close_q;
  logic                                        p3_clear_q;
  dump_head_t                                  p3_head_q;

  logic                                        dump_in_valid;
  logic                                        dump_in_ready;
  dump_t                                       dump_in;
  logic                                        meas_in_valid;
  logic                                        meas_in_ready;
  meas_t                                       meas_in;
  logic                                        event_in_valid;
  logic                                        event_in_ready;
  event_t                                      event_in;
  logic                                        late_start_q;
  logic       [              LOSS_COUNT_W-1:0] meas_loss_count_q;
  logic       [                 CONTEXT_W-1:0] meas_loss_context_q;
  logic       [                     GEN_W-1:0] meas_loss_gen_q;

  // Levels are not needed because every FIFO is pushed only when ready
  logic       [ $clog2(DUMP_FIFO_DEPTH+1)-1:0] unused_dump_level;
  logic       [ $clog2(MEAS_FIFO_DEPTH+1)-1:0] unused_meas_level;
  logic       [$clog2(EVENT_FIFO_DEPTH+1)-1:0] unused_event_level;

  // Datapath handshake
  logic                                        trigger_valid;
  logic       [                 CONTEXT_W-1:0] trigger_context;
  logic                                        trigger_half;
  logic       [                 CONTEXT_W-1:0] window_context;
  logic                                        state_write;
  logic       [                 CONTEXT_W-1:0] state_write_context;
  state_t                                      state_write_data;
  logic                                        close_valid;
  logic       [                 CONTEXT_W-1:0] close_context;
  logic       [                     GEN_W-1:0] close_gen;
  dump_head_t                                  close_head;
  sums_t                                       close_sums;
  logic       [                  CONTEXTS-1:0] alive;
  logic       [                     GEN_W-1:0] gen_list             [CONTEXTS];
  logic                                        refill_issue;
  logic       [                 CONTEXT_W-1:0] refill_issue_context;
  logic                                        refill_issue_half;
  logic                                        refill_match;
  logic                                        loss_any_dump;
  logic       [                 CONTEXT_W-1:0] loss_dump_context;
  logic                                        loss_take_dump;
  logic                                        loss_take_meas;
  logic                                        meas_lost;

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

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      cmd_q <= cmd_i;
      cmd_number_q <= cmd_number_i;
      cmd_context_q <= CONTEXT_W'(cmd_i.channel - CHANNEL_W'(CHANNEL_BASE));
    end
  end

  assign cmd_ready_o = !cmd_valid_q;

  // Decode the channel command
  assign cmd_needs_fetch = (cmd_q.op == CHAN_OP_START) ? cmd_q.sec_enable :
      (cmd_q.op == CHAN_OP_UPDATE) && cmd_q.mask.sec_index &&
      (armed_q[cmd_context_q] || active_q[cmd_context_q]);

  always_comb begin
    cmd_ready = !sec_busy;
    if (cmd_q.op == CHAN_OP_START && stage_valid_q) begin
      cmd_ready = 1'b0;
    end
    if (cmd_needs_fetch && sec_outstanding[cmd_context_q]) begin
      cmd_ready = 1'b0;
    end
  end

  assign cmd_accept = cmd_valid_q && cmd_ready;
  assign cmd_start = cmd_accept && cmd_q.op == CHAN_OP_START;
  assign cmd_stop = cmd_accept && cmd_q.op == CHAN_OP_STOP;
  assign cmd_update = cmd_accept && cmd_q.op == CHAN_OP_UPDATE &&
      (armed_q[cmd_context_q] || active_q[cmd_context_q]);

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

  // An invalid sample arrives as zero and is correlated like any other
  logic unused_token_gap;
  assign unused_token_gap = token_i.gap;

  // Loop settings concern az_loop only, which sees them through the update tag
  logic unused_loop_fields;
  assign unused_loop_fields = cmd_q.loop_enable ^ cmd_q.mask.loop;

  // Accept loop rates and secondary phases
  assign rate_context = CONTEXT_W'(rate_i.channel - CHANNEL_W'(CHANNEL_BASE));
  assign rate_accept = rate_valid_i && rate_i.gen == gen_q[rate_context] &&
      (armed_q[rate_context] || active_q[rate_context]);

  assign phase_context = CONTEXT_W'(phase_i.channel - CHANNEL_W'(CHANNEL_BASE));
  assign phase_ready_o = !sec_busy && !cmd_valid_q && !sec_outstanding[phase_context];
  assign phase_accept = phase_valid_i && phase_ready_o;
  assign phase_fetch = phase_accept && phase_i.gen == gen_q[phase_context] &&
      (armed_q[phase_context] || active_q[phase_context]);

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
      .fetch_context_i  (cmd_valid_q ? cmd_context_q : phase_context),
      .fetch_index_i    (cmd_valid_q ? cmd_q.sec_index : phase_i.sec_index),
      .busy_o           (sec_busy),
      .outstanding_o    (sec_outstanding),
      .run_ready_o      (sec_run_ready),
      .fetch_done_o     (sec_fetch_done),
      .p2_write_i       (p2_write),
      .p2_context_i     (p2_context_q),
      .p2_boundary_i    (p2_boundary),
      .p2_wrap_i        (p2_wrap),
      .p2_apply_o       (sec_apply),
      .p2_chips_o       (sec_chips),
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
  assign stage_write = stage_valid_q && !state_write;

  // Run the contexts of a slot in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_busy_q <= 1'b0;
      sequence_context_q <= '0;
    end else if (token_valid_i && token_i.present) begin
      sequence_busy_q <= 1'b1;
      sequence_context_q <= '0;
    end else if (sequence_busy_q) begin
      if (sequence_context_q == CONTEXT_W'(CONTEXTS - 1)) begin
        sequence_busy_q <= 1'b0;
      end else begin
        sequence_context_q <= sequence_context_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_valid_i && token_i.present) begin
      token_count_q  <= token_i.count;
      token_epoch_q  <= token_i.epoch;
      token_sample_q <= token_i.sample;
      epoch_number_q <= epoch_number_i;
    end
  end

  // Read the context
  az_ram_1r1w #(
      .WIDTH($bits(start_t)),
      .DEPTH(CONTEXTS)
  ) u_start_ram (
      .clk_i  (clk_i),
      .we_i   (cmd_start),
      .waddr_i(cmd_context_q),
      .wdata_i({cmd_q.start_count, cmd_number_q}),
      .re_i   (sequence_busy_q),
      .raddr_i(sequence_context_q),
      .rdata_o(p1_start)
  );

  az_ram_1r1w #(
      .WIDTH($bits(state_t)),
      .DEPTH(CONTEXTS)
  ) u_state_ram (
      .clk_i  (clk_i),
      .we_i   (state_write || stage_write),
      .waddr_i(state_write ? state_write_context : stage_context_q),
      .wdata_i(state_write ? state_write_data : stage_state_q),
      .re_i   (sequence_busy_q),
      .raddr_i(sequence_context_q),
      .rdata_o(p1_state)
  );

  // A start written in the cycle of a read, or in the next one, is missing from that read while
  // its armed flag is already seen at the decision, so such a read decides nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p1_known_q <= 1'b0;
      p2_known_q <= 1'b0;
    end else begin
      p1_valid_q <= sequence_busy_q;
      p2_valid_q <= p1_valid_q;
      p1_known_q <= !(cmd_start && cmd_context_q == sequence_context_q);
      p2_known_q <= p1_known_q && !(cmd_start && cmd_context_q == p1_context_q);
    end
  end

  always_ff @(posedge clk_i) begin
    p1_context_q <= sequence_context_q;
    p1_count_q <= token_count_q;
    p1_epoch_q <= token_epoch_q;
    p1_epoch_number_q <= epoch_number_q;
    p1_sample_q <= token_sample_q[(NUM_BANDS>1)?band_q[sequence_context_q] : 1'b0];
  end

  // Compare the start sample in halves
  always_ff @(posedge clk_i) begin
    p2_context_q <= p1_context_q;
    p2_count_q <= p1_count_q;
    p2_epoch_q <= p1_epoch_q;
    p2_epoch_number_q <= p1_epoch_number_q;
    p2_sample_q <= p1_sample_q;
    p2_state_q <= p1_state;
    p2_number_q <= p1_start.number;
    p2_high_equal_q <= p1_count_q[63:32] == p1_start.count[63:32];
    p2_high_greater_q <= p1_count_q[63:32] > p1_start.count[63:32];
    p2_low_equal_q <= p1_count_q[31:0] == p1_start.count[31:0];
    p2_low_greater_q <= p1_count_q[31:0] > p1_start.count[31:0];
  end

  // Decide start, late start and boundary
  assign p2_ready = init_done_q[p2_context_q] && loaded_q[p2_context_q] == 2'b11 &&
      sec_run_ready[p2_context_q];

  always_comb begin
    logic count_equal;
    logic count_greater;
    count_equal = p2_high_equal_q && p2_low_equal_q;
    count_greater = p2_high_greater_q || (p2_high_equal_q && p2_low_greater_q);
    p2_starting = p2_valid_q && p2_known_q && armed_q[p2_context_q] && count_equal && p2_ready;
    p2_late = p2_valid_q && p2_known_q && armed_q[p2_context_q] && event_in_ready &&
        (count_greater || (count_equal && !p2_ready));
  end

  assign p2_running = p2_valid_q && active_q[p2_context_q];
  assign p2_write = p2_starting || p2_running;
  assign p2_wrap = p2_running && p2_state_q.wrapped;
  assign p2_boundary = p2_wrap || (p2_starting && p2_state_q.chip == '0);
  assign p2_update_apply = p2_boundary && update_q[p2_context_q];
  assign p2_loop_apply = p2_boundary && loop_q[p2_context_q];

  // A command at the same boundary discards the loop's rates
  assign p2_loop_use = p2_loop_apply && !p2_update_apply;
  assign p2_update = update_set_q[p2_context_q];
  assign p2_set_carrier = p2_update_apply && p2_update.carrier_rate_set;
  assign p2_set_code = p2_update_apply && p2_update.code_rate_set;
  assign p2_set_spacing = p2_update_apply && p2_update.spacing_set;
  assign p2_set_periods = p2_update_apply && p2_update.dump_periods_set;

  // Close the dump
  always_comb begin
    state_t state;
    logic   forced;
    state = p2_state_q;
    forced = p2_update_apply || sec_apply;
    p2_full = !state.first_dump && ({1'b0, state.periods} + 1'b1 >= {1'b0, state.dump_periods});
    p2_close = p2_wrap && (state.first_dump || p2_full || forced);
    p2_periods_done = state.first_dump ? state.periods : state.periods + 1'b1;

    p2_head.seq = state.seq;
    p2_head.tag = tag_q[p2_context_q];
    p2_head.periods = p2_periods_done;
    p2_head.short_dump = !p2_full;
    p2_head.long_dump = state.samples > SAMPLES_W'(DUMP_MAX_SAMPLES);
    p2_head.boundary_count = p2_count_q;

    p2_next = state;
    if (p2_set_carrier) begin
      p2_next.carrier_rate = p2_update.carrier_rate;
    end else if (p2_loop_use) begin
      p2_next.carrier_rate = loop_carrier_q[p2_context_q];
    end
    if (p2_set_code) begin
      p2_next.code_rate = p2_update.code_rate;
    end else if (p2_loop_use) begin
      p2_next.code_rate = loop_code_q[p2_context_q];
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

  // Latch the measurement of an epoch sample
  assign meas_in_valid = p2_write && p2_epoch_q;
  assign meas_in = '{
          channel: channel_of(p2_context_q),
          gen: gen_q[p2_context_q],
          epoch_number: p2_epoch_number_q,
          period_count: p2_state_q.period_count,
          chip: p2_state_q.chip,
          code_fraction: p2_state_q.code_fraction,
          carrier_phase: p2_state_q.carrier_phase,
          carrier_cycles: p2_state_q.carrier_cycles,
          carrier_rate: p2_state_q.carrier_rate,
          code_rate: p2_state_q.code_rate
      };

  // Report a late start
  assign event_in_valid = p2_late;
  assign event_in = '{
          event_type: EV_LATE_START,
          channel: channel_of(p2_context_q),
          word1: {p2_number_q, 12'd0, gen_q[p2_context_q]},
          words23: p2_count_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_start_q <= 1'b0;
    end else begin
      late_start_q <= p2_late;
    end
  end

  assign late_start_o = late_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_write;
    end
  end

  always_ff @(posedge clk_i) begin
    p3_context_q <= p2_context_q;
    p3_gen_q <= gen_q[p2_context_q];
    p3_sample_q <= p2_sample_q;
    p3_state_q <= p2_next;
    p3_sec_chips_q <= sec_chips;
    p3_close_q <= p2_close;
    p3_clear_q <= p2_close || p2_starting;
    p3_head_q <= p2_head;
  end

  // Correlate and accumulate
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      alive[c] = active_q[c];
      gen_list[c] = gen_q[c];
    end
  end

  az_corr_datapath #(
      .CONTEXTS(CONTEXTS)
  ) u_datapath (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .alive_i              (alive),
      .gen_i                (gen_list),
      .p3_valid_i           (p3_valid_q),
      .p3_context_i         (p3_context_q),
      .p3_gen_i             (p3_gen_q),
      .p3_sample_i          (p3_sample_q),
      .p3_state_i           (p3_state_q),
      .p3_sec_chips_i       (p3_sec_chips_q),
      .p3_close_i           (p3_close_q),
      .p3_clear_i           (p3_clear_q),
      .p3_head_i            (p3_head_q),
      .p3_boc_i             (boc_q[p3_context_q]),
      .p3_sec_enable_i      (sec_enable_q[p3_context_q]),
      .p3_length_m1_i       (length_m1_q[p3_context_q]),
      .window_context_o     (window_context),
      .window_i             (window_q[window_context]),
      .loaded_i             (loaded_q[window_context]),
      .trigger_valid_o      (trigger_valid),
      .trigger_context_o    (trigger_context),
      .trigger_half_o       (trigger_half),
      .state_write_o        (state_write),
      .state_write_context_o(state_write_context),
      .state_write_data_o   (state_write_data),
      .close_valid_o        (close_valid),
      .close_context_o      (close_context),
      .close_gen_o          (close_gen),
      .close_head_o         (close_head),
      .close_sums_o         (close_sums)
  );

  // Queue the closed dump
  assign dump_in_valid = close_valid;
  assign dump_in = '{
          channel: channel_of(close_context),
          gen: close_gen,
          seq: close_head.seq,
          tag: close_head.tag,
          periods: close_head.periods,
          flags: '{
              short_dump: close_head.short_dump,
              long_dump: close_head.long_dump,
              lost_before: lost_q[close_context]
          },
          boundary_count: close_head.boundary_count,
          sums: close_sums
      };

  az_fifo_ram #(
      .WIDTH($bits(dump_t)),
      .DEPTH(DUMP_FIFO_DEPTH)
  ) u_dump_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dump_in_valid),
      .in_ready_o (dump_in_ready),
      .in_data_i  (dump_in),
      .out_valid_o(dump_valid_o),
      .out_ready_i(dump_ready_i),
      .out_data_o (dump_o),
      .level_o    (unused_dump_level)
  );

  az_fifo #(
      .WIDTH($bits(meas_t)),
      .DEPTH(MEAS_FIFO_DEPTH)
  ) u_meas_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (meas_in_valid),
      .in_ready_o (meas_in_ready),
      .in_data_i  (meas_in),
      .out_valid_o(meas_valid_o),
      .out_ready_i(meas_ready_i),
      .out_data_o (meas_o),
      .level_o    (unused_meas_level)
  );

  az_fifo #(
      .WIDTH($bits(event_t)),
      .DEPTH(EVENT_FIFO_DEPTH)
  ) u_event_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (event_in_valid),
      .in_ready_o (event_in_ready),
      .in_data_i  (event_in),
      .out_valid_o(event_valid_o),
      .out_ready_i(event_ready_i),
      .out_data_o (event_o),
      .level_o    (unused_event_level)
  );

  // Request refills
  az_corr_refill #(
      .SLICE_INDEX(SLICE_INDEX),
      .CONTEXTS   (CONTEXTS)
  ) u_refill (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .need_i            (need_q),
      .outstanding_i     (outstanding_q),
      .gen_i             (gen_list),
      .issue_o           (refill_issue),
      .issue_context_o   (refill_issue_context),
      .issue_half_o      (refill_issue_half),
      .refill_req_valid_o(refill_req_valid_o),
      .refill_req_o      (refill_req_o),
      .refill_req_ready_i(refill_req_ready_i)
  );

  // Track contexts, windows and pending sets
  assign refill_match = refill_rsp_i.gen == gen_q[refill_rsp_context_i] &&
      (armed_q[refill_rsp_context_i] || active_q[refill_rsp_context_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
      active_q <= '0;
      init_done_q <= '0;
      outstanding_q <= '0;
      update_q <= '0;
      loop_q <= '0;
      lost_q <= '0;
      dump_loss_q <= '0;
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        gen_q[c] <= '0;
        tag_q[c] <= '0;
        need_q[c] <= '0;
        loaded_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        // Start, give up or apply at a boundary
        if (p2_context_q == CONTEXT_W'(c)) begin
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

        // Free a half and request its refill
        if (trigger_valid && trigger_context == CONTEXT_W'(c)) begin
          need_q[c][trigger_half]   <= 1'b1;
          loaded_q[c][trigger_half] <= 1'b0;
        end
        if (refill_issue && refill_issue_context == CONTEXT_W'(c)) begin
          need_q[c][refill_issue_half] <= 1'b0;
          outstanding_q[c] <= 1'b1;
        end
        if (refill_rsp_valid_i && refill_rsp_context_i == CONTEXT_W'(c)) begin
          outstanding_q[c] <= 1'b0;
          if (refill_match) begin
            loaded_q[c][refill_rsp_i.half] <= 1'b1;
          end
        end

        // Mark a lost dump for the next record and the loss report
        if (loss_take_dump && loss_dump_context == CONTEXT_W'(c)) begin
          dump_loss_q[c] <= 1'b0;
        end
        if (dump_in_valid && close_context == CONTEXT_W'(c)) begin
          if (close_gen == gen_q[c]) begin
            lost_q[c] <= !dump_in_ready;
          end
          if (!dump_in_ready) begin
            dump_loss_q[c] <= 1'b1;
          end
        end

        // Write the pending sets
        if (update_write && update_context == CONTEXT_W'(c)) begin
          update_q[c] <= 1'b1;
        end
        if (rate_accept && rate_context == CONTEXT_W'(c)) begin
          loop_q[c] <= 1'b1;
        end

        if (stage_write && stage_context_q == CONTEXT_W'(c)) begin
          init_done_q[c] <= 1'b1;
        end

        // Commands win over the pipeline
        if (cmd_start && cmd_context_q == CONTEXT_W'(c)) begin
          armed_q[c] <= 1'b1;
          active_q[c] <= 1'b0;
          init_done_q[c] <= 1'b0;
          gen_q[c] <= cmd_q.gen;
          tag_q[c] <= '0;
          need_q[c] <= 2'b11;
          loaded_q[c] <= 2'b00;
          update_q[c] <= 1'b0;
          loop_q[c] <= 1'b0;
          lost_q[c] <= 1'b0;
        end
        if (cmd_stop && cmd_context_q == CONTEXT_W'(c)) begin
          armed_q[c]  <= 1'b0;
          active_q[c] <= 1'b0;
          need_q[c]   <= 2'b00;
          loaded_q[c] <= 2'b00;
          update_q[c] <= 1'b0;
          loop_q[c]   <= 1'b0;
        end
      end
    end
  end

  // Store channel settings, window chips and pending values
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      if (refill_rsp_valid_i && refill_match && refill_rsp_context_i == CONTEXT_W'(c)) begin
        window_q[c][refill_rsp_i.half*HALF_CHIPS+:HALF_CHIPS] <= refill_rsp_i.chips;
      end

      // A write in the cycle of the apply stays pending with only its own fields
      if (update_write && update_context == CONTEXT_W'(c)) begin
        if (!update_q[c] || (p2_write && p2_update_apply && p2_context_q == CONTEXT_W'(c))) begin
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

      if (rate_accept && rate_context == CONTEXT_W'(c)) begin
        loop_carrier_q[c] <= rate_i.carrier_rate;
        loop_code_q[c] <= rate_i.code_rate;
      end

      if (cmd_start && cmd_context_q == CONTEXT_W'(c)) begin
        band_q[c] <= cmd_q.band;
        boc_q[c] <= cmd_q.boc;
        sec_enable_q[c] <= cmd_q.sec_enable;
        length_m1_q[c] <= cmd_q.length - 1'b1;
      end
    end
  end

  // Count measurements lost to a full FIFO
  assign meas_lost = meas_in_valid && !meas_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_loss_count_q <= '0;
    end else if (meas_lost && !loss_take_meas) begin
      if (meas_loss_count_q != '1) begin
        meas_loss_count_q <= meas_loss_count_q + 1'b1;
      end
    end else if (loss_take_meas && !meas_lost) begin
      meas_loss_count_q <= meas_loss_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meas_lost) begin
      meas_loss_context_q <= p2_context_q;
      meas_loss_gen_q <= gen_q[p2_context_q];
    end
  end

  // Report losses, dumps first
  az_corr_rr #(
      .COUNT(CONTEXTS)
  ) u_loss_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(dump_loss_q),
      .take_i   (loss_take_dump),
      .any_o    (loss_any_dump),
      .index_o  (loss_dump_context)
  );

  assign loss_valid_o   = loss_any_dump || meas_loss_count_q != '0;
  assign loss_take_dump = loss_ready_i && loss_any_dump;
  assign loss_take_meas = loss_ready_i && !loss_any_dump && meas_loss_count_q != '0;

  always_comb begin
    if (loss_any_dump) begin
      loss_o = '{
          kind: LOSS_DUMP,
          channel: channel_of(loss_dump_context),
          gen: gen_q[loss_dump_context]
      };
    end else begin
      loss_o = '{
          kind: LOSS_MEAS,
          channel: channel_of(meas_loss_context_q),
          gen: meas_loss_gen_q
      };
    end
  end

  // Show the channel status
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      status_o[c] = '{active: armed_q[c] || active_q[c], gen: gen_q[c], tag: tag_q[c]};
    end
  end

  // Check the rotation and the refill rules
  `AZ_ASSERT(
      token_after_rotation, clk_i, rst_ni,
      token_valid_i && token_i.present |-> !sequence_busy_q || sequence_context_q == CONTEXT_W'(CONTEXTS - 1))

  `AZ_ASSERT(
      contexts_in_order, clk_i, rst_ni,
      sequence_busy_q && sequence_context_q != CONTEXT_W'(CONTEXTS - 1) |=> sequence_busy_q && sequence_context_q == $past
      (sequence_context_q) + 1'b1)

  `AZ_ASSERT(context_in_range, clk_i, rst_ni, 32'(sequence_context_q) < CONTEXTS)

  `AZ_ASSERT(refill_one_outstanding, clk_i, rst_ni,
             refill_issue |-> !outstanding_q[refill_issue_context])

  `AZ_ASSERT(refill_response_expected, clk_i, rst_ni,
             refill_rsp_valid_i |-> outstanding_q[refill_rsp_context_i])

  `AZ_ASSERT(refill_before_next_free, clk_i, rst_ni,
             trigger_valid |-> need_q[trigger_context] == 2'b00 && !outstanding_q[trigger_context])

  `AZ_ASSERT(start_is_idle, clk_i, rst_ni,
             cmd_start |-> !armed_q[cmd_context_q] && !active_q[cmd_context_q])

  `AZ_ASSERT(command_in_slice, clk_i, rst_ni, cmd_valid_q |-> 32'(cmd_context_q) < CONTEXTS)

  `AZ_ASSERT(command_context_kept, clk_i, rst_ni, cmd_valid_q |-> cmd_q.channel == channel_of(
                                                  cmd_context_q))

  `AZ_ASSERT(command_held, clk_i, rst_ni, cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable
                                          (cmd_i))

  `AZ_ASSERT(phase_held, clk_i, rst_ni,
             phase_valid_i && !phase_ready_o |=> phase_valid_i && $stable(phase_i))

  `AZ_ASSERT(refill_routed, clk_i, rst_ni,
             refill_rsp_valid_i |-> refill_rsp_i.channel == channel_of(refill_rsp_context_i))

  `AZ_ASSERT(armed_or_active, clk_i, rst_ni, (armed_q & active_q) == '0)

`ifndef SYNTHESIS
  // Measure how long a running context waits for its refill
  int unsigned refill_age_q[CONTEXTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        refill_age_q[c] <= 0;
      end
    end else begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        if (!active_q[c] || (need_q[c] == 2'b00 && !outstanding_q[c])) begin
          refill_age_q[c] <= 0;
        end else begin
          refill_age_q[c] <= refill_age_q[c] + 1;
        end
      end
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : gen_deadline
    `AZ_ASSERT(refill_deadline, clk_i, rst_ni, refill_age_q[c] < REFILL_DEADLINE)
  end
`endif

  `AZ_COVER(dump_lost, clk_i, rst_ni, dump_in_valid && !dump_in_ready)

  `AZ_COVER(late_start, clk_i, rst_ni, p2_late)

  `AZ_COVER(update_meets_apply, clk_i, rst_ni,
            update_write && p2_write && p2_update_apply && update_context == p2_context_q)

endmodule
