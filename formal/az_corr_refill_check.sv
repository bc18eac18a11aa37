// Slice window refill checker

`include "az_assert.svh"

// Check every group unless a proof task names the groups that it proves and assumes
`ifndef AZ_REFILL_LAYERED
`define AZ_REFILL_SLOT_CHECK assert
`define AZ_REFILL_WINDOW_CHECK assert
`define AZ_REFILL_CONTROL_CHECK assert
`define AZ_REFILL_FREE_CHECK assert
`define AZ_REFILL_TRACK_CHECK assert
`define AZ_REFILL_TIMING_CHECK assert
`define AZ_REFILL_START_CHECK assert
`define AZ_REFILL_AGE_CHECK assert
`define AZ_REFILL_TAPS_CHECK assert
`endif

module az_corr_refill_check
  import az_pkg::*;
#(
    parameter int unsigned SLICE_INDEX = 0,
    parameter int unsigned CONTEXTS = 13,
    parameter int unsigned REFILL_BOUND = 64,
    parameter int unsigned ISSUE_BOUND = 10,
    parameter int unsigned BEYOND_BOUND = 14,
    localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int unsigned CONTEXT_ENTRIES = az_corr_pkg::context_entries(CONTEXTS),
    localparam int POSITION_W = az_corr_pkg::WINDOW_POS_W,
    localparam int STATE_W = $bits(az_corr_pkg::state_t)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [          GEN_W-1:0] gen_i        [CONTEXT_ENTRIES],
    input logic [CONTEXT_ENTRIES-1:0] armed_i,
    input logic [CONTEXT_ENTRIES-1:0] active_i,
    input logic [                1:0] need_i       [CONTEXT_ENTRIES],
    input logic [                1:0] loaded_i     [CONTEXT_ENTRIES],
    input logic [       CONTEXTS-1:0] outstanding_i,

    input logic                 start_i,
    input logic [CONTEXT_W-1:0] start_context_i,
    input logic [    GEN_W-1:0] start_gen_i,
    input logic                 activate_i,
    input logic [CONTEXT_W-1:0] activate_context_i,
    input logic                 free_i,
    input logic [CONTEXT_W-1:0] free_context_i,

    input logic                       command_valid_i,
    input logic [       CONTEXTS-1:0] command_select_i,
    input logic                       pending_start_i,
    input logic [      CONTEXT_W-1:0] pending_context_i,
    input logic [          GEN_W-1:0] pending_gen_i,
    input logic                       staged_i,
    input logic [      CONTEXT_W-1:0] staged_context_i,
    input logic [CONTEXT_ENTRIES-1:0] initialised_i,

    input logic                                  slot_start_i,
    input logic                                  sequence_valid_i,
    input logic [ CONTEXT_W-1:0]                 sequence_context_i,
    input logic [   STATE_W-1:0]                 stored_i        [CONTEXTS],
    input logic [           2:0]                 stage_valid_i,
    input logic [           2:0][ CONTEXT_W-1:0] stage_context_i,
    input logic [           2:0][POSITION_W-1:0] stage_position_i,
    input logic                                  read_valid_i,
    input logic                                  read_alive_i,
    input logic [ CONTEXT_W-1:0]                 read_context_i,
    input logic [POSITION_W-1:0]                 read_position_i,
    input logic [POSITION_W-1:0]                 next_position_i,
    input logic                                  write_valid_i,
    input logic [ CONTEXT_W-1:0]                 write_context_i,
    input logic [POSITION_W-1:0]                 write_position_i,

    input logic                 issue_i,
    input logic [CONTEXT_W-1:0] issue_context_i,
    input logic                 issue_half_i,

    input logic        request_valid_i,
    input logic        request_ready_i,
    input refill_req_t request_i,

    input logic                 response_valid_i,
    input logic [CONTEXT_W-1:0] response_context_i,
    input refill_rsp_t          response_i,

    input logic                 tap_read_i,
    input logic [CONTEXT_W-1:0] tap_context_i,
    input logic                 leading_half_i,
    input logic                 trailing_half_i
);

  localparam int unsigned CHANNEL_BASE = SLICE_INDEX * CONTEXTS;
  localparam int unsigned ANSWER_BOUND = ISSUE_BOUND + BEYOND_BOUND;
  localparam int HOLD_W = $clog2(ISSUE_BOUND + 1);
  localparam int BEYOND_W = $clog2(BEYOND_BOUND + 2);
  localparam int AGE_W = $clog2(REFILL_BOUND + 1);
  localparam int WAIT_W = $clog2(ISSUE_BOUND + 2);
  localparam int FLIGHT_W = $clog2(ANSWER_BOUND + 2);
  localparam int unsigned START_GAP = 3;
  localparam int unsigned SLOT_LIMIT = SLOT_CYCLES + 2;
  localparam int SLOT_W = $clog2(SLOT_LIMIT + 1);
  localparam int unsigned READ_GAP = SLOT_CYCLES - 1;
  localparam int READ_GAP_W = $clog2(READ_GAP + 1);
  localparam int unsigned READ_STAGES = 4;
  localparam int unsigned TAP_SPAN = 4;

  // Count reads after a freed half far enough to pass the refill bound, and no further than the
  // reads that the next freed half needs
  localparam int unsigned READS_SEEN = (REFILL_BOUND / SLOT_CYCLES + 1 < HALF_CHIPS - 1) ?
      REFILL_BOUND / SLOT_CYCLES + 1 : HALF_CHIPS - 1;
  localparam int READS_W = $clog2(READS_SEEN + 1);
  localparam int unsigned FREE_SPACING = SLOT_CYCLES * READS_SEEN - 4;
  localparam int FREE_W = $clog2(FREE_SPACING + 1);

  // Age limits of each step of a start's refills
  localparam int unsigned FIRST_WAIT = ANSWER_BOUND + 1;
  localparam int unsigned FIRST_FLIGHT = FIRST_WAIT + ISSUE_BOUND + 1;
  localparam int unsigned SECOND_WAIT = FIRST_FLIGHT + ANSWER_BOUND + 1;
  localparam int unsigned SECOND_FLIGHT = SECOND_WAIT + ISSUE_BOUND + 1;

  logic        [  CONTEXTS-1:0] at_slice_q;
  logic        [  CONTEXTS-1:0] beyond_q;
  logic        [  CONTEXTS-1:0] half_q;
  logic        [     GEN_W-1:0] gen_q            [CONTEXTS];
  logic        [  CONTEXTS-1:0] cleared_q;
  logic        [     AGE_W-1:0] age_q            [CONTEXTS];
  logic        [    WAIT_W-1:0] wait_q           [CONTEXTS];
  logic        [  FLIGHT_W-1:0] flight_q         [CONTEXTS];
  logic        [    HOLD_W-1:0] hold_q;
  logic        [    HOLD_W-1:0] handed_hold_q    [CONTEXTS];
  logic        [  BEYOND_W-1:0] beyond_age_q     [CONTEXTS];
  logic        [     GEN_W-1:0] starts_q         [CONTEXTS];
  logic        [           1:0] since_start_q    [CONTEXTS];
  logic        [    FREE_W-1:0] since_free_q     [CONTEXTS];
  logic        [    SLOT_W-1:0] since_slot_q;
  logic        [   READS_W-1:0] reads_q          [CONTEXTS];
  logic        [READ_GAP_W-1:0] since_read_q     [CONTEXTS];
  logic        [POSITION_W-1:0] position_q       [CONTEXTS];
  logic        [  CONTEXTS-1:0] fresh_q;
  logic        [  CONTEXTS-1:0] issuing;
  logic        [  CONTEXTS-1:0] handing;
  logic        [  CONTEXTS-1:0] answering;
  logic        [  CONTEXTS-1:0] starting;
  logic        [  CONTEXTS-1:0] activating;
  logic        [  CONTEXTS-1:0] freeing;
  logic        [  CONTEXTS-1:0] reading;
  logic        [  CONTEXTS-1:0] reading_alive;
  logic        [  CONTEXTS-1:0] writing;
  logic        [  CONTEXTS-1:0] requesting;
  logic        [  CONTEXTS-1:0] busy;
  logic        [  CONTEXTS-1:0] kept;
  logic        [ CONTEXT_W-1:0] request_context;
  logic                         handshake;

  // Each bit is one context's verdict on a property
  logic        [  CONTEXTS-1:0] one_outstanding;
  logic        [  CONTEXTS-1:0] tracked;
  logic        [  CONTEXTS-1:0] presented;
  logic        [  CONTEXTS-1:0] response_clears;
  logic        [  CONTEXTS-1:0] within_bound;
  logic        [  CONTEXTS-1:0] issue_wait;
  logic        [  CONTEXTS-1:0] issue_order;
  logic        [  CONTEXTS-1:0] answer_bound;
  logic        [  CONTEXTS-1:0] flight_split;
  logic        [  CONTEXTS-1:0] beyond_bound;
  logic                         hold_bound;
  logic        [  CONTEXTS-1:0] handed_bound;
  logic        [  CONTEXTS-1:0] need_unloaded;
  logic        [  CONTEXTS-1:0] flight_unloaded;
  logic        [  CONTEXTS-1:0] flight_gen;
  logic        [  CONTEXTS-1:0] flight_needless;
  logic        [  CONTEXTS-1:0] restart_count;
  logic        [  CONTEXTS-1:0] start_spacing;
  logic        [  CONTEXTS-1:0] start_idle;
  logic        [  CONTEXTS-1:0] age_steps;
  logic        [  CONTEXTS-1:0] age_running;
  logic        [  CONTEXTS-1:0] read_spacing;
  logic        [  CONTEXTS-1:0] read_stages;
  logic        [  CONTEXTS-1:0] window_kept;
  logic        [  CONTEXTS-1:0] run_start;
  logic        [  CONTEXTS-1:0] trail_offset;
  logic        [  CONTEXTS-1:0] free_reads;
  logic        [  CONTEXTS-1:0] fresh_loaded;
  logic        [  CONTEXTS-1:0] unloaded_busy;
  logic        [  CONTEXTS-1:0] busy_ahead;
  logic        [  CONTEXTS-1:0] active_initialised;

  // Show the times after the slice for the link to the port checker
  logic [CONTEXTS*32-1:0] beyond_ages;

  logic                         response_expected;
  logic                         response_matches;
  logic                         request_expected;
  logic                         freed_half;
  logic                         taps_loaded;
  logic                         free_idle;
  logic                         free_spacing;
  logic                         slot_gap;
  logic                         slot_order;
  logic                         command_select;
  logic                         pending_idle;
  logic                         staged_idle;

  function automatic int unsigned min_gap(int unsigned cycles);
    return (cycles < READ_GAP) ? cycles : READ_GAP;
  endfunction

  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      beyond_ages[c*32+:32] = 32'(beyond_age_q[c]);
    end
  end

  assign handshake = request_valid_i && request_ready_i;
  assign request_context = CONTEXT_W'(request_i.channel - CHANNEL_W'(CHANNEL_BASE));

  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      issuing[c]       = issue_i && issue_context_i == CONTEXT_W'(c);
      handing[c]       = handshake && request_context == CONTEXT_W'(c);
      answering[c]     = response_valid_i && response_context_i == CONTEXT_W'(c);
      starting[c]      = start_i && start_context_i == CONTEXT_W'(c);
      activating[c]    = activate_i && activate_context_i == CONTEXT_W'(c);
      freeing[c]       = free_i && free_context_i == CONTEXT_W'(c);
      reading[c]       = sequence_valid_i && sequence_context_i == CONTEXT_W'(c);
      reading_alive[c] = read_alive_i && read_context_i == CONTEXT_W'(c);
      writing[c]       = write_valid_i && write_context_i == CONTEXT_W'(c);
      requesting[c]    = need_i[c] != '0 && !outstanding_i[c];
      busy[c]          = need_i[c] != '0 || outstanding_i[c];
      kept[c]          = active_i[c] && !fresh_q[c];
    end
  end

  // Follow each request from its issue to its response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_slice_q <= '0;
      beyond_q   <= '0;
      cleared_q  <= '0;
    end else begin
      at_slice_q <= (at_slice_q & ~handing) | issuing;
      beyond_q   <= (beyond_q & ~answering) | handing;
      cleared_q  <= answering;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      if (issuing[c]) begin
        half_q[c] <= issue_half_i;
        gen_q[c]  <= gen_i[c];
      end
    end
  end

  // Time each request in the slice and after it, and each context's refills; a start begins a
  // new run with both halves free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        handed_hold_q[c] <= '0;
        beyond_age_q[c] <= '0;
        age_q[c] <= '0;
        wait_q[c] <= '0;
        flight_q[c] <= '0;
        starts_q[c] <= '0;
        since_start_q[c] <= 2'(START_GAP);
      end
    end else begin
      if (!request_valid_i || request_ready_i) begin
        hold_q <= '0;
      end else if (hold_q < HOLD_W'(ISSUE_BOUND)) begin
        hold_q <= hold_q + 1'b1;
      end

      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        if (handing[c]) begin
          handed_hold_q[c] <= hold_q;
        end
        if (handing[c] || !beyond_q[c]) begin
          beyond_age_q[c] <= '0;
        end else if (beyond_age_q[c] < BEYOND_W'(BEYOND_BOUND + 1)) begin
          beyond_age_q[c] <= beyond_age_q[c] + 1'b1;
        end

        if (!busy[c] || starting[c]) begin
          age_q[c] <= '0;
        end else if (age_q[c] < AGE_W'(REFILL_BOUND)) begin
          age_q[c] <= age_q[c] + 1'b1;
        end

        if (!requesting[c] || issuing[c]) begin
          wait_q[c] <= '0;
        end else if (wait_q[c] < WAIT_W'(ISSUE_BOUND + 1)) begin
          wait_q[c] <= wait_q[c] + 1'b1;
        end

        if (issuing[c] || !outstanding_i[c]) begin
          flight_q[c] <= '0;
        end else if (flight_q[c] < FLIGHT_W'(ANSWER_BOUND + 1)) begin
          flight_q[c] <= flight_q[c] + 1'b1;
        end

        // Count the starts since the issue, which move the context past the request's generation
        if (issuing[c]) begin
          starts_q[c] <= GEN_W'(starting[c]);
        end else if (starting[c]) begin
          starts_q[c] <= starts_q[c] + 1'b1;
        end

        if (starting[c]) begin
          since_start_q[c] <= '0;
        end else if (since_start_q[c] < 2'(START_GAP)) begin
          since_start_q[c] <= since_start_q[c] + 1'b1;
        end
      end
    end
  end

  // Count cycles and reads since each context last freed a half or began to run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_slot_q <= SLOT_W'(SLOT_LIMIT);
      fresh_q <= '0;
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        since_free_q[c] <= FREE_W'(FREE_SPACING);
        reads_q[c] <= READS_W'(READS_SEEN);
        since_read_q[c] <= READ_GAP_W'(READ_GAP);
        position_q[c] <= '0;
      end
    end else begin
      if (slot_start_i) begin
        since_slot_q <= SLOT_W'(1);
      end else if (since_slot_q < SLOT_W'(SLOT_LIMIT)) begin
        since_slot_q <= since_slot_q + 1'b1;
      end

      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        if (freeing[c]) begin
          since_free_q[c] <= '0;
          reads_q[c] <= '0;
        end else if (activating[c]) begin
          since_free_q[c] <= FREE_W'(FREE_SPACING);
          reads_q[c] <= READS_W'(READS_SEEN);
        end else begin
          if (since_free_q[c] < FREE_W'(FREE_SPACING)) begin
            since_free_q[c] <= since_free_q[c] + 1'b1;
          end
          if (reading[c] && reads_q[c] < READS_W'(READS_SEEN)) begin
            reads_q[c] <= reads_q[c] + 1'b1;
          end
        end

        if (reading[c]) begin
          since_read_q[c] <= '0;
        end else if (since_read_q[c] < READ_GAP_W'(READ_GAP)) begin
          since_read_q[c] <= since_read_q[c] + 1'b1;
        end

        // Keep the window position that a running context last wrote back
        if (reading_alive[c]) begin
          position_q[c] <= next_position_i;
          fresh_q[c] <= 1'b0;
        end else if (activating[c]) begin
          fresh_q[c] <= 1'b1;
        end
      end
    end
  end

  // Properties, each true in every cycle out of reset
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      logic [POSITION_W-1:0] trail;
      logic                  copies_match;
      logic                  in_flight;
      az_corr_pkg::state_t   stored;
      stored = stored_i[c];
      trail = position_q[c] - POSITION_W'(2);
      in_flight = read_valid_i && read_context_i == CONTEXT_W'(c);
      for (int unsigned s = 0; s < 3; s++) begin
        if (stage_valid_i[s] && stage_context_i[s] == CONTEXT_W'(c)) begin
          in_flight = 1'b1;
        end
      end
      copies_match = writing[c] || stored.window_pos == position_q[c];
      for (int unsigned s = 0; s < 3; s++) begin
        if (stage_valid_i[s] && stage_context_i[s] == CONTEXT_W'(c) &&
            stage_position_i[s] != position_q[c]) begin
          copies_match = 1'b0;
        end
      end
      if (read_valid_i && read_context_i == CONTEXT_W'(c) && read_position_i != position_q[c]) begin
        copies_match = 1'b0;
      end
      if (writing[c] && write_position_i != position_q[c]) begin
        copies_match = 1'b0;
      end

      one_outstanding[c] = !issuing[c] || (!at_slice_q[c] && !beyond_q[c]);
      tracked[c] = outstanding_i[c] == (at_slice_q[c] || beyond_q[c]) &&
          !(at_slice_q[c] && beyond_q[c]);
      presented[c] = at_slice_q[c] ==
          (request_valid_i && 32'(request_i.channel) == CHANNEL_BASE + c);
      response_clears[c] = !cleared_q[c] || !outstanding_i[c];
      within_bound[c] = age_q[c] < AGE_W'(REFILL_BOUND);
      issue_order[c] = !requesting[c] ||
          (request_valid_i ? 32'(wait_q[c]) <= 32'(hold_q) + 1 : wait_q[c] == '0);
      issue_wait[c] = wait_q[c] <= WAIT_W'(ISSUE_BOUND);
      answer_bound[c] = !outstanding_i[c] || flight_q[c] <= FLIGHT_W'(ANSWER_BOUND);
      handed_bound[c] = !beyond_q[c] || 32'(handed_hold_q[c]) < ISSUE_BOUND;
      beyond_bound[c] = !beyond_q[c] || beyond_age_q[c] <= BEYOND_W'(BEYOND_BOUND);
      flight_split[c] = !outstanding_i[c] || (at_slice_q[c] ?
          32'(flight_q[c]) == 32'(hold_q) :
          32'(flight_q[c]) == 32'(handed_hold_q[c]) + 1 + 32'(beyond_age_q[c]));
      need_unloaded[c] = (need_i[c] & loaded_i[c]) == '0;
      flight_unloaded[c] = !outstanding_i[c] || !loaded_i[c][half_q[c]];
      flight_gen[c] = !outstanding_i[c] || gen_i[c] == gen_q[c] + starts_q[c];
      flight_needless[c] = !outstanding_i[c] || starts_q[c] != '0 || !need_i[c][half_q[c]];
      restart_count[c] = !outstanding_i[c] || starts_q[c] == '0 ||
          32'(flight_q[c]) >= 4 * (32'(starts_q[c]) - 1) + 32'(since_start_q[c]);
      start_spacing[c] = !starting[c] || since_start_q[c] >= 2'(START_GAP);
      active_initialised[c] = !active_i[c] || initialised_i[c];
      start_idle[c] = !starting[c] ||
          (!armed_i[c] && !active_i[c] && start_gen_i == gen_i[c] + 1'b1);

      // Bound the age at each step: a request left over from before the start, the first
      // half's wait and flight, then the second half's
      if (outstanding_i[c] && starts_q[c] != '0) begin
        age_steps[c] = 32'(age_q[c]) <= 32'(flight_q[c]);
      end else if (need_i[c] == 2'b11) begin
        age_steps[c] = 32'(age_q[c]) <= FIRST_WAIT + 32'(wait_q[c]);
      end else if (outstanding_i[c] && need_i[c] != '0) begin
        age_steps[c] = 32'(age_q[c]) <= FIRST_FLIGHT + 32'(flight_q[c]);
      end else if (need_i[c] != '0) begin
        age_steps[c] = 32'(age_q[c]) <= SECOND_WAIT + 32'(wait_q[c]);
      end else if (outstanding_i[c]) begin
        age_steps[c] = 32'(age_q[c]) <= SECOND_FLIGHT + 32'(flight_q[c]);
      end else begin
        age_steps[c] = 1'b1;
      end

      // A running context refills only the half that it freed last
      if (!active_i[c] || !busy[c]) begin
        age_running[c] = 1'b1;
      end else begin
        age_running[c] = (outstanding_i[c] ?
            need_i[c] == '0 && 32'(age_q[c]) <= ISSUE_BOUND + 1 + 32'(flight_q[c]) :
            need_i[c] != 2'b11 && age_q[c] <= AGE_W'(wait_q[c])) &&
            32'(since_free_q[c]) <= 32'(age_q[c]);
      end

      // Relate each context's reads to the slot, which starts at least a slot apart
      if (32'(since_slot_q) > c + 1) begin
        read_spacing[c] = 32'(since_read_q[c]) >= min_gap(32'(since_slot_q) - c - 2);
      end else begin
        read_spacing[c] = 32'(since_read_q[c]) >= min_gap(32'(since_slot_q) + READ_GAP - 1 - c);
      end
      read_stages[c] = (!reading[c] || since_read_q[c] >= READ_GAP_W'(READ_GAP)) &&
          (!writing[c] || 32'(since_read_q[c]) == READ_STAGES);
      for (int unsigned s = 0; s < 3; s++) begin
        if (stage_valid_i[s] && stage_context_i[s] == CONTEXT_W'(c) &&
            32'(since_read_q[c]) != s) begin
          read_stages[c] = 1'b0;
        end
      end
      if (read_valid_i && read_context_i == CONTEXT_W'(c) && 32'(since_read_q[c]) != 3) begin
        read_stages[c] = 1'b0;
      end

      fresh_loaded[c] = !active_i[c] || !fresh_q[c] ||
          (loaded_i[c] == 2'b11 && need_i[c] == '0 && !outstanding_i[c]);
      unloaded_busy[c] = !kept[c] || ((!outstanding_i[c] || starts_q[c] == '0) &&
          (loaded_i[c][0] || need_i[c][0] || (outstanding_i[c] && !half_q[c])) &&
          (loaded_i[c][1] || need_i[c][1] || (outstanding_i[c] && half_q[c])));
      busy_ahead[c] = !kept[c] || !busy[c] ||
          (32'(trail[POSITION_W-2:0]) + 32'(in_flight) + TAP_SPAN < HALF_CHIPS &&
           !need_i[c][trail[POSITION_W-1]] &&
           !(outstanding_i[c] && half_q[c] == trail[POSITION_W-1]));
      window_kept[c] = !kept[c] || copies_match;
      run_start[c] = !fresh_q[c] ||
          (reads_q[c] >= READS_W'(READS_SEEN) && since_free_q[c] >= FREE_W'(FREE_SPACING));
      trail_offset[c] = reads_q[c] >= READS_W'(READS_SEEN) ||
          32'(trail[POSITION_W-2:0]) + 32'(in_flight) <= 32'(reads_q[c]);
      free_reads[c] = since_free_q[c] >= FREE_W'(FREE_SPACING) ||
          32'(since_free_q[c]) + READ_STAGES + 1 >=
          SLOT_CYCLES * 32'(reads_q[c]) + 32'(since_read_q[c]);
    end
  end

  assign command_select = !command_valid_i ||
      command_select_i == CONTEXTS'(1) << pending_context_i;
  assign pending_idle = !pending_start_i || (!armed_i[pending_context_i] &&
      !active_i[pending_context_i] && pending_gen_i == gen_i[pending_context_i] + 1'b1);
  assign staged_idle = !staged_i ||
      (!active_i[staged_context_i] && !initialised_i[staged_context_i]);
  assign slot_gap = !slot_start_i || 32'(since_slot_q) >= SLOT_CYCLES;
  assign slot_order = !sequence_valid_i || 32'(since_slot_q) == 32'(sequence_context_i) + 1;

  assign hold_bound = 32'(hold_q) < ISSUE_BOUND;
  assign response_expected = !response_valid_i || beyond_q[response_context_i];
  assign response_matches = !response_valid_i ||
      (response_i.channel == CHANNEL_W'(CHANNEL_BASE) + CHANNEL_W'(response_context_i) &&
       response_i.gen == gen_q[response_context_i] && response_i.half == half_q[response_context_i]);
  assign request_expected = !handshake || (32'(request_context) < CONTEXTS &&
      at_slice_q[request_context] && request_i.half == half_q[request_context] &&
      request_i.gen == gen_q[request_context]);
  assign freed_half = !issue_i || (need_i[issue_context_i][issue_half_i] &&
      !loaded_i[issue_context_i][issue_half_i]);
  assign taps_loaded = !tap_read_i ||
      (loaded_i[tap_context_i][leading_half_i] && loaded_i[tap_context_i][trailing_half_i]);
  assign free_idle = !free_i ||
      (need_i[free_context_i] == '0 && !outstanding_i[free_context_i]);
  assign free_spacing = !free_i ||
      (active_i[free_context_i] && since_free_q[free_context_i] >= FREE_W'(FREE_SPACING));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
`ifdef AZ_REFILL_SLOT_CHECK
      refill_slot_gap : `AZ_REFILL_SLOT_CHECK (slot_gap);
      refill_slot_order : `AZ_REFILL_SLOT_CHECK (slot_order);
      refill_read_spacing : `AZ_REFILL_SLOT_CHECK (&read_spacing);
      refill_read_stages : `AZ_REFILL_SLOT_CHECK (&read_stages);
`endif
`ifdef AZ_REFILL_WINDOW_CHECK
      refill_window_kept : `AZ_REFILL_WINDOW_CHECK (&window_kept);
      refill_run_start : `AZ_REFILL_WINDOW_CHECK (&run_start);
      refill_trail_offset : `AZ_REFILL_WINDOW_CHECK (&trail_offset);
      refill_free_reads : `AZ_REFILL_WINDOW_CHECK (&free_reads);
`endif
`ifdef AZ_REFILL_FREE_CHECK
      refill_free_spacing : `AZ_REFILL_FREE_CHECK (free_spacing);
`endif
`ifdef AZ_REFILL_TRACK_CHECK
      refill_one_outstanding : `AZ_REFILL_TRACK_CHECK (&one_outstanding);
      refill_tracked : `AZ_REFILL_TRACK_CHECK (&tracked);
      refill_presented : `AZ_REFILL_TRACK_CHECK (&presented);
      refill_response_clears : `AZ_REFILL_TRACK_CHECK (&response_clears);
      refill_response_expected : `AZ_REFILL_TRACK_CHECK (response_expected);
      refill_response_matches : `AZ_REFILL_TRACK_CHECK (response_matches);
      refill_request_expected : `AZ_REFILL_TRACK_CHECK (request_expected);
`endif
`ifdef AZ_REFILL_TIMING_CHECK
      refill_hold_bound : `AZ_REFILL_TIMING_CHECK (hold_bound);
      refill_beyond_bound : `AZ_REFILL_TIMING_CHECK (&beyond_bound);
      refill_handed_bound : `AZ_REFILL_TIMING_CHECK (&handed_bound);
      refill_flight_split : `AZ_REFILL_TIMING_CHECK (&flight_split);
      refill_issue_wait : `AZ_REFILL_TIMING_CHECK (&issue_wait);
      refill_issue_order : `AZ_REFILL_TIMING_CHECK (&issue_order);
      refill_answer_bound : `AZ_REFILL_TIMING_CHECK (&answer_bound);
`endif
`ifdef AZ_REFILL_CONTROL_CHECK
      refill_command_select : `AZ_REFILL_CONTROL_CHECK (command_select);
      refill_pending_idle : `AZ_REFILL_CONTROL_CHECK (pending_idle);
      refill_staged_idle : `AZ_REFILL_CONTROL_CHECK (staged_idle);
      refill_active_initialised : `AZ_REFILL_CONTROL_CHECK (&active_initialised);
`endif
`ifdef AZ_REFILL_START_CHECK
      refill_start_idle : `AZ_REFILL_START_CHECK (&start_idle);
      refill_start_spacing : `AZ_REFILL_START_CHECK (&start_spacing);
      refill_restart_count : `AZ_REFILL_START_CHECK (&restart_count);
      refill_flight_gen : `AZ_REFILL_START_CHECK (&flight_gen);
`endif
`ifdef AZ_REFILL_AGE_CHECK
      refill_freed_half : `AZ_REFILL_AGE_CHECK (freed_half);
      refill_within_bound : `AZ_REFILL_AGE_CHECK (&within_bound);
      refill_free_idle : `AZ_REFILL_AGE_CHECK (free_idle);
      refill_need_unloaded : `AZ_REFILL_AGE_CHECK (&need_unloaded);
      refill_flight_unloaded : `AZ_REFILL_AGE_CHECK (&flight_unloaded);
      refill_flight_needless : `AZ_REFILL_AGE_CHECK (&flight_needless);
      refill_age_steps : `AZ_REFILL_AGE_CHECK (&age_steps);
      refill_age_running : `AZ_REFILL_AGE_CHECK (&age_running);
`endif
`ifdef AZ_REFILL_TAPS_CHECK
      refill_fresh_loaded : `AZ_REFILL_TAPS_CHECK (&fresh_loaded);
      refill_unloaded_busy : `AZ_REFILL_TAPS_CHECK (&unloaded_busy);
      refill_busy_ahead : `AZ_REFILL_TAPS_CHECK (&busy_ahead);
      refill_taps_loaded : `AZ_REFILL_TAPS_CHECK (taps_loaded);
`endif
    end
  end
`else
  `AZ_ASSERT(refill_slot_gap, clk_i, rst_ni,
             slot_start_i |-> 32'(since_slot_q) >= SLOT_CYCLES)

  `AZ_ASSERT(refill_slot_order, clk_i, rst_ni,
             sequence_valid_i |-> 32'(since_slot_q) == 32'(sequence_context_i) + 1)

  for (genvar c = 0; c < CONTEXTS; c++) begin : gen_context
    `AZ_ASSERT(refill_read_spacing, clk_i, rst_ni, read_spacing[c])

    `AZ_ASSERT(refill_read_stages, clk_i, rst_ni, read_stages[c])

    `AZ_ASSERT(refill_window_kept, clk_i, rst_ni, window_kept[c])

    `AZ_ASSERT(refill_run_start, clk_i, rst_ni, run_start[c])

    `AZ_ASSERT(refill_trail_offset, clk_i, rst_ni, trail_offset[c])

    `AZ_ASSERT(refill_free_reads, clk_i, rst_ni, free_reads[c])

    `AZ_ASSERT(refill_one_outstanding, clk_i, rst_ni, issuing[c] |-> !at_slice_q[c] && !beyond_q[c])

    `AZ_ASSERT(
        refill_tracked, clk_i, rst_ni,
        outstanding_i[c] == (at_slice_q[c] || beyond_q[c]) && !(at_slice_q[c] && beyond_q[c]))

    `AZ_ASSERT(refill_response_clears, clk_i, rst_ni, answering[c] |=> !outstanding_i[c])

    `AZ_ASSERT(refill_issue_wait, clk_i, rst_ni, wait_q[c] <= WAIT_W'(ISSUE_BOUND))

    `AZ_ASSERT(refill_answer_bound, clk_i, rst_ni,
               outstanding_i[c] |-> flight_q[c] <= FLIGHT_W'(ANSWER_BOUND))

    `AZ_ASSERT(refill_beyond_bound, clk_i, rst_ni,
               beyond_q[c] |-> beyond_age_q[c] <= BEYOND_W'(BEYOND_BOUND))

    `AZ_ASSERT(refill_flight_split, clk_i, rst_ni, flight_split[c])

    `AZ_ASSERT(refill_within_bound, clk_i, rst_ni, age_q[c] < AGE_W'(REFILL_BOUND))

    `AZ_ASSERT(refill_need_unloaded, clk_i, rst_ni, (need_i[c] & loaded_i[c]) == '0)

    `AZ_ASSERT(refill_flight_unloaded, clk_i, rst_ni,
               outstanding_i[c] |-> !loaded_i[c][half_q[c]])

    `AZ_ASSERT(refill_flight_gen, clk_i, rst_ni,
               outstanding_i[c] |-> gen_i[c] == gen_q[c] + starts_q[c])

    `AZ_ASSERT(refill_flight_needless, clk_i, rst_ni,
               outstanding_i[c] && starts_q[c] == '0 |-> !need_i[c][half_q[c]])

    `AZ_ASSERT(refill_restart_count, clk_i, rst_ni, restart_count[c])

    `AZ_ASSERT(refill_start_idle, clk_i, rst_ni, start_idle[c])

    `AZ_ASSERT(refill_start_spacing, clk_i, rst_ni,
               starting[c] |-> since_start_q[c] >= 2'(START_GAP))

    `AZ_ASSERT(refill_age_steps, clk_i, rst_ni, age_steps[c])

    `AZ_ASSERT(refill_age_running, clk_i, rst_ni, age_running[c])

    `AZ_ASSERT(refill_active_initialised, clk_i, rst_ni, active_i[c] |-> initialised_i[c])

    `AZ_ASSERT(refill_presented, clk_i, rst_ni, presented[c])

    `AZ_ASSERT(refill_handed_bound, clk_i, rst_ni,
               beyond_q[c] |-> 32'(handed_hold_q[c]) < ISSUE_BOUND)

    `AZ_ASSERT(refill_issue_order, clk_i, rst_ni, issue_order[c])

    `AZ_ASSERT(refill_fresh_loaded, clk_i, rst_ni, fresh_loaded[c])

    `AZ_ASSERT(refill_unloaded_busy, clk_i, rst_ni, unloaded_busy[c])

    `AZ_ASSERT(refill_busy_ahead, clk_i, rst_ni, busy_ahead[c])
  end

  `AZ_ASSERT(refill_hold_bound, clk_i, rst_ni, 32'(hold_q) < ISSUE_BOUND)

  `AZ_ASSERT(refill_command_select, clk_i, rst_ni,
             command_valid_i |-> command_select_i == CONTEXTS'(1) << pending_context_i)

  `AZ_ASSERT(
      refill_pending_idle, clk_i, rst_ni,
      pending_start_i |-> !armed_i[pending_context_i] && !active_i[pending_context_i] && pending_gen_i == gen_i[pending_context_i] + 1'b1)

  `AZ_ASSERT(refill_staged_idle, clk_i, rst_ni,
             staged_i |-> !active_i[staged_context_i] && !initialised_i[staged_context_i])

  `AZ_ASSERT(refill_free_spacing, clk_i, rst_ni,
             free_i |-> active_i[free_context_i] && since_free_q[free_context_i] >= FREE_W'(FREE_SPACING))

  `AZ_ASSERT(refill_free_idle, clk_i, rst_ni,
             free_i |-> need_i[free_context_i] == '0 && !outstanding_i[free_context_i])

  `AZ_ASSERT(refill_response_expected, clk_i, rst_ni,
             response_valid_i |-> beyond_q[response_context_i])

  `AZ_ASSERT(refill_response_matches, clk_i, rst_ni, response_matches)

  `AZ_ASSERT(
      refill_request_expected, clk_i, rst_ni,
      handshake |-> 32'(request_context) < CONTEXTS && at_slice_q[request_context] && request_i.half == half_q[request_context] && request_i.gen == gen_q[request_context])

  `AZ_ASSERT(
      refill_freed_half, clk_i, rst_ni,
      issue_i |-> need_i[issue_context_i][issue_half_i] && !loaded_i[issue_context_i][issue_half_i])

  `AZ_ASSERT(
      refill_taps_loaded, clk_i, rst_ni,
      tap_read_i |-> loaded_i[tap_context_i][leading_half_i] && loaded_i[tap_context_i][trailing_half_i])
`endif

endmodule
