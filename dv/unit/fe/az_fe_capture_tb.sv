// Snapshot capture testbench top

`timescale 1ps / 1ps

module az_fe_capture_tb #(
    parameter logic [2:0] DC_ENABLE = 3'b000
) (
    output logic core_clk,
    input  logic core_rst_n,
    input  logic fe_rst_n,
    input  logic fe_stop,
    input  logic fe_fast,

    input  logic        capture_valid,
    input  logic [ 1:0] capture_band,
    input  logic [31:0] capture_lo_rate,
    input  logic [63:0] capture_start,
    input  logic [ 4:0] capture_ms,
    output logic        capture_ready,
    output logic        capture_abort,
    output logic        capture_discontinuity,
    output logic        discontinuity,
    output logic [31:0] snap_invalid,
    output logic        snap_valid,
    output logic [ 7:0] snap_sample,
    output logic        snap_first,
    output logic [63:0] snap_count,
    output logic        token_valid,
    output logic [63:0] token_count,
    output logic [23:0] token_samples,
    output logic        token_gap
);
  import az_pkg::*;

  localparam int unsigned CORE_PERIOD = 1880;
  localparam int unsigned FE_PERIOD = 13 * CORE_PERIOD;

  logic fe_clk = 1'b0;
  logic fe_valid = 1'b0;
  logic [23:0] fe_sample = '0;
  logic slot_start;
  logic [SLOT_PHASE_W-1:0] slot_phase;
  fe_slot_t slot;
  logic fe_in_reset;
  logic [COUNT_W-1:0] sample_count;
  slot_token_t token;
  snap_capture_t capture;
  sample_t snap;

  // Drive the clocks with an offset between them
  initial begin
    core_clk = 1'b0;
    forever #(CORE_PERIOD / 2) core_clk = !core_clk;
  end

  // Skip front-end periods while fe_stop is high, which empties the sample FIFO, and run at
  // twice the rate while fe_fast is high, which fills it
  initial begin
    #(FE_PERIOD / 3);
    forever begin
      if (fe_stop === 1'b1) begin
        #(FE_PERIOD);
      end else if (fe_fast === 1'b1) begin
        fe_clk = 1'b1;
        #(FE_PERIOD / 4);
        fe_clk = 1'b0;
        #(FE_PERIOD / 2 - FE_PERIOD / 4);
      end else begin
        fe_clk = 1'b1;
        #(FE_PERIOD / 2);
        fe_clk = 1'b0;
        #(FE_PERIOD - FE_PERIOD / 2);
      end
    end
  end

  // Present random samples, about one in twenty invalid
  always @(posedge fe_clk) begin
    fe_valid  <= ($urandom % 20) != 0;
    fe_sample <= 24'($urandom);
  end

  assign capture = '{
          band: capture_band,
          lo_rate: capture_lo_rate,
          start_count: capture_start,
          ms: capture_ms
      };

  az_fe #(
      .NUM_BANDS(3)
  ) u_fe (
      .fe_clk_i               (fe_clk),
      .fe_rst_ni              (fe_rst_n),
      .fe_valid_i             (fe_valid),
      .fe_sample_i            (fe_sample),
      .core_clk_i             (core_clk),
      .core_rst_ni            (core_rst_n),
      .dc_enable_i            (DC_ENABLE),
      .agc_log2_i             (4'd8),
      .sample_count_i         (sample_count),
      .slot_start_o           (slot_start),
      .slot_phase_o           (slot_phase),
      .slot_o                 (slot),
      .running_o              (),
      .fe_in_reset_o          (fe_in_reset),
      .gap_o                  (),
      .discontinuity_o        (discontinuity),
      .agc_mag_o              (),
      .agc_sat_o              (),
      .dc_o                   (),
      .ev_valid_o             (),
      .ev_o                   (),
      .ev_ready_i             (1'b1),
      .capture_valid_i        (capture_valid),
      .capture_i              (capture),
      .capture_ready_o        (capture_ready),
      .capture_abort_o        (capture_abort),
      .capture_discontinuity_o(capture_discontinuity),
      .snap_invalid_o         (snap_invalid),
      .snap_valid_o           (snap_valid),
      .snap_sample_o          (snap),
      .snap_first_o           (snap_first),
      .snap_count_o           (snap_count)
  );

  az_time u_time (
      .core_clk_i       (core_clk),
      .core_rst_ni      (core_rst_n),
      .slot_start_i     (slot_start),
      .slot_phase_i     (slot_phase),
      .slot_i           (slot),
      .fe_in_reset_i    (fe_in_reset),
      .token_valid_o    (token_valid),
      .token_o          (token),
      .epoch_number_o   (),
      .epoch_cfg_valid_i(1'b0),
      .epoch_cfg_i      ('0),
      .pps_cfg_valid_i  (1'b0),
      .pps_cfg_i        ('0),
      .time_mark_i      (1'b0),
      .pps_o            (),
      .sample_count_o   (sample_count),
      .epoch_count_o    (),
      .time_mark_count_o(),
      .time_mark_phase_o(),
      .pps_irq_o        (),
      .time_mark_irq_o  (),
      .ev_valid_o       (),
      .ev_o             (),
      .ev_ready_i       (1'b1)
  );

  // Show the tracking token and the snapshot sample to the test
  assign snap_sample = snap;
  assign token_count = token.count;
  assign token_samples = token.sample;
  assign token_gap = token.gap;

endmodule
