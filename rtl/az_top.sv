// Azurite-GNSS top level

`include "az_assert.svh"

module az_top
  import az_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3,
    parameter bit          HAS_WEIL  = 1'b1,
    parameter bit          HAS_LOOP  = 1'b1
) (
    input logic                   core_clk_i,
    input logic                   core_rst_ni,
    input logic                   fe_clk_i,
    input logic                   fe_rst_ni,
    input logic                   fe_valid_i,
    input logic [NUM_BANDS*8-1:0] fe_sample_i,

    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [              2:0] s_axil_awprot_i,
    input  logic                     s_axil_awvalid_i,
    output logic                     s_axil_awready_o,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb_i,
    input  logic                     s_axil_wvalid_i,
    output logic                     s_axil_wready_o,
    output logic [              1:0] s_axil_bresp_o,
    output logic                     s_axil_bvalid_o,
    input  logic                     s_axil_bready_i,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [              2:0] s_axil_arprot_i,
    input  logic                     s_axil_arvalid_i,
    output logic                     s_axil_arready_o,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,

    output logic [    AXI_ID_W-1:0] m_axi_awid_o,
    output logic [  AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic                    m_axi_awlock_o,
    output logic [             3:0] m_axi_awcache_o,
    output logic [             2:0] m_axi_awprot_o,
    output logic [             3:0] m_axi_awqos_o,
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    input  logic [    AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [             1:0] m_axi_bresp_i,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    output logic [    AXI_ID_W-1:0] m_axi_arid_o,
    output logic [  AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [             7:0] m_axi_arlen_o,
    output logic [             2:0] m_axi_arsize_o,
    output logic [             1:0] m_axi_arburst_o,
    output logic                    m_axi_arlock_o,
    output logic [             3:0] m_axi_arcache_o,
    output logic [             2:0] m_axi_arprot_o,
    output logic [             3:0] m_axi_arqos_o,
    output logic                    m_axi_arvalid_o,
    input  logic                    m_axi_arready_i,
    input  logic [    AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [  AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [             1:0] m_axi_rresp_i,
    input  logic                    m_axi_rlast_i,
    input  logic                    m_axi_rvalid_i,
    output logic                    m_axi_rready_o,

    output logic irq_o,
    output logic pps_o,
    input  logic time_mark_i
);

  // Synchronize the core reset release
  logic core_rst_n;

  az_reset_sync u_core_reset_sync (
      .clk_i (core_clk_i),
      .rst_ni(core_rst_ni),
      .rst_no(core_rst_n)
  );

  // Front end and slot sequencer
  logic [NUM_BANDS_MAX-1:0] dc_enable;
  logic [3:0] agc_log2;
  logic [COUNT_W-1:0] sample_count;
  logic slot_start;
  logic [SLOT_PHASE_W-1:0] slot_phase;
  fe_slot_t slot;
  logic running;
  logic fe_in_reset;
  logic sample_gap;
  logic discontinuity;
  logic [NUM_BANDS_MAX-1:0][31:0] agc_mag;
  logic [NUM_BANDS_MAX-1:0][31:0] agc_sat;
  logic [NUM_BANDS_MAX-1:0][15:0] dc_estimate;
  logic [NUM_EVENT_SOURCES-1:0] ev_valid;
  event_t [NUM_EVENT_SOURCES-1:0] ev;
  logic [NUM_EVENT_SOURCES-1:0] ev_ready;
  logic capture_valid;
  snap_capture_t capture;
  logic capture_ready;
  logic capture_abort;
  logic capture_discontinuity;
  logic [31:0] snap_invalid;
  logic snap_valid;
  sample_t snap_sample;
  logic snap_first;
  logic [COUNT_W-1:0] snap_count;

  az_fe #(
      .NUM_BANDS(NUM_BANDS)
  ) u_fe (
      .fe_clk_i               (fe_clk_i),
      .fe_rst_ni              (fe_rst_ni),
      .fe_valid_i             (fe_valid_i),
      .fe_sample_i            (fe_sample_i),
      .core_clk_i             (core_clk_i),
      .core_rst_ni            (core_rst_n),
      .dc_enable_i            (dc_enable),
      .agc_log2_i             (agc_log2),
      .sample_count_i         (sample_count),
      .slot_start_o           (slot_start),
      .slot_phase_o           (slot_phase),
      .slot_o                 (slot),
      .running_o              (running),
      .fe_in_reset_o          (fe_in_reset),
      .gap_o                  (sample_gap),
      .discontinuity_o        (discontinuity),
      .agc_mag_o              (agc_mag),
      .agc_sat_o              (agc_sat),
      .dc_o                   (dc_estimate),
      .ev_valid_o             (ev_valid[EVSRC_FE]),
      .ev_o                   (ev[EVSRC_FE]),
      .ev_ready_i             (ev_ready[EVSRC_FE]),
      .capture_valid_i        (capture_valid),
      .capture_i              (capture),
      .capture_ready_o        (capture_ready),
      .capture_abort_o        (capture_abort),
      .capture_discontinuity_o(capture_discontinuity),
      .snap_invalid_o         (snap_invalid),
      .snap_valid_o           (snap_valid),
      .snap_sample_o          (snap_sample),
      .snap_first_o           (snap_first),
      .snap_count_o           (snap_count)
  );

  // Time base
  logic token_valid;
  slot_token_t token;
  logic [EPOCH_NUMBER_W-1:0] epoch_number;
  logic epoch_cfg_valid;
  epoch_cfg_t epoch_cfg;
  logic pps_cfg_valid;
  pps_cfg_t pps_cfg;
  logic [COUNT_W-1:0] epoch_count;
  logic [COUNT_W-1:0] time_mark_count;
  logic [SLOT_PHASE_W-1:0] time_mark_phase;
  logic pps_irq;
  logic time_mark_irq;

  az_time u_time (
      .core_clk_i       (core_clk_i),
      .core_rst_ni      (core_rst_n),
      .slot_start_i     (slot_start),
      .slot_phase_i     (slot_phase),
      .slot_i           (slot),
      .fe_in_reset_i    (fe_in_reset),
      .token_valid_o    (token_valid),
      .token_o          (token),
      .epoch_number_o   (epoch_number),
      .epoch_cfg_valid_i(epoch_cfg_valid),
      .epoch_cfg_i      (epoch_cfg),
      .pps_cfg_valid_i  (pps_cfg_valid),
      .pps_cfg_i        (pps_cfg),
      .time_mark_i      (time_mark_i),
      .pps_o            (pps_o),
      .sample_count_o   (sample_count),
      .epoch_count_o    (epoch_count),
      .time_mark_count_o(time_mark_count),
      .time_mark_phase_o(time_mark_phase),
      .pps_irq_o        (pps_irq),
      .time_mark_irq_o  (time_mark_irq),
      .ev_valid_o       (ev_valid[EVSRC_TIME]),
      .ev_o             (ev[EVSRC_TIME]),
      .ev_ready_i       (ev_ready[EVSRC_TIME])
  );

  // Correlator
  logic rate_write_valid;
  rate_write_t rate_write;
  logic rate_write_ready;
  logic sec_phase_valid;
  sec_phase_write_t sec_phase;
  logic sec_phase_ready;
  logic loop_dump_ready;
  logic bsync_dump_ready;
  logic chan_cmd_valid;
  chan_cmd_t chan_cmd;
  logic [CMD_NUMBER_W-1:0] chan_cmd_number;
  logic chan_cmd_ready;
  logic refill_req_valid;
  refill_req_t refill_req;
  logic refill_req_ready;
  logic refill_rsp_valid;
  refill_rsp_t refill_rsp;
  logic sec_req_valid;
  sec_req_t sec_req;
  logic sec_req_ready;
  logic sec_rsp_valid;
  sec_rsp_t sec_rsp;
  logic ring_dump_valid;
  logic ring_dump_ready;
  logic loop_dump_valid;
  logic bsync_dump_valid;
  dump_t dump;
  logic meas_valid;
  meas_t meas;
  logic meas_ready;
  chan_status_t [NUM_CHANNELS-1:0] chan_status;
  logic corr_loss_valid;
  loss_t corr_loss;
  logic dump_lost_status;
  logic late_start;
  logic [REFILL_LATENCY_W-1:0] max_refill_latency;
  logic max_refill_clear;

  az_corr #(
      .NUM_SLICES        (NUM_SLICES),
      .CONTEXTS_PER_SLICE(CONTEXTS_PER_SLICE),
      .NUM_BANDS         (NUM_BANDS)
  ) u_corr (
      .core_clk_i        (core_clk_i),
      .core_rst_ni       (core_rst_n),
      .token_valid_i     (token_valid),
      .token_i           (token),
      .epoch_number_i    (epoch_number),
      .chan_cmd_valid_i  (chan_cmd_valid),
      .chan_cmd_i        (chan_cmd),
      .chan_cmd_number_i (chan_cmd_number),
      .chan_cmd_ready_o  (chan_cmd_ready),
      .rate_write_valid_i(rate_write_valid),
      .rate_write_i      (rate_write),
      .rate_write_ready_o(rate_write_ready),
      .sec_phase_valid_i (sec_phase_valid),
      .sec_phase_i       (sec_phase),
      .sec_phase_ready_o (sec_phase_ready),
      .refill_req_valid_o(refill_req_valid),
      .refill_req_o      (refill_req),
      .refill_req_ready_i(refill_req_ready),
      .refill_rsp_valid_i(refill_rsp_valid && (refill_rsp.channel < CHANNEL_W'(NUM_CHANNELS))),
      .refill_rsp_i      (refill_rsp),
      .refill_max_o      (max_refill_latency),
      .refill_max_clear_i(max_refill_clear),
      .sec_req_valid_o   (sec_req_valid),
      .sec_req_o         (sec_req),
      .sec_req_ready_i   (sec_req_ready),
      .sec_rsp_valid_i   (sec_rsp_valid),
      .sec_rsp_i         (sec_rsp),
      .loop_dump_valid_o (loop_dump_valid),
      .loop_dump_ready_i (loop_dump_ready),
      .bsync_dump_valid_o(bsync_dump_valid),
      .bsync_dump_ready_i(bsync_dump_ready),
      .ring_dump_valid_o (ring_dump_valid),
      .ring_dump_ready_i (ring_dump_ready),
      .dump_o            (dump),
      .meas_valid_o      (meas_valid),
      .meas_o            (meas),
      .meas_ready_i      (meas_ready),
      .chan_status_o     (chan_status),
      .loss_valid_o      (corr_loss_valid),
      .loss_o            (corr_loss),
      .dump_lost_status_i(dump_lost_status),
      .ev_valid_o        (ev_valid[EVSRC_CORR]),
      .ev_o              (ev[EVSRC_CORR]),
      .ev_ready_i        (ev_ready[EVSRC_CORR]),
      .start_ev_valid_o  (ev_valid[EVSRC_START]),
      .start_ev_o        (ev[EVSRC_START]),
      .start_ev_ready_i  (ev_ready[EVSRC_START]),
      .late_start_o      (late_start)
  );

  // Code engine
  logic window_req_valid;
  az_codeng_pkg::weil_req_t window_req;
  logic window_req_ready;
  logic window_rsp_valid;
  az_codeng_pkg::weil_rsp_t window_rsp;
  logic window_rsp_ready;
  logic acq_code_req_valid;
  acq_code_req_t acq_code_req;
  logic acq_code_req_ready;
  logic acq_code_rsp_valid;
  logic [HALF_CHIPS-1:0] acq_code_rsp;
  logic codeng_cmd_valid;
  codeng_cmd_t codeng_cmd;
  logic codeng_cmd_ready;
  logic codeng_cmd_done;
  logic sec_wr_valid;
  logic [1:0] sec_wr_slot;
  logic [4:0] sec_wr_word;
  logic [63:0] sec_wr_data;

  az_codeng u_codeng (
      .core_clk_i          (core_clk_i),
      .core_rst_ni         (core_rst_n),
      .cmd_valid_i         (codeng_cmd_valid),
      .cmd_i               (codeng_cmd),
      .cmd_ready_o         (codeng_cmd_ready),
      .cmd_done_o          (codeng_cmd_done),
      .refill_req_valid_i  (refill_req_valid),
      .refill_req_i        (refill_req),
      .refill_req_ready_o  (refill_req_ready),
      .refill_rsp_valid_o  (refill_rsp_valid),
      .refill_rsp_o        (refill_rsp),
      .sec_req_valid_i     (sec_req_valid),
      .sec_req_i           (sec_req),
      .sec_req_ready_o     (sec_req_ready),
      .sec_rsp_valid_o     (sec_rsp_valid),
      .sec_rsp_o           (sec_rsp),
      .sec_wr_valid_i      (sec_wr_valid),
      .sec_wr_slot_i       (sec_wr_slot),
      .sec_wr_word_i       (sec_wr_word),
      .sec_wr_data_i       (sec_wr_data),
      .acq_code_req_valid_i(acq_code_req_valid),
      .acq_code_req_i      (acq_code_req),
      .acq_code_req_ready_o(acq_code_req_ready),
      .acq_code_rsp_valid_o(acq_code_rsp_valid),
      .acq_code_rsp_o      (acq_code_rsp),
      .weil_req_valid_o    (window_req_valid),
      .weil_req_o          (window_req),
      .weil_req_ready_i    (window_req_ready),
      .weil_rsp_valid_i    (window_rsp_valid),
      .weil_rsp_i          (window_rsp),
      .weil_rsp_ready_o    (window_rsp_ready)
  );

  // Acquisition engine
  logic code_ram_writing;
  logic acq_job_valid;
  acq_job_t acq_job;
  logic acq_job_ready;
  logic acq_queue_full;
  logic acq_busy;

  logic acq_result_valid;
  acq_result_t acq_result;
  logic acq_result_ready;
  logic [SEQ_W-1:0] acq_result_seq;

  az_acq u_acq (
      .core_clk_i             (core_clk_i),
      .core_rst_ni            (core_rst_n),
      .job_valid_i            (acq_job_valid),
      .job_i                  (acq_job),
      .job_ready_o            (acq_job_ready),
      .queue_full_o           (acq_queue_full),
      .busy_o                 (acq_busy),
      .capture_valid_o        (capture_valid),
      .capture_o              (capture),
      .capture_ready_i        (capture_ready),
      .capture_abort_i        (capture_abort),
      .capture_discontinuity_i(capture_discontinuity),
      .snap_invalid_i         (snap_invalid),
      .snap_valid_i           (snap_valid),
      .snap_sample_i          (snap_sample),
      .snap_first_i           (snap_first),
      .snap_count_i           (snap_count),
      .code_req_valid_o       (acq_code_req_valid),
      .code_req_o             (acq_code_req),
      .code_req_ready_i       (acq_code_req_ready),
      .code_rsp_valid_i       (acq_code_rsp_valid),
      .code_rsp_i             (acq_code_rsp),
      .code_ram_writing_i     (code_ram_writing),
      .result_valid_o         (acq_result_valid),
      .result_o               (acq_result),
      .result_ready_i         (acq_result_ready),
      .result_seq_i           (acq_result_seq),
      .sample_count_i         (sample_count),
      .ev_valid_o             (ev_valid[EVSRC_ACQ]),
      .ev_o                   (ev[EVSRC_ACQ]),
      .ev_ready_i             (ev_ready[EVSRC_ACQ])
  );

  // Code RAM
  logic weil_cmd_valid;
  weil_cmd_t weil_cmd;
  logic weil_cmd_ready;
  logic weil_done;
  logic weil_done_error;
  logic load_valid;
  logic [63:0] load_data;
  logic load_last;
  logic load_error;
  logic load_ready;

  if (HAS_WEIL) begin : gen_weil
    az_weil u_weil (
        .core_clk_i        (core_clk_i),
        .core_rst_ni       (core_rst_n),
        .cmd_valid_i       (weil_cmd_valid),
        .cmd_i             (weil_cmd),
        .cmd_ready_o       (weil_cmd_ready),
        .load_valid_i      (load_valid),
        .load_data_i       (load_data),
        .load_last_i       (load_last),
        .load_error_i      (load_error),
        .load_ready_o      (load_ready),
        .done_o            (weil_done),
        .done_error_o      (weil_done_error),
        .code_ram_writing_o(code_ram_writing),
        .window_req_valid_i(window_req_valid),
        .window_req_i      (window_req),
        .window_req_ready_o(window_req_ready),
        .window_rsp_valid_o(window_rsp_valid),
        .window_rsp_o      (window_rsp),
        .window_rsp_ready_i(window_rsp_ready)
    );
  end else begin : gen_weil_absent
    logic unused_weil;
    assign weil_cmd_ready = 1'b0;
    assign weil_done = 1'b0;
    assign weil_done_error = 1'b0;
    assign load_ready = 1'b0;
    assign code_ram_writing = 1'b0;
    assign window_req_ready = 1'b0;
    assign window_rsp_valid = 1'b0;
    assign window_rsp = '0;
    assign unused_weil = ^{
        weil_cmd_valid, weil_cmd, load_valid, load_data, load_last, load_error, window_req_valid,
        window_req, window_rsp_ready
    };
  end

  // Loop engine
  logic loop_cmd_valid;
  loop_cmd_t loop_cmd;
  logic loop_cmd_ready;
  logic [NUM_CHANNELS-1:0] phase_lock;
  logic [NUM_CHANNELS-1:0] code_lock;
  logic [NUM_CHANNELS-1:0][15:0] cn0;
  logic loop_input_lost;

  if (HAS_LOOP) begin : gen_loop
    az_loop u_loop (
        .core_clk_i  (core_clk_i),
        .core_rst_ni (core_rst_n),
        .cmd_valid_i (loop_cmd_valid),
        .cmd_i       (loop_cmd),
        .cmd_ready_o (loop_cmd_ready),
        .dump_valid_i(loop_dump_valid),
        .dump_i      (dump),
        .dump_ready_o(loop_dump_ready),
        .rate_valid_o(rate_write_valid),
        .rate_o      (rate_write),
        .rate_ready_i(rate_write_ready),
        .phase_lock_o(phase_lock),
        .code_lock_o (code_lock),
        .cn0_o       (cn0),
        .input_lost_o(loop_input_lost),
        .ev_valid_o  (ev_valid[EVSRC_LOOP]),
        .ev_o        (ev[EVSRC_LOOP]),
        .ev_ready_i  (ev_ready[EVSRC_LOOP])
    );
  end else begin : gen_loop_absent
    // Without the loop engine the loop branch takes every dump, and firmware closes the loops
    logic unused_loop;
    assign loop_cmd_ready = 1'b0;
    assign loop_dump_ready = 1'b1;
    assign rate_write_valid = 1'b0;
    assign rate_write = '0;
    assign phase_lock = '0;
    assign code_lock = '0;
    assign cn0 = '0;
    assign loop_input_lost = 1'b0;
    assign ev_valid[EVSRC_LOOP] = 1'b0;
    assign ev[EVSRC_LOOP] = '0;
    assign unused_loop = ^{loop_cmd_valid, loop_cmd, loop_dump_valid, rate_write_ready,
                           ev_ready[EVSRC_LOOP]};
  end

  // Bit synchronizer
  logic bsync_cmd_valid;
  bsync_cmd_t bsync_cmd;
  logic bsync_cmd_ready;
  logic bsync_slots_full;
  logic bsync_search_busy;
  logic [NUM_CHANNELS-1:0] bsync_running;
  logic bsync_input_lost;
  logic bsync_late_valid;

  // End the bit syncs and the search of a late start once its event is taken
  assign bsync_late_valid = ev_valid[EVSRC_START] && ev_ready[EVSRC_START];

  az_bsync u_bsync (
      .core_clk_i       (core_clk_i),
      .core_rst_ni      (core_rst_n),
      .cmd_valid_i      (bsync_cmd_valid),
      .cmd_i            (bsync_cmd),
      .cmd_ready_o      (bsync_cmd_ready),
      .slots_full_o     (bsync_slots_full),
      .search_busy_o    (bsync_search_busy),
      .late_valid_i     (bsync_late_valid),
      .late_channel_i   (ev[EVSRC_START].channel),
      .late_gen_i       (ev[EVSRC_START].word1[GEN_W-1:0]),
      .dump_valid_i     (bsync_dump_valid),
      .dump_i           (dump),
      .dump_ready_o     (bsync_dump_ready),
      .sec_wr_valid_i   (sec_wr_valid),
      .sec_wr_slot_i    (sec_wr_slot),
      .sec_wr_word_i    (sec_wr_word),
      .sec_wr_data_i    (sec_wr_data),
      .sec_phase_valid_o(sec_phase_valid),
      .sec_phase_o      (sec_phase),
      .sec_phase_ready_i(sec_phase_ready),
      .running_o        (bsync_running),
      .input_lost_o     (bsync_input_lost),
      .ev_valid_o       (ev_valid[EVSRC_BSYNC]),
      .ev_o             (ev[EVSRC_BSYNC]),
      .ev_ready_i       (ev_ready[EVSRC_BSYNC])
  );

  // Registers and command FIFO
  logic cmd_valid;
  cmd_entry_t cmd;
  logic cmd_ready;
  logic dispatch_busy;
  logic [7:0] dispatch_opcode;
  logic cmd_reject;
  ring_cfg_t [NUM_RINGS-1:0] ring_cfg;
  ring_status_t [NUM_RINGS-1:0] ring_status;
  logic [NUM_RINGS-1:0] ring_irq;
  logic [NUM_RINGS-1:0] ring_error;
  logic events_lost;
  logic dma_loss_valid;
  loss_t dma_loss;
  logic copy_lost_status;

  az_regs #(
      .NUM_BANDS(NUM_BANDS),
      .HAS_WEIL (HAS_WEIL),
      .HAS_LOOP (HAS_LOOP)
  ) u_regs (
      .core_clk_i        (core_clk_i),
      .core_rst_ni       (core_rst_n),
      .s_axil_awaddr_i   (s_axil_awaddr_i),
      .s_axil_awvalid_i  (s_axil_awvalid_i),
      .s_axil_awready_o  (s_axil_awready_o),
      .s_axil_wdata_i    (s_axil_wdata_i),
      .s_axil_wstrb_i    (s_axil_wstrb_i),
      .s_axil_wvalid_i   (s_axil_wvalid_i),
      .s_axil_wready_o   (s_axil_wready_o),
      .s_axil_bresp_o    (s_axil_bresp_o),
      .s_axil_bvalid_o   (s_axil_bvalid_o),
      .s_axil_bready_i   (s_axil_bready_i),
      .s_axil_araddr_i   (s_axil_araddr_i),
      .s_axil_arvalid_i  (s_axil_arvalid_i),
      .s_axil_arready_o  (s_axil_arready_o),
      .s_axil_rdata_o    (s_axil_rdata_o),
      .s_axil_rresp_o    (s_axil_rresp_o),
      .s_axil_rvalid_o   (s_axil_rvalid_o),
      .s_axil_rready_i   (s_axil_rready_i),
      .cmd_valid_o       (cmd_valid),
      .cmd_o             (cmd),
      .cmd_ready_i       (cmd_ready),
      .dispatch_busy_i   (dispatch_busy),
      .dispatch_opcode_i (dispatch_opcode),
      .cmd_reject_i      (cmd_reject),
      .dc_enable_o       (dc_enable),
      .agc_log2_o        (agc_log2),
      .running_i         (running),
      .gap_i             (sample_gap),
      .discontinuity_i   (discontinuity),
      .agc_mag_i         (agc_mag),
      .agc_sat_i         (agc_sat),
      .dc_i              (dc_estimate),
      .sample_count_i    (sample_count),
      .epoch_count_i     (epoch_count),
      .time_mark_count_i (time_mark_count),
      .time_mark_phase_i (time_mark_phase),
      .pps_irq_i         (pps_irq),
      .time_mark_irq_i   (time_mark_irq),
      .ring_cfg_o        (ring_cfg),
      .ring_status_i     (ring_status),
      .ring_irq_i        (ring_irq),
      .ring_error_i      (ring_error),
      .events_lost_i     (events_lost),
      .chan_status_i     (chan_status),
      .phase_lock_i      (phase_lock),
      .code_lock_i       (code_lock),
      .bsync_running_i   (bsync_running),
      .cn0_i             (cn0),
      .corr_loss_valid_i (corr_loss_valid),
      .corr_loss_i       (corr_loss),
      .dump_lost_status_o(dump_lost_status),
      .dma_loss_valid_i  (dma_loss_valid),
      .dma_loss_i        (dma_loss),
      .copy_lost_status_o(copy_lost_status),
      .late_start_i      (late_start),
      .loop_input_lost_i (loop_input_lost),
      .bsync_input_lost_i(bsync_input_lost),
      .acq_busy_i        (acq_busy),
      .refill_max_i      (max_refill_latency),
      .refill_max_clear_o(max_refill_clear),
      .irq_o             (irq_o)
  );

  // Command dispatcher
  logic rd_cmd_valid;
  logic [AXI_ADDR_W-1:0] rd_cmd_addr;
  logic [15:0] rd_cmd_words;
  logic rd_cmd_ready;
  logic rd_data_valid;
  logic rd_data_ready;
  logic [AXI_DATA_W-1:0] rd_data;
  logic rd_data_last;
  logic rd_data_error;

  az_dispatch #(
      .NUM_BANDS(NUM_BANDS),
      .HAS_WEIL (HAS_WEIL),
      .HAS_LOOP (HAS_LOOP),
      .HAS_ACQ  (1'b1),
      .HAS_BSYNC(1'b1)
  ) u_dispatch (
      .core_clk_i         (core_clk_i),
      .core_rst_ni        (core_rst_n),
      .cmd_valid_i        (cmd_valid),
      .cmd_i              (cmd),
      .cmd_ready_o        (cmd_ready),
      .busy_o             (dispatch_busy),
      .opcode_o           (dispatch_opcode),
      .reject_o           (cmd_reject),
      .sample_count_i     (sample_count),
      .slot_phase_i       (slot_phase),
      .chan_status_i      (chan_status),
      .codeng_cmd_valid_o (codeng_cmd_valid),
      .codeng_cmd_o       (codeng_cmd),
      .codeng_cmd_ready_i (codeng_cmd_ready),
      .codeng_cmd_done_i  (codeng_cmd_done),
      .sec_wr_valid_o     (sec_wr_valid),
      .sec_wr_slot_o      (sec_wr_slot),
      .sec_wr_word_o      (sec_wr_word),
      .sec_wr_data_o      (sec_wr_data),
      .chan_cmd_valid_o   (chan_cmd_valid),
      .chan_cmd_o         (chan_cmd),
      .chan_cmd_number_o  (chan_cmd_number),
      .chan_cmd_ready_i   (chan_cmd_ready),
      .epoch_cfg_valid_o  (epoch_cfg_valid),
      .epoch_cfg_o        (epoch_cfg),
      .pps_cfg_valid_o    (pps_cfg_valid),
      .pps_cfg_o          (pps_cfg),
      .rd_cmd_valid_o     (rd_cmd_valid),
      .rd_cmd_addr_o      (rd_cmd_addr),
      .rd_cmd_words_o     (rd_cmd_words),
      .rd_cmd_ready_i     (rd_cmd_ready),
      .rd_data_valid_i    (rd_data_valid),
      .rd_data_ready_o    (rd_data_ready),
      .rd_data_i          (rd_data),
      .rd_data_last_i     (rd_data_last),
      .rd_data_error_i    (rd_data_error),
      .acq_job_valid_o    (acq_job_valid),
      .acq_job_o          (acq_job),
      .acq_job_ready_i    (acq_job_ready),
      .acq_queue_full_i   (acq_queue_full),
      .acq_busy_i         (acq_busy),
      .weil_cmd_valid_o   (weil_cmd_valid),
      .weil_cmd_o         (weil_cmd),
      .weil_cmd_ready_i   (weil_cmd_ready),
      .weil_done_i        (weil_done),
      .weil_done_error_i  (weil_done_error),
      .load_valid_o       (load_valid),
      .load_data_o        (load_data),
      .load_last_o        (load_last),
      .load_error_o       (load_error),
      .load_ready_i       (load_ready),
      .loop_cmd_valid_o   (loop_cmd_valid),
      .loop_cmd_o         (loop_cmd),
      .loop_cmd_ready_i   (loop_cmd_ready),
      .bsync_cmd_valid_o  (bsync_cmd_valid),
      .bsync_cmd_o        (bsync_cmd),
      .bsync_cmd_ready_i  (bsync_cmd_ready),
      .bsync_slots_full_i (bsync_slots_full),
      .bsync_search_busy_i(bsync_search_busy),
      .ev_valid_o         (ev_valid[EVSRC_DISPATCH]),
      .ev_o               (ev[EVSRC_DISPATCH]),
      .ev_ready_i         (ev_ready[EVSRC_DISPATCH])
  );

  // Rings and AXI master
  az_dma u_dma (
      .core_clk_i        (core_clk_i),
      .core_rst_ni       (core_rst_n),
      .ring_cfg_i        (ring_cfg),
      .ring_status_o     (ring_status),
      .sample_count_i    (sample_count),
      .dump_valid_i      (ring_dump_valid),
      .dump_i            (dump),
      .dump_ready_o      (ring_dump_ready),
      .meas_valid_i      (meas_valid),
      .meas_i            (meas),
      .meas_ready_o      (meas_ready),
      .acq_valid_i       (acq_result_valid),
      .acq_i             (acq_result),
      .acq_ready_o       (acq_result_ready),
      .acq_seq_o         (acq_result_seq),
      .ev_valid_i        (ev_valid),
      .ev_i              (ev),
      .ev_ready_o        (ev_ready),
      .events_lost_o     (events_lost),
      .loss_valid_o      (dma_loss_valid),
      .loss_o            (dma_loss),
      .copy_lost_status_i(copy_lost_status),
      .ring_irq_o        (ring_irq),
      .ring_error_o      (ring_error),
      .rd_cmd_valid_i    (rd_cmd_valid),
      .rd_cmd_addr_i     (rd_cmd_addr),
      .rd_cmd_words_i    (rd_cmd_words),
      .rd_cmd_ready_o    (rd_cmd_ready),
      .rd_data_valid_o   (rd_data_valid),
      .rd_data_ready_i   (rd_data_ready),
      .rd_data_o         (rd_data),
      .rd_data_last_o    (rd_data_last),
      .rd_data_error_o   (rd_data_error),
      .m_axi_awid_o      (m_axi_awid_o),
      .m_axi_awaddr_o    (m_axi_awaddr_o),
      .m_axi_awlen_o     (m_axi_awlen_o),
      .m_axi_awsize_o    (m_axi_awsize_o),
      .m_axi_awburst_o   (m_axi_awburst_o),
      .m_axi_awlock_o    (m_axi_awlock_o),
      .m_axi_awcache_o   (m_axi_awcache_o),
      .m_axi_awprot_o    (m_axi_awprot_o),
      .m_axi_awqos_o     (m_axi_awqos_o),
      .m_axi_awvalid_o   (m_axi_awvalid_o),
      .m_axi_awready_i   (m_axi_awready_i),
      .m_axi_wdata_o     (m_axi_wdata_o),
      .m_axi_wstrb_o     (m_axi_wstrb_o),
      .m_axi_wlast_o     (m_axi_wlast_o),
      .m_axi_wvalid_o    (m_axi_wvalid_o),
      .m_axi_wready_i    (m_axi_wready_i),
      .m_axi_bid_i       (m_axi_bid_i),
      .m_axi_bresp_i     (m_axi_bresp_i),
      .m_axi_bvalid_i    (m_axi_bvalid_i),
      .m_axi_bready_o    (m_axi_bready_o),
      .m_axi_arid_o      (m_axi_arid_o),
      .m_axi_araddr_o    (m_axi_araddr_o),
      .m_axi_arlen_o     (m_axi_arlen_o),
      .m_axi_arsize_o    (m_axi_arsize_o),
      .m_axi_arburst_o   (m_axi_arburst_o),
      .m_axi_arlock_o    (m_axi_arlock_o),
      .m_axi_arcache_o   (m_axi_arcache_o),
      .m_axi_arprot_o    (m_axi_arprot_o),
      .m_axi_arqos_o     (m_axi_arqos_o),
      .m_axi_arvalid_o   (m_axi_arvalid_o),
      .m_axi_arready_i   (m_axi_arready_i),
      .m_axi_rid_i       (m_axi_rid_i),
      .m_axi_rdata_i     (m_axi_rdata_i),
      .m_axi_rresp_i     (m_axi_rresp_i),
      .m_axi_rlast_i     (m_axi_rlast_i),
      .m_axi_rvalid_i    (m_axi_rvalid_i),
      .m_axi_rready_o    (m_axi_rready_o)
  );

  // The specification ignores the AXI4-Lite protection bits
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  `AZ_ASSERT(sample_band_in_range, core_clk_i, core_rst_n,
             chan_cmd_valid |-> (int'(chan_cmd.band) < int'(NUM_BANDS)))

  `AZ_ASSERT(acq_band_in_range, core_clk_i, core_rst_n,
             acq_job_valid |-> (int'(acq_job.band) < int'(NUM_BANDS)))

endmodule
