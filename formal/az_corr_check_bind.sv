// Correlator checker binds

`ifndef AZ_REFILL_BOUND
`define AZ_REFILL_BOUND az_pkg::REFILL_DEADLINE
`endif

// Bind every checker in simulation, and one group per proof
`ifdef FORMAL
`ifdef AZ_CHECK_ROTATION
`define AZ_BIND_ROTATION
`endif
`ifdef AZ_CHECK_REFILL
`define AZ_BIND_REFILL
`endif
`else
`define AZ_BIND_ROTATION
`define AZ_BIND_REFILL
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

`ifdef AZ_BIND_REFILL
bind az_corr_slice az_corr_refill_check #(
    .SLICE_INDEX (SLICE_INDEX),
    .CONTEXTS    (CONTEXTS),
    .REFILL_BOUND(`AZ_REFILL_BOUND)
) u_refill_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .gen_i             (gen),
    .need_i            (need_q),
    .loaded_i          (loaded_q),
    .outstanding_i     (outstanding_q),
    .issue_i           (refill_issue),
    .issue_context_i   (refill_issue_context),
    .issue_half_i      (refill_issue_half),
    .request_valid_i   (refill_req_valid_o),
    .request_ready_i   (refill_req_ready_i),
    .request_i         (refill_req_o),
    .response_valid_i  (refill_rsp_valid_i),
    .response_context_i(refill_rsp_context_i),
    .tap_read_i        (u_datapath.p4_alive),
    .tap_context_i     (u_datapath.window_context_o),
    .leading_half_i    (u_datapath.leading_half),
    .trailing_half_i   (u_datapath.trailing_half)
);

bind az_corr az_corr_refill_port_check #(
    .NUM_SLICES(NUM_SLICES),
    .CONTEXTS  (CONTEXTS_PER_SLICE)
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
`endif
