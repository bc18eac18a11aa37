// Sample counter, epochs, PPS and time marks

`include "az_assert.svh"

module az_time
  import az_pkg::*;
(
    input  logic                             core_clk_i,
    input  logic                             core_rst_ni,
    input  logic                             slot_start_i,
    input  logic        [  SLOT_PHASE_W-1:0] slot_phase_i,
    input  fe_slot_t                         slot_i,
    input  logic                             fe_in_reset_i,
    output logic                             token_valid_o,
    output slot_token_t                      token_o,
    output logic        [EPOCH_NUMBER_W-1:0] epoch_number_o,
    input  logic                             epoch_cfg_valid_i,
    input  epoch_cfg_t                       epoch_cfg_i,
    input  logic                             pps_cfg_valid_i,
    input  pps_cfg_t                         pps_cfg_i,
    input  logic                             time_mark_i,
    output logic                             pps_o,
    output logic        [       COUNT_W-1:0] sample_count_o,
    output logic        [       COUNT_W-1:0] epoch_count_o,
    output logic        [       COUNT_W-1:0] time_mark_count_o,
    output logic        [  SLOT_PHASE_W-1:0] time_mark_phase_o,
    output logic                             pps_irq_o,
    output logic                             time_mark_irq_o,
    output logic                             ev_valid_o,
    output event_t                           ev_o,
    input  logic                             ev_ready_i
);

  localparam int unsigned HALF_W = COUNT_W / 2;

  // Add two 64-bit values over two cycles, low half first
  typedef struct packed {
    logic [HALF_W-1:0] high;
    logic              carry;
    logic [HALF_W-1:0] low;
  } split_sum_t;

  function automatic split_sum_t add_low(logic [COUNT_W-1:0] a, logic [COUNT_W-1:0] b);
    logic [HALF_W:0] low_sum;
    low_sum = {1'b0, a[HALF_W-1:0]} + {1'b0, b[HALF_W-1:0]};
    return
    '{
        high: a[COUNT_W-1:HALF_W] + b[COUNT_W-1:HALF_W],
        carry: low_sum[HALF_W],
        low: low_sum[HALF_W-1:0]
    }
    ;
  endfunction

  function automatic logic [COUNT_W-1:0] add_high(split_sum_t partial);
    return {partial.high + HALF_W'(partial.carry), partial.low};
  endfunction

  // Count samples
  logic [HALF_W-1:0] count_low_q;
  logic [HALF_W-1:0] count_high_q;
  logic count_carry_q;
  logic [COUNT_W-1:0] count;

  assign count = {count_high_q, count_low_q};

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      count_low_q   <= '0;
      count_high_q  <= '0;
      count_carry_q <= 1'b0;
    end else begin
      count_carry_q <= 1'b0;
      if (slot_start_i && slot_i.present) begin
        {count_carry_q, count_low_q} <= {1'b0, count_low_q} + 1'b1;
      end
      if (count_carry_q) begin
        count_high_q <= count_high_q + 1'b1;
      end
    end
  end

  // Compare the next sample with the schedules a cycle ahead
  logic epoch_enable_q;
  logic [COUNT_W-1:0] epoch_next_q;
  logic [COUNT_W-1:0] epoch_period_q;
  split_sum_t epoch_partial_q;
  logic epoch_advance_q;
  logic epoch_match_q;
  logic [EPOCH_NUMBER_W-1:0] epoch_serial_q;
  logic [EPOCH_NUMBER_W-1:0] epoch_number_q;
  logic [COUNT_W-1:0] epoch_count_q;
  logic epoch_catch_up_q;

  logic pps_enable_q;
  logic [COUNT_W-1:0] pps_next_q;
  logic [COUNT_W-1:0] pps_end_q;
  logic [SLOT_PHASE_W-1:0] pps_phase_q;
  logic [31:0] pps_period_q;
  logic [15:0] pps_width_q;
  split_sum_t pps_partial_q;
  split_sum_t pps_end_partial_q;
  logic pps_advance_q;
  logic pps_rise_match_q;
  logic pps_fall_match_q;
  logic pps_rise_armed_q;
  logic pps_fall_armed_q;
  logic pps_fall_due_q;
  logic pps_catch_up_q;
  logic pps_q;

  logic take_sample;
  logic epoch_setting_match;
  logic pps_setting_match;

  assign take_sample = slot_start_i && slot_i.present;
  assign epoch_setting_match = epoch_cfg_i.valid && (epoch_cfg_i.period != '0)
      && (count == epoch_cfg_i.first);
  assign pps_setting_match = pps_cfg_i.valid && (count == pps_cfg_i.first);

  // A new setting decides every sample from the cycle it arrives in. Its match bypasses the
  // schedule registers, which still hold the old schedule in that cycle.
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      epoch_match_q    <= 1'b0;
      pps_rise_match_q <= 1'b0;
      pps_fall_match_q <= 1'b0;
    end else begin
      if (epoch_cfg_valid_i) begin
        epoch_match_q <= epoch_setting_match;
      end else begin
        epoch_match_q <= epoch_enable_q && (count == epoch_next_q);
      end

      if (pps_cfg_valid_i) begin
        pps_rise_match_q <= pps_setting_match;
        pps_fall_match_q <= 1'b0;
      end else begin
        pps_rise_match_q <= pps_enable_q && (count == pps_next_q);
        pps_fall_match_q <= pps_fall_due_q && (count == pps_end_q);
      end
    end
  end

  // Decide the sample under way
  logic epoch_mark;
  logic pps_rise_take;
  logic pps_fall_take;
  logic [SLOT_PHASE_W-1:0] pps_phase;

  assign epoch_mark = take_sample && (epoch_cfg_valid_i ? epoch_setting_match : epoch_match_q);
  assign pps_rise_take = take_sample && (pps_cfg_valid_i ? pps_setting_match : pps_rise_match_q);
  assign pps_fall_take = take_sample && !pps_cfg_valid_i && pps_fall_match_q;
  assign pps_phase = pps_cfg_valid_i ? pps_cfg_i.phase : pps_phase_q;

  // Emit the token
  logic token_valid_q;
  slot_token_t token_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      token_valid_q <= 1'b0;
      token_q       <= '0;
    end else begin
      token_valid_q <= take_sample;
      if (take_sample) begin
        token_q.present <= 1'b1;
        token_q.gap     <= slot_i.gap;
        token_q.epoch   <= epoch_mark;
        token_q.sample  <= slot_i.sample;
        token_q.count   <= count;
      end
    end
  end

  assign token_valid_o = token_valid_q;
  assign token_o = token_q;
  assign sample_count_o = token_q.count;

  // Run the epoch schedule
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      epoch_enable_q  <= 1'b0;
      epoch_next_q    <= '0;
      epoch_period_q  <= '0;
      epoch_partial_q <= '0;
      epoch_advance_q <= 1'b0;
      epoch_serial_q  <= '0;
      epoch_number_q  <= '0;
      epoch_count_q    <= '0;
      epoch_catch_up_q <= 1'b0;
    end else begin
      epoch_advance_q  <= 1'b0;
      epoch_catch_up_q <= 1'b0;

      // Record every marked sample
      if (epoch_mark) begin
        epoch_number_q <= epoch_cfg_valid_i ? '0 : epoch_serial_q;
        epoch_count_q  <= count;
      end

      if (epoch_cfg_valid_i) begin
        epoch_enable_q <= epoch_cfg_i.valid && (epoch_cfg_i.period != '0);
        epoch_next_q   <= epoch_cfg_i.first;
        epoch_period_q <= epoch_cfg_i.period;
        epoch_serial_q <= '0;

        // Step past a first sample marked on arrival a cycle later, to keep the add off the
        // setting's input path
        if (epoch_mark) begin
          epoch_serial_q   <= EPOCH_NUMBER_W'(1);
          epoch_catch_up_q <= 1'b1;
        end
      end else if (take_sample && epoch_match_q) begin
        epoch_partial_q <= add_low(epoch_next_q, epoch_period_q);
        epoch_advance_q <= 1'b1;
        epoch_serial_q  <= epoch_serial_q + 1'b1;
      end else if (epoch_catch_up_q) begin
        epoch_partial_q <= add_low(epoch_next_q, epoch_period_q);
        epoch_advance_q <= 1'b1;
      end else if (epoch_advance_q) begin
        epoch_next_q <= add_high(epoch_partial_q);
      end
    end
  end

  assign epoch_number_o = epoch_number_q;
  assign epoch_count_o  = epoch_count_q;

  // Run the PPS schedule
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      pps_enable_q      <= 1'b0;
      pps_next_q        <= '0;
      pps_end_q         <= '0;
      pps_phase_q       <= '0;
      pps_period_q      <= '0;
      pps_width_q       <= '0;
      pps_partial_q     <= '0;
      pps_end_partial_q <= '0;
      pps_advance_q     <= 1'b0;
      pps_rise_armed_q  <= 1'b0;
      pps_fall_armed_q  <= 1'b0;
      pps_fall_due_q    <= 1'b0;
      pps_catch_up_q    <= 1'b0;
      pps_q             <= 1'b0;
    end else begin
      pps_advance_q  <= 1'b0;
      pps_catch_up_q <= 1'b0;

      // Cut a pulse in progress and drop an armed edge of the old schedule
      if (pps_cfg_valid_i) begin
        pps_enable_q     <= pps_cfg_i.valid;
        pps_next_q       <= pps_cfg_i.first;
        pps_phase_q      <= pps_cfg_i.phase;
        pps_period_q     <= pps_cfg_i.period;
        pps_width_q      <= pps_cfg_i.width;
        pps_rise_armed_q <= 1'b0;
        pps_fall_armed_q <= 1'b0;
        pps_fall_due_q   <= 1'b0;
        pps_q            <= 1'b0;
      end else if (pps_advance_q) begin
        pps_next_q <= add_high(pps_partial_q);
        pps_end_q  <= add_high(pps_end_partial_q);
      end

      // Look for the fall once the rise is taken, not once the output is high, because with
      // phase 12 the output rises in the cycle that compares the next sample
      if (pps_rise_take) begin
        pps_rise_armed_q <= 1'b1;
        pps_fall_due_q   <= 1'b1;
        pps_catch_up_q   <= pps_cfg_valid_i;
      end

      // Step a rise taken on arrival a cycle later, to keep the adds off the setting's input path
      if ((take_sample && pps_rise_match_q && !pps_cfg_valid_i) || pps_catch_up_q) begin
        pps_partial_q     <= add_low(pps_next_q, COUNT_W'(pps_period_q));
        pps_end_partial_q <= add_low(pps_next_q, COUNT_W'(pps_width_q));
        pps_advance_q     <= 1'b1;
      end

      if (pps_fall_take) begin
        pps_fall_armed_q <= 1'b1;
        pps_fall_due_q   <= 1'b0;
      end

      // Change the output on the programmed cycle of the slot
      if (slot_phase_i == pps_phase) begin
        if ((pps_rise_armed_q && !pps_cfg_valid_i) || (pps_rise_take && pps_phase == '0)) begin
          pps_q            <= 1'b1;
          pps_rise_armed_q <= 1'b0;
        end else if ((pps_fall_armed_q && !pps_cfg_valid_i)
                     || (pps_fall_take && pps_phase == '0)) begin
          pps_q            <= 1'b0;
          pps_fall_armed_q <= 1'b0;
        end
      end
    end
  end

  // Flag each rising PPS edge
  logic pps_last_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      pps_last_q <= 1'b0;
    end else begin
      pps_last_q <= pps_q;
    end
  end

  assign pps_o = pps_q;
  assign pps_irq_o = pps_q && !pps_last_q;

  // Capture time marks
  logic mark_synced;
  logic mark_seen_q;
  logic mark_edge;
  logic [COUNT_W-1:0] mark_count_q;
  logic [SLOT_PHASE_W-1:0] mark_phase_q;
  logic mark_capture_q;

  // Start the synchronizer and the edge register at 1, so that a mark still high from the reset
  // is not taken for a rising edge. A mark must be seen low after the reset before it can rise.
  az_sync #(
      .RESET_VALUE(1'b1)
  ) u_mark_sync (
      .clk_i (core_clk_i),
      .rst_ni(core_rst_ni),
      .d_i   (time_mark_i),
      .q_o   (mark_synced)
  );

  assign mark_edge = mark_synced && !mark_seen_q && !fe_in_reset_i;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      mark_seen_q    <= 1'b1;
      mark_count_q   <= '0;
      mark_phase_q   <= '0;
      mark_capture_q <= 1'b0;
    end else begin
      mark_seen_q    <= mark_synced;
      mark_capture_q <= mark_edge;
      if (mark_edge) begin
        mark_count_q <= take_sample ? count : token_q.count;
        mark_phase_q <= slot_phase_i;
      end
    end
  end

  assign time_mark_count_o = mark_count_q;
  assign time_mark_phase_o = mark_phase_q;
  assign time_mark_irq_o   = mark_capture_q;

  // Queue epoch and time-mark events, which cannot wait
  event_t epoch_event;
  event_t mark_event;
  logic   epoch_event_valid_q;
  logic   pending_mark_q;

  always_comb begin
    epoch_event = '0;
    epoch_event.event_type = EV_EPOCH;
    epoch_event.word1 = 32'(epoch_number_q);
    epoch_event.words23 = epoch_count_q;

    mark_event = '0;
    mark_event.event_type = EV_TIME_MARK;
    mark_event.word1 = 32'(mark_phase_q);
    mark_event.words23 = mark_count_q;
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      epoch_event_valid_q <= 1'b0;
      pending_mark_q      <= 1'b0;
    end else begin
      epoch_event_valid_q <= epoch_mark;
      pending_mark_q      <= mark_capture_q && epoch_event_valid_q;
    end
  end

  assign ev_valid_o = epoch_event_valid_q || mark_capture_q || pending_mark_q;
  assign ev_o = epoch_event_valid_q ? epoch_event : mark_event;

  logic unused_ready;
  assign unused_ready = ev_ready_i;

  `AZ_ASSERT(token_follows_slot, core_clk_i, core_rst_ni, token_valid_q |-> $past
                                                          (slot_start_i && slot_i.present))

  `AZ_ASSERT(epoch_mark_has_event, core_clk_i, core_rst_ni,
             token_valid_q && token_q.epoch |-> epoch_event_valid_q)

  `AZ_COVER(epoch_marked, core_clk_i, core_rst_ni, token_valid_q && token_q.epoch)

  `AZ_COVER(pps_edge, core_clk_i, core_rst_ni, pps_irq_o)

endmodule
