// Correlator checker binds

// Hold every time bound to the refill deadline unless a proof names its own
`ifndef AZ_REFILL_BOUND
`define AZ_REFILL_BOUND az_pkg::REFILL_DEADLINE
`endif
`ifndef AZ_ISSUE_BOUND
`define AZ_ISSUE_BOUND az_pkg::REFILL_DEADLINE
`endif
`ifndef AZ_BEYOND_BOUND
`define AZ_BEYOND_BOUND az_pkg::REFILL_DEADLINE
`endif
`ifndef AZ_REQUEST_WAIT
`define AZ_REQUEST_WAIT az_pkg::REFILL_DEADLINE
`endif
`ifndef AZ_RESPONSE_LATENCY
`define AZ_RESPONSE_LATENCY az_pkg::REFILL_DEADLINE
`endif

// Bind every checker in simulation, and one group per proof
`ifdef FORMAL
`ifdef AZ_CHECK_ROTATION
`define AZ_BIND_ROTATION
`endif
`ifdef AZ_CHECK_REFILL
`define AZ_BIND_REFILL
`endif
`ifdef AZ_CHECK_BAND
`define AZ_BIND_BAND
`endif
`else
`define AZ_BIND_ROTATION
`define AZ_BIND_REFILL
`define AZ_BIND_BAND
`endif

`ifdef AZ_BIND_ROTATION
bind az_corr_slice az_corr_rotation_check #(
    .CONTEXTS(CONTEXTS)
) u_rotation_check (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .slot_start_i         (token_valid_i && token_i.present),
    .read_i               (sequence_busy_q),
    .read_context_i       (sequence_context_q),
    .keep_i               (p2_write),
    .keep_context_i       (p2_context_q),
    .write_back_valid_i   (u_datapath.p5_valid_q),
    .write_back_context_i (u_datapath.p5_context_q),
    .state_write_i        (state_write),
    .state_write_context_i(state_write_context)
);
`endif

`ifdef AZ_BIND_BAND
bind az_corr_slice az_corr_band_check #(
    .CONTEXTS (CONTEXTS),
    .NUM_BANDS(NUM_BANDS)
) u_band_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .select_context_i(sequence_context_q),
    .select_band_i   (band[sequence_context_q]),
    .sample_valid_i  (p3_valid_q),
    .sum_write_i     (u_datapath.p7_valid_q)
);
`endif

`ifdef AZ_BIND_REFILL
bind az_corr_slice az_corr_refill_check #(
    .SLICE_INDEX (SLICE_INDEX),
    .CONTEXTS    (CONTEXTS),
    .REFILL_BOUND(`AZ_REFILL_BOUND),
    .ISSUE_BOUND (`AZ_ISSUE_BOUND),
    .BEYOND_BOUND(`AZ_BEYOND_BOUND)
) u_refill_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .gen_i             (gen),
    .armed_i           (armed),
    .active_i          (active),
    .need_i            (need_q),
    .loaded_i          (loaded_q),
    .outstanding_i     (outstanding_q),
    .start_i           (cmd_start),
    .start_context_i   (cmd_context),
    .start_gen_i       (u_control.cmd_q.gen),
    .command_valid_i   (u_control.cmd_valid_q),
    .command_select_i  (u_control.cmd_select_q),
    .pending_start_i   (u_control.cmd_valid_q && u_control.cmd_q.op == az_pkg::CHAN_OP_START),
    .pending_context_i (cmd_context),
    .pending_gen_i     (u_control.cmd_q.gen),
    .staged_i          (u_control.stage_valid_q),
    .staged_context_i  (stage_context),
    .initialised_i     (u_control.init_done_q),
    .activate_i        (p2_starting),
    .activate_context_i(p2_context_q),
    .free_i            (trigger_valid),
    .free_context_i    (trigger_context),
    .slot_start_i      (token_valid_i && token_i.present),
    .sequence_valid_i  (sequence_busy_q),
    .sequence_context_i(sequence_context_q),
    .stored_i          (u_state_ram.gen_flops.memory_q),
    .stage_valid_i     ({p3_valid_q, p2_valid_q, p1_valid_q}),
    .stage_context_i   ({p3_context_q, p2_context_q, p1_context_q}),
    .stage_position_i  ({p3_state_q.window_pos, p2_state_q.window_pos, p1_state.window_pos}),
    .read_valid_i      (u_datapath.p4_valid_q),
    .read_alive_i      (u_datapath.p4_alive),
    .read_context_i    (u_datapath.p4_context_q),
    .read_position_i   (u_datapath.p4_state_q.window_pos),
    .next_position_i   (u_datapath.p4_next.window_pos),
    .write_valid_i     (state_write),
    .write_context_i   (state_write_context),
    .write_position_i  (state_write_data.window_pos),
    .issue_i           (refill_issue),
    .issue_context_i   (refill_issue_context),
    .issue_half_i      (refill_issue_half),
    .request_valid_i   (refill_req_valid_o),
    .request_ready_i   (refill_req_ready_i),
    .request_i         (refill_req_o),
    .response_valid_i  (refill_rsp_valid_i),
    .response_context_i(refill_rsp_context_i),
    .response_i        (refill_rsp_i),
    .tap_read_i        (u_datapath.p4_alive),
    .tap_context_i     (u_datapath.window_context_o),
    .leading_half_i    (u_datapath.leading_half),
    .trailing_half_i   (u_datapath.trailing_half)
);

bind az_corr az_corr_refill_port_check #(
    .NUM_SLICES      (NUM_SLICES),
    .CONTEXTS        (CONTEXTS_PER_SLICE),
    .REQUEST_WAIT    (`AZ_REQUEST_WAIT),
    .RESPONSE_LATENCY(`AZ_RESPONSE_LATENCY)
) u_refill_port_check (
    .clk_i           (core_clk_i),
    .rst_ni          (core_rst_ni),
    .slice_valid_i   (refill_valid),
    .slice_ready_i   (refill_ready),
    .slice_request_i (refill_req),
    .request_valid_i (refill_req_valid_o),
    .request_ready_i (refill_req_ready_i),
    .request_i       (refill_req_o),
    .response_valid_i(refill_rsp_valid_i),
    .response_i      (refill_rsp_i),
    .routed_valid_i  (refill_rsp_valid_q),
    .routed_context_i(refill_rsp_context_q)
);

// Link the slice and port checkers' counts of the same waits; the proofs and the unit test run
// 2 slices
bind az_corr az_corr_refill_link_check #(
    .NUM_SLICES  (NUM_SLICES),
    .CONTEXTS    (CONTEXTS_PER_SLICE),
    .ISSUE_BOUND (`AZ_ISSUE_BOUND),
    .BEYOND_BOUND(`AZ_BEYOND_BOUND)
) u_refill_link_check (
    .clk_i(core_clk_i),
    .rst_ni(core_rst_ni),
    .slice_hold_i({
      32'(gen_slice[1].u_slice.u_refill_check.hold_q),
      32'(gen_slice[0].u_slice.u_refill_check.hold_q)
    }),
    .slice_after_i({
      gen_slice[1].u_slice.u_refill_check.beyond_q, gen_slice[0].u_slice.u_refill_check.beyond_q
    }),
    .slice_age_i({
      gen_slice[1].u_slice.u_refill_check.beyond_ages,
      gen_slice[0].u_slice.u_refill_check.beyond_ages
    }),
    .port_hold_i(u_refill_port_check.holds),
    .port_after_i(u_refill_port_check.after_slice),
    .port_age_i(u_refill_port_check.beyond_ages)
);
`endif
