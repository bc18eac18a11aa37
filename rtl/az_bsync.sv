// Bit synchronizer

`include "az_assert.svh"

module az_bsync
  import az_pkg::*;
  import az_bsync_pkg::*;
(
    input logic core_clk_i,
    input logic core_rst_ni,

    input  logic       cmd_valid_i,
    input  bsync_cmd_t cmd_i,
    output logic       cmd_ready_o,
    output logic       slots_full_o,
    output logic       search_busy_o,

    input logic                 late_valid_i,
    input logic [CHANNEL_W-1:0] late_channel_i,
    input logic [    GEN_W-1:0] late_gen_i,

    input  logic  dump_valid_i,
    input  dump_t dump_i,
    output logic  dump_ready_o,

    input logic                  sec_wr_valid_i,
    input logic [           1:0] sec_wr_slot_i,
    input logic [SEC_WORD_W-1:0] sec_wr_word_i,
    input logic [          63:0] sec_wr_data_i,

    output logic             sec_phase_valid_o,
    output sec_phase_write_t sec_phase_o,
    input  logic             sec_phase_ready_i,

    output logic [NUM_CHANNELS-1:0] running_o,
    output logic                    input_lost_o,

    output logic   ev_valid_o,
    output event_t ev_o,
    input  logic   ev_ready_i
);

  localparam int unsigned LEVEL_W = $clog2(INPUT_DEPTH + 1);
  localparam int unsigned BUFFER_ADDR_W = SLOT_W + BUFFER_W;
  localparam logic [COUNT16_W-1:0] BUFFER_FULL = COUNT16_W'(BUFFER_SUMS);

  // Slots
  logic        [  BSYNC_SLOTS-1:0] busy_q;
  logic        [  BSYNC_SLOTS-1:0] live_q;
  logic        [  BSYNC_SLOTS-1:0] scale_ready_q;
  logic        [  BSYNC_SLOTS-1:0] inflight_q;
  logic        [  BSYNC_SLOTS-1:0] gap_q;
  status_e                         status_q      [BSYNC_SLOTS];
  logic        [    CHANNEL_W-1:0] channel_q     [BSYNC_SLOTS];
  logic        [        GEN_W-1:0] gen_q         [BSYNC_SLOTS];
  logic                            tint3_q       [BSYNC_SLOTS];
  logic        [      ALIGN_W-1:0] ppb_q         [BSYNC_SLOTS];
  logic        [     MARGIN_W-1:0] margin_q      [BSYNC_SLOTS];
  logic        [    COUNT16_W-1:0] min_q         [BSYNC_SLOTS];
  logic        [       HEAD_W-1:0] head_q        [BSYNC_SLOTS];
  logic        [    COUNT16_W-1:0] max_q         [BSYNC_SLOTS];
  logic        [      COUNT_W-1:0] after_q       [BSYNC_SLOTS];
  follow_e                         follow_q      [BSYNC_SLOTS];
  logic        [        SEQ_W-1:0] expect_q      [BSYNC_SLOTS];
  logic        [        SEQ_W-1:0] first_seq_q   [BSYNC_SLOTS];
  logic signed [          X_W-1:0] partial_q     [BSYNC_SLOTS];
  logic        [              1:0] pcount_q      [BSYNC_SLOTS];
  logic        [    COUNT16_W-1:0] written_q     [BSYNC_SLOTS];
  logic        [      TOTAL_W-1:0] total_q       [BSYNC_SLOTS];
  logic        [    COUNT16_W-1:0] taken_q       [BSYNC_SLOTS];
  logic        [      ALIGN_W-1:0] phase_q       [BSYNC_SLOTS];
  logic        [      ALIGN_W-1:0] edge_q        [BSYNC_SLOTS];
  logic        [REPORTED_BITS-1:0] signs_q       [BSYNC_SLOTS];

  // Accept a transfer only once out of reset
  logic                            ready_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign cmd_ready_o  = ready_q;
  assign dump_ready_o = ready_q;

  // Register every dump
  logic        in_valid_q;
  bsync_dump_t in_dump_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= dump_valid_i && dump_ready_o;
    end
  end

  always_ff @(posedge core_clk_i) begin
    in_dump_q.channel <= dump_i.channel;
    in_dump_q.gen <= dump_i.gen;
    in_dump_q.seq <= dump_i.seq;
    in_dump_q.boundary <= dump_i.boundary_count;
    in_dump_q.prompt <= dump_i.sums[TAP_PROMPT].i;
  end

  // Queue the dumps that a slot or the search follows
  logic                          search_busy;
  logic                          search_live;
  logic        [  CHANNEL_W-1:0] search_channel;
  logic        [      GEN_W-1:0] search_gen;
  logic        [BSYNC_SLOTS-1:0] in_match;
  logic                          in_search_match;
  logic                          queue_push;
  logic                          queue_ready;
  logic                          head_valid;
  bsync_dump_t                   head;
  logic                          head_pop;
  logic        [    LEVEL_W-1:0] unused_level;
  logic                          lost_q;

  for (genvar s = 0; s < BSYNC_SLOTS; s++) begin : gen_in_match
    assign in_match[s] = live_q[s] && channel_q[s] == in_dump_q.channel
        && gen_q[s] == in_dump_q.gen;
  end

  assign in_search_match = search_live && search_channel == in_dump_q.channel
      && search_gen == in_dump_q.gen;
  assign queue_push = in_valid_q && (|in_match || in_search_match);

  az_fifo #(
      .WIDTH($bits(bsync_dump_t)),
      .DEPTH(INPUT_DEPTH)
  ) u_queue (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  (in_dump_q),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .level_o    (unused_level)
  );

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      lost_q <= 1'b0;
    end else begin
      lost_q <= queue_push && !queue_ready;
    end
  end

  assign input_lost_o = lost_q;

  // Hand the queued dump to each slot that follows it, then to the search
  logic [BSYNC_SLOTS-1:0] served_q;
  logic                   search_sent_q;
  logic [BSYNC_SLOTS-1:0] head_match;
  logic [BSYNC_SLOTS-1:0] head_pick;
  logic [     SLOT_W-1:0] head_slot;
  logic                   search_wanted;
  logic                   search_dump_ready;
  logic                   search_taken;
  logic                   slots_finished;

  for (genvar s = 0; s < BSYNC_SLOTS; s++) begin : gen_head_match
    assign head_match[s] = head_valid && live_q[s] && !served_q[s]
        && channel_q[s] == head.channel && gen_q[s] == head.gen;
  end

  assign head_pick = head_match & (~head_match + 1'b1);
  assign slots_finished = (head_match & (head_match - 1'b1)) == '0;
  assign search_wanted = head_valid && !search_sent_q && search_live
      && search_channel == head.channel && search_gen == head.gen;
  assign search_taken = search_wanted && search_dump_ready;
  assign head_pop = head_valid && slots_finished && (!search_wanted || search_taken);

  assign head_slot = lowest_slot(head_match);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      served_q <= '0;
      search_sent_q <= 1'b0;
    end else if (head_pop) begin
      served_q <= '0;
      search_sent_q <= 1'b0;
    end else begin
      served_q <= served_q | head_pick;
      search_sent_q <= search_sent_q || search_taken;
    end
  end

  // Follow the slot's dumps and form its sums
  logic                       p1_valid_q;
  logic        [  SLOT_W-1:0] p1_slot_q;
  logic        [   SEQ_W-1:0] p1_seq_q;
  logic        [ COUNT_W-1:0] p1_boundary_q;
  logic signed [PROMPT_W-1:0] p1_prompt_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= |head_match;
    end
  end

  always_ff @(posedge core_clk_i) begin
    p1_slot_q <= head_slot;
    p1_seq_q <= head.seq;
    p1_boundary_q <= head.boundary;
    p1_prompt_q <= head.prompt;
  end

  logic                        p1_live;
  logic                        p1_follow;
  logic                        p1_skip_ends;
  logic                        p1_needed;
  logic                        p1_gap;
  logic                        p1_early_gap;
  logic                        p1_add;
  logic                        p1_complete;
  logic                        p1_full;
  logic signed [      X_W-1:0] p1_sum;
  logic        [COUNT16_W-1:0] p1_backlog;

  assign p1_live = p1_valid_q && live_q[p1_slot_q] && !gap_q[p1_slot_q];
  assign p1_follow = follow_q[p1_slot_q] != FOLLOW_WAIT;
  assign p1_skip_ends = follow_q[p1_slot_q] == FOLLOW_WAIT && p1_boundary_q > after_q[p1_slot_q];
  assign p1_needed = written_q[p1_slot_q] != max_q[p1_slot_q];
  assign p1_gap = follow_q[p1_slot_q] == FOLLOW_SUM && p1_seq_q != expect_q[p1_slot_q] && p1_needed;
  assign p1_early_gap = p1_gap && written_q[p1_slot_q] < min_q[p1_slot_q];
  assign p1_add = p1_live && p1_follow && !p1_gap && p1_needed;
  assign p1_sum = ((pcount_q[p1_slot_q] == '0) ? '0 : partial_q[p1_slot_q]) + X_W'(p1_prompt_q);
  assign p1_complete = pcount_q[p1_slot_q] == (tint3_q[p1_slot_q] ? 2'd2 : 2'd0);
  assign p1_backlog = written_q[p1_slot_q] - taken_q[p1_slot_q];
  assign p1_full = p1_complete && p1_backlog == BUFFER_FULL;

  // Write the sum into the slot's buffer
  logic                       p2_valid_q;
  logic        [  SLOT_W-1:0] p2_slot_q;
  logic        [BUFFER_W-1:0] p2_index_q;
  logic signed [     X_W-1:0] p2_sum_q;
  logic                       p2_estimate_q;
  logic                       p2_last_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_add && p1_complete && !p1_full;
    end
  end

  always_ff @(posedge core_clk_i) begin
    p2_slot_q <= p1_slot_q;
    p2_index_q <= written_q[p1_slot_q][BUFFER_W-1:0];
    p2_sum_q <= p1_sum;
    p2_estimate_q <= written_q[p1_slot_q] < COUNT16_W'(head_q[p1_slot_q]);
    p2_last_q <= written_q[p1_slot_q] + 1'b1 == COUNT16_W'(head_q[p1_slot_q]);
  end

  // Add the magnitude into the amplitude estimate
  logic              p3_valid_q;
  logic [SLOT_W-1:0] p3_slot_q;
  logic [   X_W-2:0] p3_magnitude_q;
  logic              p3_last_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q && p2_estimate_q;
    end
  end

  always_ff @(posedge core_clk_i) begin
    p3_slot_q <= p2_slot_q;
    p3_magnitude_q <= (p2_sum_q < 0) ? (X_W - 1)'(-p2_sum_q) : (X_W - 1)'(p2_sum_q);
    p3_last_q <= p2_last_q;
  end

  // Pick a slot with a sum for the trellis, round robin
  logic [BSYNC_SLOTS-1:0] eligible;
  logic [BSYNC_SLOTS-1:0] above_last;
  logic [BSYNC_SLOTS-1:0] preferred;
  logic [     SLOT_W-1:0] issue_slot;
  logic                   issue;
  logic [     SLOT_W-1:0] last_issue_q;
  logic                   t1_valid_q;
  logic [     SLOT_W-1:0] t1_slot_q;

  for (genvar s = 0; s < BSYNC_SLOTS; s++) begin : gen_eligible
    assign eligible[s] = live_q[s] && scale_ready_q[s] && !inflight_q[s]
        && taken_q[s] != written_q[s];
  end

  // A slot past a sequence gap ends once the sums before the gap are stepped
  logic [BSYNC_SLOTS-1:0] drained;

  for (genvar s = 0; s < BSYNC_SLOTS; s++) begin : gen_drained
    assign drained[s] = live_q[s] && gap_q[s] && !inflight_q[s] && taken_q[s] == written_q[s];
  end

  assign above_last = ~(({{(BSYNC_SLOTS - 2) {1'b0}}, 2'b10} << last_issue_q) - 1'b1);
  assign preferred = (|(eligible & above_last)) ? (eligible & above_last) : eligible;
  assign issue = (|eligible) && !p2_valid_q;

  assign issue_slot = lowest_slot(preferred);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      last_issue_q <= '0;
      t1_valid_q   <= 1'b0;
    end else begin
      t1_valid_q <= issue;
      if (issue) begin
        last_issue_q <= issue_slot;
      end
    end
  end

  always_ff @(posedge core_clk_i) begin
    t1_slot_q <= issue_slot;
  end

  // Sums waiting for the trellis
  logic [BUFFER_ADDR_W-1:0] buffer_addr;
  logic signed [X_W-1:0]    buffer_rdata;

  assign buffer_addr = p2_valid_q ? {p2_slot_q, p2_index_q}
      : {issue_slot, taken_q[issue_slot][BUFFER_W-1:0]};

  az_ram_1p #(
      .WIDTH(X_W),
      .DEPTH(BSYNC_SLOTS * BUFFER_SUMS)
  ) u_buffer (
      .clk_i  (core_clk_i),
      .en_i   (p2_valid_q || issue),
      .we_i   (p2_valid_q),
      .addr_i (buffer_addr),
      .wdata_i(p2_sum_q),
      .rdata_o(buffer_rdata)
  );

  // Run the trellis
  slot_view_t   [BSYNC_SLOTS-1:0] view;
  logic                           result_valid;
  step_result_t                   result;

  for (genvar s = 0; s < BSYNC_SLOTS; s++) begin : gen_view
    assign view[s] = '{
            tint3: tint3_q[s],
            ppb: ppb_q[s],
            margin: margin_q[s],
            min_sums: min_q[s],
            max_sums: max_q[s],
            taken: taken_q[s],
            phase: phase_q[s],
            numerator: tint3_q[s] ? NUMERATOR_W'(3 * head_q[s]) : NUMERATOR_W'(head_q[s]),
            total: total_q[s]
        };
  end

  az_bsync_trellis u_trellis (
      .clk_i         (core_clk_i),
      .rst_ni        (core_rst_ni),
      .in_valid_i    (t1_valid_q),
      .in_slot_i     (t1_slot_q),
      .in_x_i        (buffer_rdata),
      .view_i        (view),
      .result_valid_o(result_valid),
      .result_o      (result)
  );

  // Decode the command
  logic                          cmd_take;
  logic                          cmd_start;
  logic                          cmd_search;
  logic                          cmd_stop;
  logic                          cmd_late;
  logic        [BSYNC_SLOTS-1:0] free;
  logic        [     SLOT_W-1:0] free_slot;
  logic        [BSYNC_SLOTS-1:0] abort_slots;
  logic                          search_abort;
  logic                          search_start;
  logic                          search_late_q;
  search_cmd_t                   search_cmd;

  assign cmd_take   = cmd_valid_i && cmd_ready_o;
  assign cmd_start  = cmd_take && cmd_i.op == BSYNC_OP_START;
  assign cmd_search = cmd_take && cmd_i.op == BSYNC_OP_SEARCH;
  assign cmd_stop   = cmd_take && cmd_i.op == BSYNC_OP_STOP;
  assign free       = ~busy_q;

  assign free_slot  = lowest_slot(free);

  // Register each late start of the correlator
  logic                 late_valid_q;
  logic [CHANNEL_W-1:0] late_channel_q;
  logic [    GEN_W-1:0] late_gen_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      late_valid_q <= 1'b0;
    end else begin
      late_valid_q <= late_valid_i;
    end
  end

  always_ff @(posedge core_clk_i) begin
    late_channel_q <= late_channel_i;
    late_gen_q <= late_gen_i;
  end

  // Keep the generation of each channel's last late start until a stop of the channel. A
  // command that the dispatcher checked before the late start can arrive after it, and such a
  // command of that generation must end at once because its run never began. The table has an
  // entry for every channel number, so that no command reads past its end, and the entries past
  // the last channel stay 0.
  localparam int unsigned LATE_ENTRIES = 2 ** CHANNEL_W;

  logic [LATE_ENTRIES-1:0] late_seen_q;
  logic [       GEN_W-1:0] late_seen_gen_q   [LATE_ENTRIES];
  logic                    cmd_channel_valid;

  assign cmd_channel_valid = 32'(cmd_i.channel) < NUM_CHANNELS;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      late_seen_q <= '0;
      for (int c = 0; c < LATE_ENTRIES; c++) begin
        late_seen_gen_q[c] <= '0;
      end
    end else begin
      if (late_valid_q && 32'(late_channel_q) < NUM_CHANNELS) begin
        late_seen_q[late_channel_q] <= 1'b1;
        late_seen_gen_q[late_channel_q] <= late_gen_q;
      end
      if (cmd_stop && cmd_channel_valid) begin
        late_seen_q[cmd_i.channel] <= 1'b0;
      end
    end
  end

  assign cmd_late = (late_seen_q[cmd_i.channel] && late_seen_gen_q[cmd_i.channel] == cmd_i.gen)
      || (late_valid_q && late_channel_q == cmd_i.channel && late_gen_q == cmd_i.gen);

  // A stop ends every slot of its channel, a new run ends the slots of an older one, and a late
  // start ends the slots of its own run
  for (genvar s = 0; s < BSYNC_SLOTS; s++) begin : gen_abort
    assign abort_slots[s] = live_q[s] && (channel_q[s] == cmd_i.channel
        && (cmd_stop || (cmd_start || cmd_search) && gen_q[s] != cmd_i.gen)
        || late_valid_q && channel_q[s] == late_channel_q && gen_q[s] == late_gen_q);
  end

  // End a search taken behind its late start in the next cycle, once it runs
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      search_late_q <= 1'b0;
    end else begin
      search_late_q <= search_start && cmd_late;
    end
  end

  assign search_abort = search_busy && (search_channel == cmd_i.channel
      && (cmd_stop || cmd_start && search_gen != cmd_i.gen)
      || late_valid_q && search_channel == late_channel_q && search_gen == late_gen_q
      || search_late_q);
  assign search_start = cmd_search && !search_busy;
  assign search_cmd = '{
          channel: cmd_i.channel,
          gen: cmd_i.gen,
          after: cmd_i.sample_count,
          apply: cmd_i.apply,
          periods: cmd_i.periods,
          sec_slot: cmd_i.sec_slot,
          length_m1: cmd_i.sec_length_m1
      };

  // Emit finished slots and the search, one event at a time
  logic                     ev_valid_q;
  event_t                   ev_q;
  logic                     ev_is_slot_q;
  logic   [     SLOT_W-1:0] ev_slot_q;
  logic                     ev_free;
  logic                     ev_accepted;
  logic   [BSYNC_SLOTS-1:0] finished;
  logic   [     SLOT_W-1:0] finished_slot;
  logic                     search_ev_valid;
  event_t                   search_ev;
  logic                     search_ev_ready;
  event_t                   slot_event;

  assign ev_accepted = ev_valid_q && ev_ready_i;
  assign ev_free = !ev_valid_q || ev_ready_i;

  for (genvar s = 0; s < BSYNC_SLOTS; s++) begin : gen_finished
    assign finished[s] = busy_q[s] && !live_q[s] && !inflight_q[s]
        && !(p1_valid_q && p1_slot_q == SLOT_W'(s))
        && !(p2_valid_q && p2_slot_q == SLOT_W'(s))
        && !(p3_valid_q && p3_slot_q == SLOT_W'(s))
        && !(ev_valid_q && ev_is_slot_q && ev_slot_q == SLOT_W'(s));
  end

  assign finished_slot   = lowest_slot(finished);

  assign search_ev_ready = ev_free && search_ev_valid;

  always_comb begin
    slot_event = '0;
    slot_event.event_type = EV_BITSYNC;
    slot_event.channel = channel_q[finished_slot];
    slot_event.word1 = {
      first_seq_q[finished_slot], 8'h00, 1'b0, edge_q[finished_slot], status_q[finished_slot]
    };
    slot_event.words23 = signs_q[finished_slot];
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      ev_valid_q <= 1'b0;
      ev_q <= '0;
      ev_is_slot_q <= 1'b0;
      ev_slot_q <= '0;
    end else if (ev_free) begin
      ev_valid_q <= search_ev_valid || |finished;
      ev_is_slot_q <= !search_ev_valid;
      ev_slot_q <= finished_slot;
      ev_q <= search_ev_valid ? search_ev : slot_event;
    end
  end

  assign ev_valid_o = ev_valid_q;
  assign ev_o = ev_q;

  // Update the slots
  logic result_live;

  assign result_live = result_valid && live_q[result.slot];

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      busy_q <= '0;
      live_q <= '0;
      scale_ready_q <= '0;
      inflight_q <= '0;
      gap_q <= '0;
      for (int s = 0; s < BSYNC_SLOTS; s++) begin
        status_q[s] <= STATUS_NONE;
        channel_q[s] <= '0;
        gen_q[s] <= '0;
        tint3_q[s] <= 1'b0;
        ppb_q[s] <= '0;
        margin_q[s] <= '0;
        min_q[s] <= '0;
        head_q[s] <= '0;
        max_q[s] <= '0;
        after_q[s] <= '0;
        follow_q[s] <= FOLLOW_WAIT;
        expect_q[s] <= '0;
        first_seq_q[s] <= '0;
        partial_q[s] <= '0;
        pcount_q[s] <= '0;
        written_q[s] <= '0;
        total_q[s] <= '0;
        taken_q[s] <= '0;
        phase_q[s] <= '0;
        edge_q[s] <= '0;
        signs_q[s] <= '0;
      end
    end else begin

      // Follow the dump
      if (p1_live) begin
        if (p1_skip_ends) begin
          follow_q[p1_slot_q] <= FOLLOW_FIRST;
        end
        if (p1_early_gap || p1_add && p1_full) begin
          live_q[p1_slot_q]   <= 1'b0;
          status_q[p1_slot_q] <= STATUS_ABORTED;
        end

        // Let the formed sums still decide, because a gap only ends the slot if none does
        if (p1_gap && !p1_early_gap) begin
          gap_q[p1_slot_q] <= 1'b1;
        end
        if (p1_follow && !p1_gap) begin
          follow_q[p1_slot_q] <= FOLLOW_SUM;
          expect_q[p1_slot_q] <= p1_seq_q + 1'b1;
          if (follow_q[p1_slot_q] == FOLLOW_FIRST) begin
            first_seq_q[p1_slot_q] <= p1_seq_q;
          end
        end
        if (p1_add && !p1_full) begin
          partial_q[p1_slot_q] <= p1_sum;
          pcount_q[p1_slot_q]  <= p1_complete ? '0 : pcount_q[p1_slot_q] + 1'b1;
          if (p1_complete) begin
            written_q[p1_slot_q] <= written_q[p1_slot_q] + 1'b1;
          end
        end
      end

      // Add to the estimate
      if (p3_valid_q) begin
        total_q[p3_slot_q] <= total_q[p3_slot_q] + TOTAL_W'(p3_magnitude_q);
        if (p3_last_q) begin
          scale_ready_q[p3_slot_q] <= 1'b1;
        end
      end

      // Take the trellis step
      if (issue) begin
        inflight_q[issue_slot] <= 1'b1;
      end
      if (result_valid) begin
        inflight_q[result.slot] <= 1'b0;
      end
      if (result_live) begin
        taken_q[result.slot] <= taken_q[result.slot] + 1'b1;
        phase_q[result.slot] <= next_phase(
            phase_q[result.slot], tint3_q[result.slot], ppb_q[result.slot]
        );
        if (result.decided || result.undecided) begin
          live_q[result.slot]   <= 1'b0;
          status_q[result.slot] <= result.decided ? STATUS_DECIDED : STATUS_UNDECIDED;
          edge_q[result.slot]   <= result.edge_index;
          signs_q[result.slot]  <= result.signs;
        end
      end

      // End a slot drained after a gap
      for (int s = 0; s < BSYNC_SLOTS; s++) begin
        if (drained[s]) begin
          live_q[s]   <= 1'b0;
          status_q[s] <= STATUS_ABORTED;
        end
      end

      // Abort on a command, over a decision in the same cycle
      for (int s = 0; s < BSYNC_SLOTS; s++) begin
        if (abort_slots[s]) begin
          live_q[s]   <= 1'b0;
          status_q[s] <= STATUS_ABORTED;
          edge_q[s]   <= '0;
          signs_q[s]  <= '0;
        end
      end

      // Start a slot, ended at once behind its late start
      if (cmd_start && |free) begin
        busy_q[free_slot] <= 1'b1;
        live_q[free_slot] <= !cmd_late;
        scale_ready_q[free_slot] <= 1'b0;
        gap_q[free_slot] <= 1'b0;
        status_q[free_slot] <= cmd_late ? STATUS_ABORTED : STATUS_NONE;
        channel_q[free_slot] <= cmd_i.channel;
        gen_q[free_slot] <= cmd_i.gen;
        tint3_q[free_slot] <= cmd_i.tint3;
        ppb_q[free_slot] <= ALIGN_W'(cmd_i.ppb_m1) + 1'b1;
        margin_q[free_slot] <= cmd_i.margin;
        min_q[free_slot] <= (cmd_i.min_sums == '0) ? COUNT16_W'(1) : cmd_i.min_sums;
        head_q[free_slot] <= head_sums(cmd_i.min_sums);
        max_q[free_slot] <= cmd_i.max_sums;
        after_q[free_slot] <= cmd_i.sample_count;
        follow_q[free_slot] <= FOLLOW_WAIT;
        expect_q[free_slot] <= '0;
        first_seq_q[free_slot] <= '0;
        partial_q[free_slot] <= '0;
        pcount_q[free_slot] <= '0;
        written_q[free_slot] <= '0;
        total_q[free_slot] <= '0;
        taken_q[free_slot] <= '0;
        phase_q[free_slot] <= '0;
        edge_q[free_slot] <= '0;
        signs_q[free_slot] <= '0;
      end

      // Free a slot once its event is out
      if (ev_accepted && ev_is_slot_q) begin
        busy_q[ev_slot_q] <= 1'b0;
      end
    end
  end

  // Head of the amplitude estimate, min(N, 32) sums
  function automatic logic [HEAD_W-1:0] head_sums(logic [COUNT16_W-1:0] min_sums);
    if (min_sums == '0) begin
      return HEAD_W'(1);
    end
    return (min_sums >= COUNT16_W'(BUFFER_SUMS)) ? HEAD_W'(BUFFER_SUMS) : HEAD_W'(min_sums);
  endfunction

  // Advance the phase (tint x i) mod ppb by one sum
  function automatic logic [ALIGN_W-1:0] next_phase(logic [ALIGN_W-1:0] phase, logic tint3,
                                                    logic [ALIGN_W-1:0] ppb);
    logic [ALIGN_W:0] sum;
    sum = (ALIGN_W + 1)'(phase) + (tint3 ? (ALIGN_W + 1)'(3) : (ALIGN_W + 1)'(1));
    return (sum >= (ALIGN_W + 1)'(ppb)) ? ALIGN_W'(sum - (ALIGN_W + 1)'(ppb)) : ALIGN_W'(sum);
  endfunction

  // Search the secondary phase
  az_bsync_search u_search (
      .clk_i         (core_clk_i),
      .rst_ni        (core_rst_ni),
      .start_i       (search_start),
      .start_cmd_i   (search_cmd),
      .abort_i       (search_abort),
      .busy_o        (search_busy),
      .live_o        (search_live),
      .channel_o     (search_channel),
      .gen_o         (search_gen),
      .dump_valid_i  (search_wanted),
      .dump_i        (head),
      .dump_ready_o  (search_dump_ready),
      .sec_wr_valid_i(sec_wr_valid_i),
      .sec_wr_slot_i (sec_wr_slot_i),
      .sec_wr_word_i (sec_wr_word_i),
      .sec_wr_data_i (sec_wr_data_i),
      .phase_valid_o (sec_phase_valid_o),
      .phase_o       (sec_phase_o),
      .phase_ready_i (sec_phase_ready_i),
      .ev_valid_o    (search_ev_valid),
      .ev_o          (search_ev),
      .ev_ready_i    (search_ev_ready)
  );

  assign search_busy_o = search_busy;
  assign slots_full_o  = &busy_q;

  // Show which channels have a busy slot
  logic [NUM_CHANNELS-1:0] running_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      running_q <= '0;
    end else begin
      running_q <= '0;
      for (int s = 0; s < BSYNC_SLOTS; s++) begin
        if (busy_q[s] && 32'(channel_q[s]) < NUM_CHANNELS) begin
          running_q[channel_q[s]] <= 1'b1;
        end
      end
    end
  end

  assign running_o = running_q;

  // Only the prompt I and the header of a dump are used
  logic unused_bits;
  assign unused_bits = ^{unused_level, dump_i.tag, dump_i.periods, dump_i.flags};

  `AZ_ASSERT(start_needs_free_slot, core_clk_i, core_rst_ni, cmd_start |-> |free)

  `AZ_ASSERT(search_when_idle, core_clk_i, core_rst_ni, cmd_search |-> !search_busy)

  `AZ_ASSERT(ppb_in_range, core_clk_i, core_rst_ni,
             cmd_start |-> cmd_i.ppb_m1 >= 6'd1 && cmd_i.ppb_m1 <= 6'd19)

  `AZ_ASSERT(backlog_in_buffer, core_clk_i, core_rst_ni, p1_live |-> p1_backlog <= BUFFER_FULL)

  `AZ_ASSERT(step_of_busy_slot, core_clk_i, core_rst_ni, result_valid |-> busy_q[result.slot])

  `AZ_ASSERT(drained_slot_idle, core_clk_i, core_rst_ni, result_valid |-> !drained[result.slot])

  `AZ_ASSERT(
      aborted_event_clean, core_clk_i, core_rst_ni,
      ev_valid_o && ev_is_slot_q && ev_o.word1[1:0] != 2'(STATUS_DECIDED) |-> ev_o.word1[6:2] == '0 && ev_o.words23 == '0)

  `AZ_ASSERT(one_step_per_slot, core_clk_i, core_rst_ni, issue |-> !inflight_q[issue_slot])

  `AZ_ASSERT(event_held, core_clk_i, core_rst_ni,
             ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(ev_o))

  `AZ_ASSERT(dump_ready_stays, core_clk_i, core_rst_ni, dump_ready_o |=> dump_ready_o)

  `AZ_ASSERT(known_handshakes, core_clk_i, core_rst_ni, !$isunknown
             ({cmd_valid_i, dump_valid_i, late_valid_i, ev_ready_i, sec_phase_ready_i}))

  `AZ_COVER(input_lost, core_clk_i, core_rst_ni, input_lost_o)

  `AZ_COVER(all_slots_busy, core_clk_i, core_rst_ni, slots_full_o)

  `AZ_COVER(two_slots_one_dump, core_clk_i, core_rst_ni, head_valid && !slots_finished)

  `AZ_COVER(gap_after_min_sums, core_clk_i, core_rst_ni, p1_live && p1_gap && !p1_early_gap)

  `AZ_COVER(stop_meets_result, core_clk_i, core_rst_ni, result_live && abort_slots[result.slot])

  `AZ_COVER(late_start_ends_slot, core_clk_i, core_rst_ni, late_valid_q && |abort_slots)

  `AZ_COVER(command_behind_late_start, core_clk_i, core_rst_ni,
            (cmd_start || cmd_search) && cmd_late)

  `AZ_COVER(buffer_overflow, core_clk_i, core_rst_ni, p1_live && p1_add && p1_full)

endmodule
