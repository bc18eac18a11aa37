// Code engine and code RAM testbench

module az_weil_tb
  import az_pkg::*;
  import az_codeng_pkg::*;
(
    input  logic                           core_clk_i,
    input  logic                           core_rst_ni,
    input  logic                           cmd_valid_i,
    input  codeng_cmd_t                    cmd_i,
    output logic                           cmd_ready_o,
    output logic                           cmd_done_o,
    input  logic                           refill_req_valid_i,
    input  refill_req_t                    refill_req_i,
    output logic                           refill_req_ready_o,
    output logic                           refill_rsp_valid_o,
    output refill_rsp_t                    refill_rsp_o,
    input  logic                           acq_code_req_valid_i,
    input  acq_code_req_t                  acq_code_req_i,
    output logic                           acq_code_req_ready_o,
    output logic                           acq_code_rsp_valid_o,
    output logic          [HALF_CHIPS-1:0] acq_code_rsp_o,
    input  logic                           weil_cmd_valid_i,
    input  weil_cmd_t                      weil_cmd_i,
    output logic                           weil_cmd_ready_o,
    input  logic                           load_valid_i,
    input  logic          [AXI_DATA_W-1:0] load_data_i,
    input  logic                           load_last_i,
    input  logic                           load_error_i,
    output logic                           load_ready_o,
    output logic                           weil_done_o,
    output logic                           weil_done_error_o,
    output logic                           code_ram_writing_o,
    input  logic                           probe_i,
    input  logic                           probe_req_valid_i,
    input  weil_req_t                      probe_req_i,
    output logic                           probe_req_ready_o,
    output logic                           probe_rsp_valid_o,
    output weil_rsp_t                      probe_rsp_o
);

  logic      weil_req_valid;
  weil_req_t weil_req;
  logic      weil_req_ready;
  logic      weil_rsp_valid;
  weil_rsp_t weil_rsp;
  logic      weil_rsp_ready;
  logic      window_req_valid;
  weil_req_t window_req;
  logic      window_req_ready;
  logic      window_rsp_valid;
  logic      window_rsp_ready;

  // Unused secondary-code port
  /* verilator lint_off UNUSEDSIGNAL */
  logic      sec_req_ready;
  logic      sec_rsp_valid;
  sec_rsp_t  sec_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  az_codeng u_codeng (
      .core_clk_i          (core_clk_i),
      .core_rst_ni         (core_rst_ni),
      .cmd_valid_i         (cmd_valid_i),
      .cmd_i               (cmd_i),
      .cmd_ready_o         (cmd_ready_o),
      .cmd_done_o          (cmd_done_o),
      .refill_req_valid_i  (refill_req_valid_i),
      .refill_req_i        (refill_req_i),
      .refill_req_ready_o  (refill_req_ready_o),
      .refill_rsp_valid_o  (refill_rsp_valid_o),
      .refill_rsp_o        (refill_rsp_o),
      .sec_req_valid_i     (1'b0),
      .sec_req_i           ('0),
      .sec_req_ready_o     (sec_req_ready),
      .sec_rsp_valid_o     (sec_rsp_valid),
      .sec_rsp_o           (sec_rsp),
      .sec_wr_valid_i      (1'b0),
      .sec_wr_slot_i       ('0),
      .sec_wr_word_i       ('0),
      .sec_wr_data_i       ('0),
      .acq_code_req_valid_i(acq_code_req_valid_i),
      .acq_code_req_i      (acq_code_req_i),
      .acq_code_req_ready_o(acq_code_req_ready_o),
      .acq_code_rsp_valid_o(acq_code_rsp_valid_o),
      .acq_code_rsp_o      (acq_code_rsp_o),
      .weil_req_valid_o    (weil_req_valid),
      .weil_req_o          (weil_req),
      .weil_req_ready_i    (weil_req_ready),
      .weil_rsp_valid_i    (weil_rsp_valid),
      .weil_rsp_i          (weil_rsp),
      .weil_rsp_ready_o    (weil_rsp_ready)
  );

  // Hand the window port to the probe, which takes every response
  assign window_req_valid = probe_i ? probe_req_valid_i : weil_req_valid;
  assign window_req = probe_i ? probe_req_i : weil_req;
  assign weil_req_ready = window_req_ready && !probe_i;
  assign probe_req_ready_o = window_req_ready;
  assign window_rsp_ready = probe_i || weil_rsp_ready;
  assign weil_rsp_valid = window_rsp_valid && !probe_i;
  assign probe_rsp_valid_o = window_rsp_valid && probe_i;
  assign probe_rsp_o = weil_rsp;

  az_weil u_weil (
      .core_clk_i        (core_clk_i),
      .core_rst_ni       (core_rst_ni),
      .cmd_valid_i       (weil_cmd_valid_i),
      .cmd_i             (weil_cmd_i),
      .cmd_ready_o       (weil_cmd_ready_o),
      .load_valid_i      (load_valid_i),
      .load_data_i       (load_data_i),
      .load_last_i       (load_last_i),
      .load_error_i      (load_error_i),
      .load_ready_o      (load_ready_o),
      .done_o            (weil_done_o),
      .done_error_o      (weil_done_error_o),
      .code_ram_writing_o(code_ram_writing_o),
      .window_req_valid_i(window_req_valid),
      .window_req_i      (window_req),
      .window_req_ready_o(window_req_ready),
      .window_rsp_valid_o(window_rsp_valid),
      .window_rsp_o      (weil_rsp),
      .window_rsp_ready_i(window_rsp_ready)
  );

endmodule
