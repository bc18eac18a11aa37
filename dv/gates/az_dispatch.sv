// Routed dispatcher in place of the RTL

`include "az_assert.svh"

`ifndef AZ_NETLIST_NUM_BANDS
`define AZ_NETLIST_NUM_BANDS 3
`endif
`ifndef AZ_NETLIST_HAS_WEIL
`define AZ_NETLIST_HAS_WEIL 0
`endif
`ifndef AZ_NETLIST_HAS_LOOP
`define AZ_NETLIST_HAS_LOOP 0
`endif
`ifndef AZ_NETLIST_HAS_ACQ
`define AZ_NETLIST_HAS_ACQ 0
`endif
`ifndef AZ_NETLIST_HAS_BSYNC
`define AZ_NETLIST_HAS_BSYNC 0
`endif

module az_dispatch
  import az_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3,
    parameter bit HAS_WEIL = 1'b0,
    parameter bit HAS_LOOP = 1'b0,
    parameter bit HAS_ACQ = 1'b0,
    parameter bit HAS_BSYNC = 1'b0
) (
    input logic core_clk_i,
    input logic core_rst_ni,

    input  logic             cmd_valid_i,
    input  cmd_entry_t       cmd_i,
    output logic             cmd_ready_o,
    output logic             busy_o,
    output logic       [7:0] opcode_o,
    output logic             reject_o,

    input logic         [     COUNT_W-1:0] sample_count_i,
    input logic         [SLOT_PHASE_W-1:0] slot_phase_i,
    input chan_status_t [NUM_CHANNELS-1:0] chan_status_i,

    output logic        codeng_cmd_valid_o,
    output codeng_cmd_t codeng_cmd_o,
    input  logic        codeng_cmd_ready_i,
    input  logic        codeng_cmd_done_i,

    output logic        sec_wr_valid_o,
    output logic [ 1:0] sec_wr_slot_o,
    output logic [ 4:0] sec_wr_word_o,
    output logic [63:0] sec_wr_data_o,

    output logic                         chan_cmd_valid_o,
    output chan_cmd_t                    chan_cmd_o,
    output logic      [CMD_NUMBER_W-1:0] chan_cmd_number_o,
    input  logic                         chan_cmd_ready_i,

    output logic       epoch_cfg_valid_o,
    output epoch_cfg_t epoch_cfg_o,
    output logic       pps_cfg_valid_o,
    output pps_cfg_t   pps_cfg_o,

    output logic                  rd_cmd_valid_o,
    output logic [AXI_ADDR_W-1:0] rd_cmd_addr_o,
    output logic [          15:0] rd_cmd_words_o,
    input  logic                  rd_cmd_ready_i,
    input  logic                  rd_data_valid_i,
    output logic                  rd_data_ready_o,
    input  logic [AXI_DATA_W-1:0] rd_data_i,
    input  logic                  rd_data_last_i,
    input  logic                  rd_data_error_i,

    output logic     acq_job_valid_o,
    output acq_job_t acq_job_o,
    input  logic     acq_job_ready_i,
    input  logic     acq_queue_full_i,
    input  logic     acq_busy_i,

    output logic      weil_cmd_valid_o,
    output weil_cmd_t weil_cmd_o,
    input  logic      weil_cmd_ready_i,
    input  logic      weil_done_i,
    input  logic      weil_done_error_i,

    output logic        load_valid_o,
    output logic [63:0] load_data_o,
    output logic        load_last_o,
    output logic        load_error_o,
    input  logic        load_ready_i,

    output logic      loop_cmd_valid_o,
    output loop_cmd_t loop_cmd_o,
    input  logic      loop_cmd_ready_i,

    output logic       bsync_cmd_valid_o,
    output bsync_cmd_t bsync_cmd_o,
    input  logic       bsync_cmd_ready_i,
    input  logic       bsync_slots_full_i,
    input  logic       bsync_search_busy_i,

    output logic   ev_valid_o,
    output event_t ev_o,
    input  logic   ev_ready_i
);

  localparam int unsigned MIN_CYCLES = 10;

  localparam bit [3:0] UNITS = {HAS_WEIL, HAS_LOOP, HAS_ACQ, HAS_BSYNC};
  localparam bit [3:0] LAYOUT_UNITS = {
    1'(`AZ_NETLIST_HAS_WEIL),
    1'(`AZ_NETLIST_HAS_LOOP),
    1'(`AZ_NETLIST_HAS_ACQ),
    1'(`AZ_NETLIST_HAS_BSYNC)
  };

  // Refuse parameters other than those of the layout
  initial begin
    if (NUM_BANDS != `AZ_NETLIST_NUM_BANDS || UNITS != LAYOUT_UNITS) begin
      $display("layout: NUM_BANDS=%0d HAS_WEIL=%0d HAS_LOOP=%0d HAS_ACQ=%0d HAS_BSYNC=%0d",
               `AZ_NETLIST_NUM_BANDS, LAYOUT_UNITS[3], LAYOUT_UNITS[2], LAYOUT_UNITS[1],
               LAYOUT_UNITS[0]);
      $fatal(1, "the testbench asks for parameters other than those of the routed dispatcher");
    end
  end

  az_dispatch_netlist u_netlist (
      .core_clk_i         (core_clk_i),
      .core_rst_ni        (core_rst_ni),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_i              (cmd_i),
      .cmd_ready_o        (cmd_ready_o),
      .busy_o             (busy_o),
      .opcode_o           (opcode_o),
      .reject_o           (reject_o),
      .sample_count_i     (sample_count_i),
      .slot_phase_i       (slot_phase_i),
      .chan_status_i      (chan_status_i),
      .codeng_cmd_valid_o (codeng_cmd_valid_o),
      .codeng_cmd_o       (codeng_cmd_o),
      .codeng_cmd_ready_i (codeng_cmd_ready_i),
      .codeng_cmd_done_i  (codeng_cmd_done_i),
      .sec_wr_valid_o     (sec_wr_valid_o),
      .sec_wr_slot_o      (sec_wr_slot_o),
      .sec_wr_word_o      (sec_wr_word_o),
      .sec_wr_data_o      (sec_wr_data_o),
      .chan_cmd_valid_o   (chan_cmd_valid_o),
      .chan_cmd_o         (chan_cmd_o),
      .chan_cmd_number_o  (chan_cmd_number_o),
      .chan_cmd_ready_i   (chan_cmd_ready_i),
      .epoch_cfg_valid_o  (epoch_cfg_valid_o),
      .epoch_cfg_o        (epoch_cfg_o),
      .pps_cfg_valid_o    (pps_cfg_valid_o),
      .pps_cfg_o          (pps_cfg_o),
      .rd_cmd_valid_o     (rd_cmd_valid_o),
      .rd_cmd_addr_o      (rd_cmd_addr_o),
      .rd_cmd_words_o     (rd_cmd_words_o),
      .rd_cmd_ready_i     (rd_cmd_ready_i),
      .rd_data_valid_i    (rd_data_valid_i),
      .rd_data_ready_o    (rd_data_ready_o),
      .rd_data_i          (rd_data_i),
      .rd_data_last_i     (rd_data_last_i),
      .rd_data_error_i    (rd_data_error_i),
      .acq_job_valid_o    (acq_job_valid_o),
      .acq_job_o          (acq_job_o),
      .acq_job_ready_i    (acq_job_ready_i),
      .acq_queue_full_i   (acq_queue_full_i),
      .acq_busy_i         (acq_busy_i),
      .weil_cmd_valid_o   (weil_cmd_valid_o),
      .weil_cmd_o         (weil_cmd_o),
      .weil_cmd_ready_i   (weil_cmd_ready_i),
      .weil_done_i        (weil_done_i),
      .weil_done_error_i  (weil_done_error_i),
      .load_valid_o       (load_valid_o),
      .load_data_o        (load_data_o),
      .load_last_o        (load_last_o),
      .load_error_o       (load_error_o),
      .load_ready_i       (load_ready_i),
      .loop_cmd_valid_o   (loop_cmd_valid_o),
      .loop_cmd_o         (loop_cmd_o),
      .loop_cmd_ready_i   (loop_cmd_ready_i),
      .bsync_cmd_valid_o  (bsync_cmd_valid_o),
      .bsync_cmd_o        (bsync_cmd_o),
      .bsync_cmd_ready_i  (bsync_cmd_ready_i),
      .bsync_slots_full_i (bsync_slots_full_i),
      .bsync_search_busy_i(bsync_search_busy_i),
      .ev_valid_o         (ev_valid_o),
      .ev_o               (ev_o),
      .ev_ready_i         (ev_ready_i)
  );

  // Check from the first core-clock edge after the first core reset
  logic reset_seen;
  logic checked;

  initial reset_seen = 1'b0;
  always @(core_rst_ni) if (core_rst_ni === 1'b0) reset_seen = 1'b1;
  assign checked = reset_seen && core_rst_ni;

  // Command port and status
  `AZ_ASSERT_INIT(az_cmd_ready_known, core_clk_i, checked, !$isunknown(cmd_ready_o))
  `AZ_ASSERT_INIT(az_busy_known, core_clk_i, checked, !$isunknown(busy_o))
  `AZ_ASSERT_INIT(az_opcode_known, core_clk_i, checked, !$isunknown(opcode_o))
  `AZ_ASSERT_INIT(az_reject_known, core_clk_i, checked, !$isunknown(reject_o))

  // Request strobes and ready
  `AZ_ASSERT_INIT(az_codeng_cmd_valid_known, core_clk_i, checked, !$isunknown(codeng_cmd_valid_o))
  `AZ_ASSERT_INIT(az_sec_wr_valid_known, core_clk_i, checked, !$isunknown(sec_wr_valid_o))
  `AZ_ASSERT_INIT(az_chan_cmd_valid_known, core_clk_i, checked, !$isunknown(chan_cmd_valid_o))
  `AZ_ASSERT_INIT(az_epoch_cfg_valid_known, core_clk_i, checked, !$isunknown(epoch_cfg_valid_o))
  `AZ_ASSERT_INIT(az_pps_cfg_valid_known, core_clk_i, checked, !$isunknown(pps_cfg_valid_o))
  `AZ_ASSERT_INIT(az_rd_cmd_valid_known, core_clk_i, checked, !$isunknown(rd_cmd_valid_o))
  `AZ_ASSERT_INIT(az_rd_data_ready_known, core_clk_i, checked, !$isunknown(rd_data_ready_o))
  `AZ_ASSERT_INIT(az_acq_job_valid_known, core_clk_i, checked, !$isunknown(acq_job_valid_o))
  `AZ_ASSERT_INIT(az_weil_cmd_valid_known, core_clk_i, checked, !$isunknown(weil_cmd_valid_o))
  `AZ_ASSERT_INIT(az_load_valid_known, core_clk_i, checked, !$isunknown(load_valid_o))
  `AZ_ASSERT_INIT(az_loop_cmd_valid_known, core_clk_i, checked, !$isunknown(loop_cmd_valid_o))
  `AZ_ASSERT_INIT(az_bsync_cmd_valid_known, core_clk_i, checked, !$isunknown(bsync_cmd_valid_o))
  `AZ_ASSERT_INIT(az_ev_valid_known, core_clk_i, checked, !$isunknown(ev_valid_o))

  // Payloads while their strobe is asserted
  `AZ_ASSERT_INIT(az_codeng_cmd_known, core_clk_i, checked, codeng_cmd_valid_o |-> !$isunknown
                                                            (codeng_cmd_o))
  `AZ_ASSERT_INIT(az_sec_wr_known, core_clk_i, checked,
                  sec_wr_valid_o |-> !$isunknown({sec_wr_slot_o, sec_wr_word_o, sec_wr_data_o}))
  `AZ_ASSERT_INIT(az_chan_cmd_known, core_clk_i, checked, chan_cmd_valid_o |-> !$isunknown
                                                          ({chan_cmd_o, chan_cmd_number_o}))
  `AZ_ASSERT_INIT(az_epoch_cfg_known, core_clk_i, checked, epoch_cfg_valid_o |-> !$isunknown
                                                           (epoch_cfg_o))
  `AZ_ASSERT_INIT(az_pps_cfg_known, core_clk_i, checked, pps_cfg_valid_o |-> !$isunknown(pps_cfg_o))
  `AZ_ASSERT_INIT(az_rd_cmd_known, core_clk_i, checked, rd_cmd_valid_o |-> !$isunknown
                                                        ({rd_cmd_addr_o, rd_cmd_words_o}))
  `AZ_ASSERT_INIT(az_acq_job_known, core_clk_i, checked, acq_job_valid_o |-> !$isunknown(acq_job_o))
  `AZ_ASSERT_INIT(az_weil_cmd_known, core_clk_i, checked, weil_cmd_valid_o |-> !$isunknown
                                                          (weil_cmd_o))
  `AZ_ASSERT_INIT(az_load_known, core_clk_i, checked, load_valid_o |-> !$isunknown
                                                      ({load_data_o, load_last_o, load_error_o}))
  `AZ_ASSERT_INIT(az_loop_cmd_known, core_clk_i, checked, loop_cmd_valid_o |-> !$isunknown
                                                          (loop_cmd_o))
  `AZ_ASSERT_INIT(az_bsync_cmd_known, core_clk_i, checked, bsync_cmd_valid_o |-> !$isunknown
                                                           (bsync_cmd_o))
  `AZ_ASSERT_INIT(az_ev_known, core_clk_i, checked, ev_valid_o |-> !$isunknown(ev_o))

  az_known_count #(
      .UNIT      ("dispatcher"),
      .MIN_CYCLES(MIN_CYCLES)
  ) u_known_count (
      .clk_i    (core_clk_i),
      .checked_i(checked)
  );

endmodule
