// Correlator slice

`include "az_assert.svh"

module az_corr_slice
  import az_pkg::*;
  import az_corr_pkg::*;
#(
    parameter int unsigned SLICE_INDEX = 0,
    parameter int unsigned CONTEXTS = 13,
    parameter int unsigned NUM_BANDS = 3,
    parameter int unsigned MEAS_LOSS_COUNT_W = 16,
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

    output logic                               refill_req_valid_o,
    output refill_req_t                        refill_req_o,
    input  logic                               refill_req_ready_i,
    input  logic                               refill_rsp_valid_i,
    input  logic        [       CONTEXT_W-1:0] refill_rsp_context_i,
    input  refill_rsp_t                        refill_rsp_i,
    output logic                               refill_done_o,
    output logic        [REFILL_LATENCY_W-1:0] refill_cycles_o,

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
  localparam int unsigned CONTEXT_ENTRIES = context_entries(CONTEXTS);

  // Context settings
  logic       [           CONTEXT_ENTRIES-1:0] armed;
  logic       [           CONTEXT_ENTRIES-1:0] active;
  logic       [                     GEN_W-1:0] gen                  [CONTEXT_ENTRIES];
  logic       [                    BAND_W-1:0] band                 [CONTEXT_ENTRIES];
  logic       [                           1:0] boc                  [CONTEXT_ENTRIES];
  logic       [           CONTEXT_ENTRIES-1:0] sec_enable;
  logic       [                    CHIP_W-1:0] length_m1            [CONTEXT_ENTRIES];
  logic                                        cmd_start;
  logic                                        cmd_stop;
  logic       [                 CONTEXT_W-1:0] cmd_context;
  logic       [           CONTEXT_ENTRIES-1:0] lost_q;
  logic       [              LOSS_COUNT_W-1:0] dump_loss_count_q    [CONTEXT_ENTRIES];
  logic       [                     GEN_W-1:0] dump_loss_gen_q      [CONTEXT_ENTRIES];
  logic       [                  CONTEXTS-1:0] dump_loss_waiting;

  // Windows and refills
  logic       [                           1:0] need_q               [CONTEXT_ENTRIES];
  logic       [                  CONTEXTS-1:0] outstanding_q;
  logic       [                           1:0] loaded_q             [CONTEXT_ENTRIES];
  logic       [           CONTEXT_ENTRIES-1:0] windows_loaded;
  logic       [              WINDOW_CHIPS-1:0] window_q             [CONTEXT_ENTRIES];

  // Context initialisation
  logic                                        stage_write;
  logic       [                 CONTEXT_W-1:0] stage_context;
  state_t                                      stage_state;

  // Sequencer
  logic                                        sequence_busy_q;
  logic       [                 CONTEXT_W-1:0] sequence_context_q;
  logic       [                   COUNT_W-1:0] token_count_q;
  logic                                        token_epoch_q;
  sample_t    [             NUM_BANDS_MAX-1:0] token_sample_q;
  sample_t    [             (1 << BAND_W)-1:0] band_sample;
  logic       [            EPOCH_NUMBER_W-1:0] epoch_number_q;

  // Pipeline registers
  logic                                        p1_valid_q;
  logic       [                 CONTEXT_W-1:0] p1_context_q;
  logic       [                   COUNT_W-1:0] p1_count_q;
  logic                                        p1_epoch_q;
  logic       [            EPOCH_NUMBER_W-1:0] p1_epoch_number_q;
  sample_t                                     p1_sample_q;
  state_t                                      p1_state;

  logic                                        p2_valid_q;
  logic       [                 CONTEXT_W-1:0] p2_context_q;
  logic       [                   COUNT_W-1:0] p2_count_q;
  logic                                        p2_epoch_q;
  logic       [            EPOCH_NUMBER_W-1:0] p2_epoch_number_q;
  sample_t                                     p2_sample_q;
  state_t                                      p2_state_q;
  logic                                        p2_write;
  logic                                        p2_starting;
  logic                                        p2_close;
  state_t                                      p2_next;
  dump_head_t                                  p2_head;
  logic       [                           2:0] p2_sec_chips;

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
  logic       [         MEAS_LOSS_COUNT_W-1:0] meas_loss_count_q;
  logic                                        meas_loss_overflow_q;
  logic                                        meas_loss_any;
  logic       [                 CHANNEL_W-1:0] meas_loss_channel_q;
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
  logic                                        refill_issue;
  logic       [                 CONTEXT_W-1:0] refill_issue_context;
  logic                                        refill_issue_half;
  logic                                        refill_match;
  logic                                        loss_any_dump;
  logic       [                 CONTEXT_W-1:0] loss_dump_context;
  logic                                        loss_take_dump;
  logic                                        loss_take_meas;
  logic                                        meas_lost;
  logic                                        dump_dropped;

  function automatic logic [CHANNEL_W-1:0] channel_of(logic [CONTEXT_W-1:0] context_index);
    return CHANNEL_W'(CHANNEL_BASE) + CHANNEL_W'(context_index);
  endfunction

  // Take commands, pending changes and the start and boundary decisions
  az_corr_control #(
      .SLICE_INDEX(SLICE_INDEX),
      .CONTEXTS   (CONTEXTS)
  ) u_control (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_i             (cmd_i),
      .cmd_number_i      (cmd_number_i),
      .cmd_ready_o       (cmd_ready_o),
      .rate_valid_i      (rate_valid_i),
      .rate_i            (rate_i),
      .phase_valid_i     (phase_valid_i),
      .phase_i           (phase_i),
      .phase_ready_o     (phase_ready_o),
      .sec_req_valid_o   (sec_req_valid_o),
      .sec_req_o         (sec_req_o),
      .sec_req_ready_i   (sec_req_ready_i),
      .sec_rsp_valid_i   (sec_rsp_valid_i),
      .sec_rsp_context_i (sec_rsp_context_i),
      .sec_rsp_i         (sec_rsp_i),
      .start_o           (cmd_start),
      .stop_o            (cmd_stop),
      .command_context_o (cmd_context),
      .state_write_i     (state_write),
      .stage_write_o     (stage_write),
      .stage_context_o   (stage_context),
      .stage_state_o     (stage_state),
      .slot_start_i      (token_valid_i && token_i.present),
      .sequence_busy_i   (sequence_busy_q),
      .sequence_context_i(sequence_context_q),
      .p1_valid_i        (p1_valid_q),
      .p1_context_i      (p1_context_q),
      .p1_count_i        (p1_count_q),
      .p2_valid_i        (p2_valid_q),
      .p2_context_i      (p2_context_q),
      .p2_count_i        (p2_count_q),
      .p2_state_i        (p2_state_q),
      .windows_loaded_i  (windows_loaded),
      .p2_write_o        (p2_write),
      .p2_starting_o     (p2_starting),
      .p2_close_o        (p2_close),
      .p2_next_o         (p2_next),
      .p2_head_o         (p2_head),
      .p2_sec_chips_o    (p2_sec_chips),
      .event_valid_o     (event_in_valid),
      .event_ready_i     (event_in_ready),
      .event_o           (event_in),
      .late_start_o      (late_start_o),
      .armed_o           (armed),
      .active_o          (active),
      .gen_o             (gen),
      .band_o            (band),
      .boc_o             (boc),
      .sec_enable_o      (sec_enable),
      .length_m1_o       (length_m1),
      .status_o          (status_o)
  );

  // An invalid sample arrives as zero and is correlated like any other
  logic unused_token_gap;
  assign unused_token_gap = token_i.gap;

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
      .WIDTH($bits(state_t)),
      .DEPTH(CONTEXTS)
  ) u_state_ram (
      .clk_i  (clk_i),
      .we_i   (state_write || stage_write),
      .waddr_i(state_write ? state_write_context : stage_context),
      .wdata_i(state_write ? state_write_data : stage_state),
      .re_i   (sequence_busy_q),
      .raddr_i(sequence_context_q),
      .rdata_o(p1_state)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= sequence_busy_q;
      p2_valid_q <= p1_valid_q;
    end
  end

  // Give every band code a sample, zero for a band that the build lacks
  always_comb begin
    band_sample = '0;
    for (int b = 0; b < int'(NUM_BANDS); b++) begin
      band_sample[b] = token_sample_q[b];
    end
  end

  always_ff @(posedge clk_i) begin
    p1_context_q <= sequence_context_q;
    p1_count_q <= token_count_q;
    p1_epoch_q <= token_epoch_q;
    p1_epoch_number_q <= epoch_number_q;
    p1_sample_q <= band_sample[band[sequence_context_q]];
  end

  always_ff @(posedge clk_i) begin
    p2_context_q <= p1_context_q;
    p2_count_q <= p1_count_q;
    p2_epoch_q <= p1_epoch_q;
    p2_epoch_number_q <= p1_epoch_number_q;
    p2_sample_q <= p1_sample_q;
    p2_state_q <= p1_state;
  end

  // Latch the measurement of an epoch sample
  assign meas_in_valid = p2_write && p2_epoch_q;
  assign meas_in = '{
          channel: channel_of(p2_context_q),
          gen: gen[p2_context_q],
          epoch_number: p2_epoch_number_q,
          period_count: p2_state_q.period_count,
          chip: p2_state_q.chip,
          code_fraction: p2_state_q.code_fraction,
          carrier_phase: p2_state_q.carrier_phase,
          carrier_cycles: p2_state_q.carrier_cycles,
          carrier_rate: p2_state_q.carrier_rate,
          code_rate: p2_state_q.code_rate
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_write;
    end
  end

  always_ff @(posedge clk_i) begin
    p3_context_q <= p2_context_q;
    p3_gen_q <= gen[p2_context_q];
    p3_sample_q <= p2_sample_q;
    p3_state_q <= p2_next;
    p3_sec_chips_q <= p2_sec_chips;
    p3_close_q <= p2_close;
    p3_clear_q <= p2_close || p2_starting;
    p3_head_q <= p2_head;
  end

  // Correlate and accumulate
  az_corr_datapath #(
      .CONTEXTS(CONTEXTS)
  ) u_datapath (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .alive_i              (active),
      .gen_i                (gen),
      .p3_valid_i           (p3_valid_q),
      .p3_context_i         (p3_context_q),
      .p3_gen_i             (p3_gen_q),
      .p3_sample_i          (p3_sample_q),
      .p3_state_i           (p3_state_q),
      .p3_sec_chips_i       (p3_sec_chips_q),
      .p3_close_i           (p3_close_q),
      .p3_clear_i           (p3_clear_q),
      .p3_head_i            (p3_head_q),
      .p3_boc_i             (boc[p3_context_q]),
      .p3_sec_enable_i      (sec_enable[p3_context_q]),
      .p3_length_m1_i       (length_m1[p3_context_q]),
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
      .gen_i             (gen),
      .issue_o           (refill_issue),
      .issue_context_o   (refill_issue_context),
      .issue_half_o      (refill_issue_half),
      .refill_req_valid_o(refill_req_valid_o),
      .refill_req_o      (refill_req_o),
      .refill_req_ready_i(refill_req_ready_i),
      .response_valid_i  (refill_rsp_valid_i),
      .response_context_i(refill_rsp_context_i),
      .latency_valid_o   (refill_done_o),
      .latency_o         (refill_cycles_o)
  );

  // Track windows, refills and lost dumps
  assign refill_match = refill_rsp_i.gen == gen[refill_rsp_context_i] &&
      (armed[refill_rsp_context_i] || active[refill_rsp_context_i]);

  assign dump_dropped = dump_in_valid && !dump_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      lost_q <= '0;
      for (int unsigned c = 0; c < CONTEXT_ENTRIES; c++) begin
        need_q[c]   <= '0;
        loaded_q[c] <= '0;
        dump_loss_count_q[c] <= '0;
        dump_loss_gen_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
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

        // Mark a lost dump for the next record
        if (dump_in_valid && close_context == CONTEXT_W'(c) && close_gen == gen[c]) begin
          lost_q[c] <= !dump_in_ready;
        end

        // Count the losses that wait for their report. A loss in the report's cycle waits for the
        // next one, and the generation stays that of the first loss, also across a restart.
        if (loss_take_dump && loss_dump_context == CONTEXT_W'(c)) begin
          dump_loss_count_q[c] <= LOSS_COUNT_W'(dump_dropped && close_context == CONTEXT_W'(c));
          dump_loss_gen_q[c]   <= close_gen;
        end else if (dump_dropped && close_context == CONTEXT_W'(c)) begin
          if (dump_loss_count_q[c] == '0) begin
            dump_loss_gen_q[c] <= close_gen;
          end
          if (dump_loss_count_q[c] != '1) begin
            dump_loss_count_q[c] <= dump_loss_count_q[c] + 1'b1;
          end
        end

        // Commands win over the pipeline
        if (cmd_start && cmd_context == CONTEXT_W'(c)) begin
          need_q[c]   <= 2'b11;
          loaded_q[c] <= 2'b00;
          lost_q[c]   <= 1'b0;
        end
        if (cmd_stop && cmd_context == CONTEXT_W'(c)) begin
          need_q[c]   <= 2'b00;
          loaded_q[c] <= 2'b00;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CONTEXT_ENTRIES; c++) begin
      windows_loaded[c] = loaded_q[c] == 2'b11;
    end
  end

  // Store the window chips
  for (genvar c = 0; c < CONTEXT_ENTRIES; c++) begin : gen_window
    if (c < CONTEXTS) begin : gen_context
      always_ff @(posedge clk_i) begin
        if (refill_rsp_valid_i && refill_match && refill_rsp_context_i == CONTEXT_W'(c)) begin
          window_q[c][refill_rsp_i.half*HALF_CHIPS+:HALF_CHIPS] <= refill_rsp_i.chips;
        end
      end
    end else begin : gen_unused
      // Tie the entries past the last context to zero
      assign window_q[c] = '0;
    end
  end

  // Count measurements lost to a full FIFO
  assign meas_lost = meas_in_valid && !meas_in_ready;

  // A loss that finds the count full sets the overflow flag instead. The overflow report then
  // stands for every loss still counted, which saturates the host's counter, so the count restarts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_loss_count_q <= '0;
      meas_loss_overflow_q <= 1'b0;
    end else if (loss_take_meas && meas_loss_overflow_q) begin
      meas_loss_count_q <= MEAS_LOSS_COUNT_W'(meas_lost);
      meas_loss_overflow_q <= 1'b0;
    end else if (meas_lost && !loss_take_meas) begin
      if (meas_loss_count_q != '1) begin
        meas_loss_count_q <= meas_loss_count_q + 1'b1;
      end else begin
        meas_loss_overflow_q <= 1'b1;
      end
    end else if (loss_take_meas && !meas_lost) begin
      meas_loss_count_q <= meas_loss_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meas_lost) begin
      meas_loss_channel_q <= meas_in.channel;
      meas_loss_gen_q <= meas_in.gen;
    end
  end

  // Report losses, dumps first
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      dump_loss_waiting[c] = dump_loss_count_q[c] != '0;
    end
  end

  az_corr_rr #(
      .COUNT(CONTEXTS)
  ) u_loss_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(dump_loss_waiting),
      .take_i   (loss_take_dump),
      .any_o    (loss_any_dump),
      .index_o  (loss_dump_context)
  );

  assign meas_loss_any  = meas_loss_count_q != '0 || meas_loss_overflow_q;
  assign loss_valid_o   = loss_any_dump || meas_loss_any;
  assign loss_take_dump = loss_ready_i && loss_any_dump;
  assign loss_take_meas = loss_ready_i && !loss_any_dump && meas_loss_any;

  always_comb begin
    if (loss_any_dump) begin
      loss_o = '{
          count: dump_loss_count_q[loss_dump_context],
          kind: LOSS_DUMP,
          channel: channel_of(loss_dump_context),
          gen: dump_loss_gen_q[loss_dump_context]
      };
    end else begin
      loss_o = '{
          count: LOSS_COUNT_W'(1),
          kind: meas_loss_overflow_q ? LOSS_MEAS_OVERFLOW : LOSS_MEAS,
          channel: meas_loss_channel_q,
          gen: meas_loss_gen_q
      };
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

  `AZ_ASSERT(band_in_build, clk_i, rst_ni,
             sequence_busy_q && (armed[sequence_context_q] || active[sequence_context_q])
             |-> 32'(band[sequence_context_q]) < NUM_BANDS)

  `AZ_COVER(band_two_selected, clk_i, rst_ni,
            sequence_busy_q && active[sequence_context_q] && band[sequence_context_q] == BAND_W'(2))

  `AZ_ASSERT(refill_one_outstanding, clk_i, rst_ni,
             refill_issue |-> !outstanding_q[refill_issue_context])

  `AZ_ASSERT(refill_response_expected, clk_i, rst_ni,
             refill_rsp_valid_i |-> outstanding_q[refill_rsp_context_i])

  `AZ_ASSERT(refill_before_next_free, clk_i, rst_ni,
             trigger_valid |-> need_q[trigger_context] == 2'b00 && !outstanding_q[trigger_context])

  `AZ_ASSERT(refill_routed, clk_i, rst_ni,
             refill_rsp_valid_i |-> refill_rsp_i.channel == channel_of(refill_rsp_context_i))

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
        if (!active[c] || (need_q[c] == 2'b00 && !outstanding_q[c])) begin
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

  `AZ_ASSERT(dump_loss_count_has_room, clk_i, rst_ni,
             dump_dropped && !(loss_take_dump && loss_dump_context == close_context) |->
             dump_loss_count_q[close_context] != '1)

  `AZ_COVER(dump_lost, clk_i, rst_ni, dump_dropped)

  `AZ_COVER(dump_losses_reported_together, clk_i, rst_ni,
            loss_take_dump && dump_loss_count_q[loss_dump_context] > LOSS_COUNT_W'(1))

endmodule
