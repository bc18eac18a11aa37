// Free-input proof harness

module az_corr_free_fv #(
    parameter int unsigned NUM_SLICES = 2,
    parameter int unsigned CONTEXTS_PER_SLICE = 2,
    parameter int unsigned NUM_BANDS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                                  token_valid_i,
    input az_pkg::slot_token_t                                   token_i,
    input logic                     [az_pkg::EPOCH_NUMBER_W-1:0] epoch_number_i,
    input logic                                                  cmd_valid_i,
    input az_pkg::chan_cmd_t                                     cmd_i,
    input logic                     [  az_pkg::CMD_NUMBER_W-1:0] cmd_number_i,
    input logic                                                  rate_valid_i,
    input az_pkg::rate_write_t                                   rate_i,
    input logic                                                  sec_phase_valid_i,
    input az_pkg::sec_phase_write_t                              sec_phase_i,
    input logic                                                  refill_req_ready_i,
    input logic                                                  refill_rsp_valid_i,
    input az_pkg::refill_rsp_t                                   refill_rsp_i,
    input logic                                                  sec_req_ready_i,
    input logic                                                  sec_rsp_valid_i,
    input az_pkg::sec_rsp_t                                      sec_rsp_i,
    input logic                                                  loop_dump_ready_i,
    input logic                                                  bsync_dump_ready_i,
    input logic                                                  ring_dump_ready_i,
    input logic                                                  meas_ready_i,
    input logic                                                  dump_lost_status_i,
    input logic                                                  ev_ready_i
);

  // Leave every input free, bounded only by the environment's assumptions
  az_corr_fv_env #(
      .NUM_SLICES        (NUM_SLICES),
      .CONTEXTS_PER_SLICE(CONTEXTS_PER_SLICE),
      .NUM_BANDS         (NUM_BANDS)
  ) u_env (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .token_valid_i     (token_valid_i),
      .token_i           (token_i),
      .epoch_number_i    (epoch_number_i),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_i             (cmd_i),
      .cmd_number_i      (cmd_number_i),
      .rate_valid_i      (rate_valid_i),
      .rate_i            (rate_i),
      .sec_phase_valid_i (sec_phase_valid_i),
      .sec_phase_i       (sec_phase_i),
      .refill_req_ready_i(refill_req_ready_i),
      .refill_rsp_valid_i(refill_rsp_valid_i),
      .refill_rsp_i      (refill_rsp_i),
      .sec_req_ready_i   (sec_req_ready_i),
      .sec_rsp_valid_i   (sec_rsp_valid_i),
      .sec_rsp_i         (sec_rsp_i),
      .loop_dump_ready_i (loop_dump_ready_i),
      .bsync_dump_ready_i(bsync_dump_ready_i),
      .ring_dump_ready_i (ring_dump_ready_i),
      .meas_ready_i      (meas_ready_i),
      .dump_lost_status_i(dump_lost_status_i),
      .ev_ready_i        (ev_ready_i)
  );

endmodule
