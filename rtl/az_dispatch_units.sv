// Dispatcher unit commands

`include "az_assert.svh"

module az_dispatch_units
  import az_pkg::*;
#(
    localparam int unsigned SEC_LENGTH_W = SEC_INDEX_W + 1
) (
    input logic core_clk_i,
    input logic core_rst_ni,

    input logic                          form_i,
    input logic                          accepted_i,
    input cmd_entry_t                    entry_i,
    input logic       [     COUNT_W-1:0] sample_count_i,
    input code_cfg_t                     code_i,
    input logic       [      CHIP_W-1:0] first_chip_i,
    input logic       [       GEN_W-1:0] gen_i,
    input logic       [       GEN_W-1:0] next_gen_i,
    input logic       [       TAG_W-1:0] next_tag_i,
    input logic                          sec_enable_i,
    input logic       [             1:0] sec_slot_i,
    input logic       [SEC_LENGTH_W-1:0] start_sec_length_i,
    input logic       [SEC_LENGTH_W-1:0] update_sec_length_i,

    output codeng_cmd_t codeng_cmd_o,
    output chan_cmd_t   chan_cmd_o,
    output loop_cmd_t   loop_cmd_o,
    output bsync_cmd_t  bsync_cmd_o,
    output acq_job_t    acq_job_o,
    output weil_cmd_t   weil_cmd_o,
    output logic        epoch_cfg_valid_o,
    output epoch_cfg_t  epoch_cfg_o,
    output logic        pps_cfg_valid_o,
    output pps_cfg_t    pps_cfg_o
);

  localparam int unsigned PPS_STOP_BIT = 8;

  opcode_e opcode;
  logic [31:0] arg[CMD_ARGS];
  logic [CHANNEL_W-1:0] channel;

  assign opcode = entry_i.opcode;
  for (genvar a = 0; a < CMD_ARGS; a++) begin : gen_args
    assign arg[a] = entry_i.args[a];
  end
  assign channel = arg[0][CHANNEL_W-1:0];

  // Code engine and correlator
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      codeng_cmd_o <= '0;
      chan_cmd_o   <= '0;
    end else if (form_i) begin
      codeng_cmd_o.op <= (opcode == OP_CHAN_STOP) ? CODENG_TEARDOWN : CODENG_SETUP;
      codeng_cmd_o.channel <= channel;
      codeng_cmd_o.gen <= (opcode == OP_CHAN_START) ? next_gen_i : gen_i;
      codeng_cmd_o.cfg <= code_i;
      codeng_cmd_o.first_chip <= first_chip_i;

      chan_cmd_o <= '0;
      chan_cmd_o.channel <= channel;
      case (opcode)
        OP_CHAN_START: begin
          chan_cmd_o.op <= CHAN_OP_START;
          chan_cmd_o.gen <= next_gen_i;
          chan_cmd_o.band <= {arg[0][START_BAND_HIGH], arg[0][START_BAND_LOW]};
          chan_cmd_o.spacing <= arg[0][12:9];
          chan_cmd_o.loop_enable <= arg[0][13];
          chan_cmd_o.sec_index <= arg[0][26:16];
          chan_cmd_o.carrier_rate <= arg[1];
          chan_cmd_o.code_rate <= arg[2];
          chan_cmd_o.code_fraction <= arg[3];
          chan_cmd_o.start_chip <= arg[4][CHIP_W-1:0];
          chan_cmd_o.dump_periods <= arg[4][31:24];
          chan_cmd_o.start_count <= {arg[6], arg[5]};
          chan_cmd_o.carrier_phase <= arg[7];
          chan_cmd_o.boc <= code_i.boc;
          chan_cmd_o.sec_enable <= code_i.sec_enable;
          chan_cmd_o.sec_slot <= code_i.sec_slot;
          chan_cmd_o.sec_length_m1 <= SEC_INDEX_W'(start_sec_length_i - 1'b1);
          chan_cmd_o.length <= code_i.length;
        end
        OP_CHAN_STOP: begin
          chan_cmd_o.op  <= CHAN_OP_STOP;
          chan_cmd_o.gen <= gen_i;
        end
        default: begin
          chan_cmd_o.op <= CHAN_OP_UPDATE;
          chan_cmd_o.gen <= gen_i;
          chan_cmd_o.tag <= next_tag_i;
          chan_cmd_o.mask.carrier_rate <= arg[0][8];
          chan_cmd_o.mask.code_rate <= arg[0][9];
          chan_cmd_o.mask.spacing <= arg[0][10];
          chan_cmd_o.mask.dump_periods <= arg[0][11];
          chan_cmd_o.mask.sec_index <= arg[0][12];
          chan_cmd_o.mask.loop <= arg[0][13];
          chan_cmd_o.carrier_rate <= arg[1];
          chan_cmd_o.code_rate <= arg[2];
          chan_cmd_o.dump_periods <= arg[3][7:0];
          chan_cmd_o.spacing <= arg[3][11:8];
          chan_cmd_o.sec_index <= arg[3][26:16];
          chan_cmd_o.sec_enable <= sec_enable_i;
          chan_cmd_o.sec_slot <= sec_slot_i;
          chan_cmd_o.sec_length_m1 <= SEC_INDEX_W'(update_sec_length_i - 1'b1);
        end
      endcase
    end
  end

  // Loop engine
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      loop_cmd_o <= '0;
    end else if (form_i) begin
      loop_cmd_o <= '0;
      loop_cmd_o.channel <= channel;
      loop_cmd_o.gen <= gen_i;
      case (opcode)
        OP_CHAN_START: begin
          loop_cmd_o.op <= LOOP_OP_START;
          loop_cmd_o.gen <= next_gen_i;
          loop_cmd_o.loop_enable <= arg[0][13];
          loop_cmd_o.carrier_rate <= arg[1];
          loop_cmd_o.code_rate <= arg[2];
        end
        OP_CHAN_STOP: loop_cmd_o.op <= LOOP_OP_STOP;
        OP_CHAN_UPDATE: begin
          loop_cmd_o.op <= LOOP_OP_BIND;
          loop_cmd_o.tag <= next_tag_i;
          loop_cmd_o.settings_bind <= arg[0][13];
          loop_cmd_o.carrier_set <= arg[0][8];
          loop_cmd_o.code_set <= arg[0][9];
          loop_cmd_o.carrier_rate <= arg[1];
          loop_cmd_o.code_rate <= arg[2];
        end
        default: begin
          loop_cmd_o.op <= LOOP_OP_STAGE;
          loop_cmd_o.settings.enable <= arg[0][8];
          loop_cmd_o.settings.third_order <= arg[0][9];
          loop_cmd_o.settings.pilot <= arg[0][10];
          loop_cmd_o.settings.fll <= arg[0][11];
          loop_cmd_o.settings.cn0_window <= arg[0][23:16];
          loop_cmd_o.settings.k1 <= arg[1];
          loop_cmd_o.settings.k2 <= arg[2];
          loop_cmd_o.settings.k3 <= arg[3];
          loop_cmd_o.settings.f1 <= arg[4];
          loop_cmd_o.settings.f2 <= arg[5];
          loop_cmd_o.settings.d1 <= arg[6];
          loop_cmd_o.settings.phase_lock_threshold <= arg[7][7:0];
          loop_cmd_o.settings.code_lock_threshold <= arg[7][15:8];
          loop_cmd_o.settings.aiding_ratio <= arg[7][31:16];
        end
      endcase
    end
  end

  // Bit synchronizer
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      bsync_cmd_o <= '0;
    end else if (form_i) begin
      bsync_cmd_o <= '0;
      bsync_cmd_o.channel <= channel;
      bsync_cmd_o.gen <= gen_i;
      bsync_cmd_o.sample_count <= sample_count_i;
      case (opcode)
        OP_BITSYNC: begin
          bsync_cmd_o.op <= BSYNC_OP_START;
          bsync_cmd_o.tint3 <= arg[0][8];
          bsync_cmd_o.ppb_m1 <= arg[0][15:10];
          bsync_cmd_o.margin <= arg[1][15:0];
          bsync_cmd_o.min_sums <= arg[2][15:0];
          bsync_cmd_o.max_sums <= arg[2][31:16];
        end
        OP_SECONDARY_SEARCH: begin
          bsync_cmd_o.op <= BSYNC_OP_SEARCH;
          bsync_cmd_o.apply <= arg[0][8];
          bsync_cmd_o.periods <= arg[1][11:0];
          bsync_cmd_o.sec_slot <= sec_slot_i;
          bsync_cmd_o.sec_length_m1 <= SEC_INDEX_W'(update_sec_length_i - 1'b1);
        end
        default: bsync_cmd_o.op <= BSYNC_OP_STOP;
      endcase
    end
  end

  // Acquisition job and code RAM
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      acq_job_o  <= '0;
      weil_cmd_o <= '0;
    end else if (form_i) begin
      acq_job_o.number <= entry_i.number;
      acq_job_o.job_id <= arg[0][23:16];
      acq_job_o.band <= {arg[0][ACQ_BAND_HIGH], arg[0][ACQ_BAND_LOW]};
      acq_job_o.capture <= arg[0][1];
      acq_job_o.coh_m1 <= arg[0][7:4];
      acq_job_o.noncoh <= arg[0][15:8];
      acq_job_o.first_bin_hz <= arg[1];
      acq_job_o.bin_step_hz <= arg[2][15:0];
      acq_job_o.bin_count <= arg[2][16+:ACQ_BIN_W];
      acq_job_o.chips_per_ms <= arg[3][ACQ_CPM_W-1:0];
      acq_job_o.lo_rate <= arg[4];
      acq_job_o.start_count <= {arg[6], arg[5]};
      acq_job_o.code <= code_i;

      weil_cmd_o <= '0;
      weil_cmd_o.slot <= arg[0][CODE_SLOT_W-1:0];
      if (opcode == OP_LEGENDRE_BUILD) begin
        weil_cmd_o.op <= WEIL_OP_BUILD;
        weil_cmd_o.prime <= arg[1][PRIME_W-1:0];
      end else begin
        weil_cmd_o.op <= WEIL_OP_LOAD;
        weil_cmd_o.chips <= arg[3][19:0];
      end
    end
  end

  // Time base
  logic [COUNT_W-1:0] epoch_period;

  assign epoch_period = {arg[1], arg[0]};

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      epoch_cfg_o <= '0;
      pps_cfg_o   <= '0;
    end else if (form_i) begin
      epoch_cfg_o.valid <= epoch_period != '0;
      epoch_cfg_o.period <= epoch_period;
      epoch_cfg_o.first <= {arg[3], arg[2]};
      pps_cfg_o.valid <= !arg[2][PPS_STOP_BIT];
      pps_cfg_o.first <= {arg[1], arg[0]};
      pps_cfg_o.phase <= arg[2][SLOT_PHASE_W-1:0];
      pps_cfg_o.period <= (arg[3] == '0) ? PPS_DEFAULT_PERIOD : arg[3];
      pps_cfg_o.width <= arg[4][15:0];
    end
  end

  // Hand over a time base setting in the cycle after the command is accepted
  logic epoch_cfg_valid_q;
  logic pps_cfg_valid_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      epoch_cfg_valid_q <= 1'b0;
      pps_cfg_valid_q   <= 1'b0;
    end else begin
      epoch_cfg_valid_q <= accepted_i && opcode == OP_EPOCH;
      pps_cfg_valid_q   <= accepted_i && opcode == OP_PPS;
    end
  end

  assign epoch_cfg_valid_o = epoch_cfg_valid_q;
  assign pps_cfg_valid_o   = pps_cfg_valid_q;

endmodule
