// Routed front end in place of the RTL

`include "az_assert.svh"

`ifndef AZ_NETLIST_NUM_BANDS
`define AZ_NETLIST_NUM_BANDS 3
`endif

module az_fe
  import az_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3
) (
    input  logic                                    fe_clk_i,
    input  logic                                    fe_rst_ni,
    input  logic                                    fe_valid_i,
    input  logic          [  NUM_BANDS*8-1:0]       fe_sample_i,
    input  logic                                    core_clk_i,
    input  logic                                    core_rst_ni,
    input  logic          [NUM_BANDS_MAX-1:0]       dc_enable_i,
    input  logic          [              3:0]       agc_log2_i,
    input  logic          [      COUNT_W-1:0]       sample_count_i,
    output logic                                    slot_start_o,
    output logic          [ SLOT_PHASE_W-1:0]       slot_phase_o,
    output fe_slot_t                                slot_o,
    output logic                                    running_o,
    output logic                                    fe_in_reset_o,
    output logic                                    gap_o,
    output logic                                    discontinuity_o,
    output logic          [NUM_BANDS_MAX-1:0][31:0] agc_mag_o,
    output logic          [NUM_BANDS_MAX-1:0][31:0] agc_sat_o,
    output logic          [NUM_BANDS_MAX-1:0][15:0] dc_o,
    output logic                                    ev_valid_o,
    output event_t                                  ev_o,
    input  logic                                    ev_ready_i,
    input  logic                                    capture_valid_i,
    input  snap_capture_t                           capture_i,
    output logic                                    capture_ready_o,
    output logic                                    capture_abort_o,
    output logic                                    capture_discontinuity_o,
    output logic          [             31:0]       snap_invalid_o,
    output logic                                    snap_valid_o,
    output sample_t                                 snap_sample_o,
    output logic                                    snap_first_o,
    output logic          [      COUNT_W-1:0]       snap_count_o
);

  localparam int unsigned MIN_CYCLES = 10;

  // Refuse parameters other than those of the layout
  initial begin
    if (NUM_BANDS != `AZ_NETLIST_NUM_BANDS) begin
      $fatal(1, "the routed front end has NUM_BANDS=%0d, not %0d", `AZ_NETLIST_NUM_BANDS,
             NUM_BANDS);
    end
  end

  az_fe_netlist u_netlist (
      .fe_clk_i               (fe_clk_i),
      .fe_rst_ni              (fe_rst_ni),
      .fe_valid_i             (fe_valid_i),
      .fe_sample_i            (fe_sample_i),
      .core_clk_i             (core_clk_i),
      .core_rst_ni            (core_rst_ni),
      .dc_enable_i            (dc_enable_i),
      .agc_log2_i             (agc_log2_i),
      .sample_count_i         (sample_count_i),
      .slot_start_o           (slot_start_o),
      .slot_phase_o           (slot_phase_o),
      .slot_o                 (slot_o),
      .running_o              (running_o),
      .fe_in_reset_o          (fe_in_reset_o),
      .gap_o                  (gap_o),
      .discontinuity_o        (discontinuity_o),
      .agc_mag_o              (agc_mag_o),
      .agc_sat_o              (agc_sat_o),
      .dc_o                   (dc_o),
      .ev_valid_o             (ev_valid_o),
      .ev_o                   (ev_o),
      .ev_ready_i             (ev_ready_i),
      .capture_valid_i        (capture_valid_i),
      .capture_i              (capture_i),
      .capture_ready_o        (capture_ready_o),
      .capture_abort_o        (capture_abort_o),
      .capture_discontinuity_o(capture_discontinuity_o),
      .snap_invalid_o         (snap_invalid_o),
      .snap_valid_o           (snap_valid_o),
      .snap_sample_o          (snap_sample_o),
      .snap_first_o           (snap_first_o),
      .snap_count_o           (snap_count_o)
  );

  // The capture test reads the cause of a discontinuity from the RTL register of that name. Take it
  // from the register cells of the layout, whose QN output holds the complement.
  logic [2:0] discontinuity_cause_q;
  assign discontinuity_cause_q = ~{
    u_netlist.\discontinuity_cause_q[2]$_DFF_PN0_ .QN,
    u_netlist.\discontinuity_cause_q[1]$_DFF_PN0_ .QN,
    u_netlist.\discontinuity_cause_q[0]$_DFF_PN0_ .QN
  };

  // Check from the first core-clock edge after the first core reset
  logic reset_seen;
  logic checked;

  initial reset_seen = 1'b0;
  always @(core_rst_ni) if (core_rst_ni === 1'b0) reset_seen = 1'b1;
  assign checked = reset_seen && core_rst_ni;

  // Slot, status and capture handshakes
  `AZ_ASSERT_INIT(az_slot_start_known, core_clk_i, checked, !$isunknown(slot_start_o))
  `AZ_ASSERT_INIT(az_slot_phase_known, core_clk_i, checked, !$isunknown(slot_phase_o))
  `AZ_ASSERT_INIT(az_running_known, core_clk_i, checked, !$isunknown(running_o))
  `AZ_ASSERT_INIT(az_fe_in_reset_known, core_clk_i, checked, !$isunknown(fe_in_reset_o))
  `AZ_ASSERT_INIT(az_gap_known, core_clk_i, checked, !$isunknown(gap_o))
  `AZ_ASSERT_INIT(az_discontinuity_known, core_clk_i, checked, !$isunknown(discontinuity_o))
  `AZ_ASSERT_INIT(az_ev_valid_known, core_clk_i, checked, !$isunknown(ev_valid_o))
  `AZ_ASSERT_INIT(az_capture_ready_known, core_clk_i, checked, !$isunknown(capture_ready_o))
  `AZ_ASSERT_INIT(az_capture_abort_known, core_clk_i, checked, !$isunknown(capture_abort_o))
  `AZ_ASSERT_INIT(az_capture_discontinuity_known, core_clk_i, checked, !$isunknown
                  (capture_discontinuity_o))
  `AZ_ASSERT_INIT(az_snap_valid_known, core_clk_i, checked, !$isunknown(snap_valid_o))
  `AZ_ASSERT_INIT(az_snap_first_known, core_clk_i, checked, !$isunknown(snap_first_o))

  // Statistics, reset with the core
  `AZ_ASSERT_INIT(az_statistics_known, core_clk_i, checked, !$isunknown({agc_mag_o, agc_sat_o,
                                                                         dc_o, snap_invalid_o}))

  // Payloads while their strobe is asserted
  `AZ_ASSERT_INIT(az_slot_known, core_clk_i, checked, slot_start_o |-> !$isunknown(slot_o))
  `AZ_ASSERT_INIT(az_ev_known, core_clk_i, checked, ev_valid_o |-> !$isunknown(ev_o))
  `AZ_ASSERT_INIT(az_snap_sample_known, core_clk_i, checked, snap_valid_o |-> !$isunknown
                                                             (snap_sample_o))
  `AZ_ASSERT_INIT(az_snap_count_known, core_clk_i, checked, snap_first_o |-> !$isunknown
                                                            (snap_count_o))

  az_known_count #(
      .UNIT      ("front-end"),
      .MIN_CYCLES(MIN_CYCLES)
  ) u_known_count (
      .clk_i    (core_clk_i),
      .checked_i(checked)
  );

endmodule
