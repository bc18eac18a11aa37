// Host-side testbench top

module tb_host
  import az_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3,
    parameter bit HAS_WEIL = 1'b1,
    parameter bit HAS_LOOP = 1'b1,
    parameter bit WEIL_BUILT = 1'b0,
    parameter bit LOOP_BUILT = 1'b0,
    parameter bit ACQ_BUILT = 1'b0,
    parameter bit BSYNC_BUILT = 1'b0
) (
    input logic core_clk_i,
    input logic core_rst_ni,

    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    output logic [              1:0] s_axil_bresp,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,

    output logic [NUM_BANDS_MAX-1:0] dc_enable_o,
    output logic [              3:0] agc_log2_o,
    input  logic                     running_i,
    input  logic                     gap_i,
    input  logic                     discontinuity_i,
    input  logic [             31:0] agc_mag0_i,
    input  logic [             31:0] agc_mag1_i,
    input  logic [             31:0] agc_mag2_i,
    input  logic [             31:0] agc_sat0_i,
    input  logic [             31:0] agc_sat1_i,
    input  logic [             31:0] agc_sat2_i,
    input  logic [             15:0] dc0_i,
    input  logic [             15:0] dc1_i,
    input  logic [             15:0] dc2_i,

    input logic [     COUNT_W-1:0] sample_count_i,
    input logic [SLOT_PHASE_W-1:0] slot_phase_i,
    input logic [     COUNT_W-1:0] epoch_count_i,
    input logic [     COUNT_W-1:0] time_mark_count_i,
    input logic [SLOT_PHASE_W-1:0] time_mark_phase_i,
    input logic                    pps_irq_i,
    input logic                    time_mark_irq_i,

    output ring_cfg_t    [NUM_RINGS-1:0] ring_cfg_o,
    input  ring_status_t [NUM_RINGS-1:0] ring_status_i,
    input  logic         [NUM_RINGS-1:0] ring_irq_i,
    input  logic         [NUM_RINGS-1:0] ring_error_i,
    input  logic                         events_lost_i,

    input  chan_status_t [NUM_CHANNELS-1:0]       chan_status_i,
    input  logic         [NUM_CHANNELS-1:0]       phase_lock_i,
    input  logic         [NUM_CHANNELS-1:0]       code_lock_i,
    input  logic         [NUM_CHANNELS-1:0]       bsync_running_i,
    input  logic         [NUM_CHANNELS-1:0][15:0] cn0_i,
    input  logic                                  corr_loss_valid_i,
    input  loss_t                                 corr_loss_i,
    output logic                                  dump_lost_status_o,
    input  logic                                  dma_loss_valid_i,
    input  loss_t                                 dma_loss_i,
    output logic                                  copy_lost_status_o,
    input  logic                                  late_start_i,
    input  logic                                  loop_input_lost_i,
    input  logic                                  bsync_input_lost_i,
    input  logic                                  acq_busy_i,
    input  logic         [            15:0]       refill_max_i,
    output logic                                  refill_max_clear_o,
    output logic                                  irq_o,

    output logic               codeng_cmd_valid_o,
    output codeng_cmd_t        codeng_cmd_o,
    input  logic               codeng_cmd_ready_i,
    input  logic               codeng_cmd_done_i,
    output logic               sec_wr_valid_o,
    output logic        [ 1:0] sec_wr_slot_o,
    output logic        [ 4:0] sec_wr_word_o,
    output logic        [63:0] sec_wr_data_o,
    output logic               chan_cmd_valid_o,
    output chan_cmd_t          chan_cmd_o,
    input  logic               chan_cmd_ready_i,
    output logic               epoch_cfg_valid_o,
    output epoch_cfg_t         epoch_cfg_o,
    output logic               pps_cfg_valid_o,
    output pps_cfg_t           pps_cfg_o,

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

    output logic             weil_cmd_valid_o,
    output weil_cmd_t        weil_cmd_o,
    input  logic             weil_cmd_ready_i,
    input  logic             weil_done_i,
    input  logic             weil_done_error_i,
    output logic             load_valid_o,
    output logic      [63:0] load_data_o,
    output logic             load_last_o,
    output logic             load_error_o,
    input  logic             load_ready_i,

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
    input  logic   ev_ready_i,

    output logic [1:0] num_bands_o,
    output logic [3:0] units_o
);

  localparam bit WEIL_PRESENT = HAS_WEIL && WEIL_BUILT;
  localparam bit LOOP_PRESENT = HAS_LOOP && LOOP_BUILT;

  logic cmd_valid;
  cmd_entry_t cmd;
  logic cmd_ready;
  logic dispatch_busy;
  logic [7:0] dispatch_opcode;
  logic cmd_reject;
  logic [NUM_BANDS_MAX-1:0][31:0] agc_mag;
  logic [NUM_BANDS_MAX-1:0][31:0] agc_sat;
  logic [NUM_BANDS_MAX-1:0][15:0] dc;

  // Gather the per-band testbench ports
  assign agc_mag = {agc_mag2_i, agc_mag1_i, agc_mag0_i};
  assign agc_sat = {agc_sat2_i, agc_sat1_i, agc_sat0_i};
  assign dc = {dc2_i, dc1_i, dc0_i};

  az_regs #(
      .NUM_BANDS(NUM_BANDS),
      .HAS_WEIL (WEIL_PRESENT),
      .HAS_LOOP (LOOP_PRESENT)
  ) u_regs (
      .core_clk_i        (core_clk_i),
      .core_rst_ni       (core_rst_ni),
      .s_axil_awaddr_i   (s_axil_awaddr),
      .s_axil_awvalid_i  (s_axil_awvalid),
      .s_axil_awready_o  (s_axil_awready),
      .s_axil_wdata_i    (s_axil_wdata),
      .s_axil_wstrb_i    (s_axil_wstrb),
      .s_axil_wvalid_i   (s_axil_wvalid),
      .s_axil_wready_o   (s_axil_wready),
      .s_axil_bresp_o    (s_axil_bresp),
      .s_axil_bvalid_o   (s_axil_bvalid),
      .s_axil_bready_i   (s_axil_bready),
      .s_axil_araddr_i   (s_axil_araddr),
      .s_axil_arvalid_i  (s_axil_arvalid),
      .s_axil_arready_o  (s_axil_arready),
      .s_axil_rdata_o    (s_axil_rdata),
      .s_axil_rresp_o    (s_axil_rresp),
      .s_axil_rvalid_o   (s_axil_rvalid),
      .s_axil_rready_i   (s_axil_rready),
      .cmd_valid_o       (cmd_valid),
      .cmd_o             (cmd),
      .cmd_ready_i       (cmd_ready),
      .dispatch_busy_i   (dispatch_busy),
      .dispatch_opcode_i (dispatch_opcode),
      .cmd_reject_i      (cmd_reject),
      .dc_enable_o       (dc_enable_o),
      .agc_log2_o        (agc_log2_o),
      .running_i         (running_i),
      .gap_i             (gap_i),
      .discontinuity_i   (discontinuity_i),
      .agc_mag_i         (agc_mag),
      .agc_sat_i         (agc_sat),
      .dc_i              (dc),
      .sample_count_i    (sample_count_i),
      .epoch_count_i     (epoch_count_i),
      .time_mark_count_i (time_mark_count_i),
      .time_mark_phase_i (time_mark_phase_i),
      .pps_irq_i         (pps_irq_i),
      .time_mark_irq_i   (time_mark_irq_i),
      .ring_cfg_o        (ring_cfg_o),
      .ring_status_i     (ring_status_i),
      .ring_irq_i        (ring_irq_i),
      .ring_error_i      (ring_error_i),
      .events_lost_i     (events_lost_i),
      .chan_status_i     (chan_status_i),
      .phase_lock_i      (phase_lock_i),
      .code_lock_i       (code_lock_i),
      .bsync_running_i   (bsync_running_i),
      .cn0_i             (cn0_i),
      .corr_loss_valid_i (corr_loss_valid_i),
      .corr_loss_i       (corr_loss_i),
      .dump_lost_status_o(dump_lost_status_o),
      .dma_loss_valid_i  (dma_loss_valid_i),
      .dma_loss_i        (dma_loss_i),
      .copy_lost_status_o(copy_lost_status_o),
      .late_start_i      (late_start_i),
      .loop_input_lost_i (loop_input_lost_i),
      .bsync_input_lost_i(bsync_input_lost_i),
      .acq_busy_i        (acq_busy_i),
      .refill_max_i      (refill_max_i),
      .refill_max_clear_o(refill_max_clear_o),
      .irq_o             (irq_o)
  );

  az_dispatch #(
      .NUM_BANDS(NUM_BANDS),
      .HAS_WEIL (WEIL_PRESENT),
      .HAS_LOOP (LOOP_PRESENT),
      .HAS_ACQ  (ACQ_BUILT),
      .HAS_BSYNC(BSYNC_BUILT)
  ) u_dispatch (
      .core_clk_i         (core_clk_i),
      .core_rst_ni        (core_rst_ni),
      .cmd_valid_i        (cmd_valid),
      .cmd_i              (cmd),
      .cmd_ready_o        (cmd_ready),
      .busy_o             (dispatch_busy),
      .opcode_o           (dispatch_opcode),
      .reject_o           (cmd_reject),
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
      .chan_cmd_number_o  (),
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

  // Tell the tests the build's band count and units: az_weil, az_loop, az_acq, az_bsync
  assign num_bands_o = 2'(NUM_BANDS);
  assign units_o = {BSYNC_BUILT, ACQ_BUILT, LOOP_PRESENT, WEIL_PRESENT};

  // The protection bits carry nothing here
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

endmodule
