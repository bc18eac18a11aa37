// Host register file and command FIFO

`include "az_assert.svh"

module az_regs
  import az_pkg::*;
#(
    parameter int unsigned NUM_BANDS = 3,
    parameter bit HAS_WEIL = 1'b0,
    parameter bit HAS_LOOP = 1'b0
) (
    input logic core_clk_i,
    input logic core_rst_ni,

    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr_i,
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
    input  logic                     s_axil_arvalid_i,
    output logic                     s_axil_arready_o,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,

    output logic             cmd_valid_o,
    output cmd_entry_t       cmd_o,
    input  logic             cmd_ready_i,
    input  logic             dispatch_busy_i,
    input  logic       [7:0] dispatch_opcode_i,
    input  logic             cmd_reject_i,

    output logic [NUM_BANDS_MAX-1:0]       dc_enable_o,
    output logic [              3:0]       agc_log2_o,
    input  logic                           running_i,
    input  logic                           gap_i,
    input  logic                           discontinuity_i,
    input  logic [NUM_BANDS_MAX-1:0][31:0] agc_mag_i,
    input  logic [NUM_BANDS_MAX-1:0][31:0] agc_sat_i,
    input  logic [NUM_BANDS_MAX-1:0][15:0] dc_i,

    input logic [     COUNT_W-1:0] sample_count_i,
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

    input  logic [15:0] refill_max_i,
    output logic        refill_max_clear_o,

    output logic irq_o
);

  localparam int unsigned WORD_W = AXIL_DATA_W;
  localparam int unsigned STRB_W = AXIL_DATA_W / 8;
  localparam int unsigned IRQ_BITS = 7;
  localparam int unsigned IRQ_ERROR = 4;
  localparam int unsigned IRQ_PPS = 5;
  localparam int unsigned IRQ_TIME_MARK = 6;
  localparam int unsigned ENTRY_W = $bits(cmd_entry_t);
  localparam int unsigned LEVEL_W = $clog2(CMD_FIFO_DEPTH + 1);
  localparam int unsigned WORD_ADDR_W = AXIL_ADDR_W - 2;
  localparam logic [WORD_W-1:0] FE_CTRL_MASK = 32'h0000_0F07;
  localparam logic [WORD_W-1:0] FE_CTRL_ABSENT = (1 << NUM_BANDS_MAX) - (1 << NUM_BANDS);
  localparam logic [WORD_W-1:0] FE_CTRL_RESET = 32'h0000_0C00;
  localparam logic [WORD_W-1:0] RING_CTRL_MASK = 32'hFFF8_001F;
  localparam logic [WORD_W-1:0] COALESCE_RESET = 32'h0000_0001;
  localparam logic [WORD_W-1:0] COUNTER_MAX = '1;
  localparam logic [WORD_W-1:0] CONFIG_VALUE = {
    4'd0,
    8'(CONTEXTS_PER_SLICE),
    4'(NUM_SLICES - 1),
    8'(NUM_CHANNELS),
    4'd0,
    HAS_LOOP,
    HAS_WEIL,
    2'(NUM_BANDS)
  };

  // Word offsets inside a ring's register block
  localparam logic [2:0] RING_BASE_LO = 3'd0;
  localparam logic [2:0] RING_BASE_HI = 3'd1;
  localparam logic [2:0] RING_CTRL = 3'd2;
  localparam logic [2:0] RING_WRITE_INDEX = 3'd3;
  localparam logic [2:0] RING_READ_INDEX = 3'd4;
  localparam logic [2:0] RING_COALESCE = 3'd5;
  localparam logic [2:0] RING_FAIL_COUNT = 3'd6;

  // Record sizes give the base alignment of each ring
  function automatic logic [WORD_W-1:0] ring_base_mask(int unsigned ring);
    if (ring == 32'(RING_MEAS)) begin
      return 32'hFFFF_FFE0;
    end
    if (ring == 32'(RING_EVENT)) begin
      return 32'hFFFF_FFF0;
    end
    return 32'hFFFF_FFC0;
  endfunction

  function automatic logic [WORD_W-1:0] apply_strobes(
      logic [WORD_W-1:0] old_value, logic [WORD_W-1:0] new_value, logic [STRB_W-1:0] strobes);
    logic [WORD_W-1:0] merged;
    for (int unsigned b = 0; b < STRB_W; b++) begin
      merged[8*b+:8] = strobes[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [WORD_W-1:0] count_next(logic [WORD_W-1:0] count, logic clear,
                                                   logic increment);
    logic [WORD_W-1:0] base;
    base = clear ? '0 : count;
    if (increment && base != COUNTER_MAX) begin
      return base + 1'b1;
    end
    return base;
  endfunction

  function automatic logic [WORD_W-1:0] count_add(logic [WORD_W-1:0] count, logic clear,
                                                  logic [RING_DROP_W-1:0] amount);
    logic [WORD_W:0] sum;
    sum = {1'b0, clear ? '0 : count} + (WORD_W + 1)'(amount);
    return sum[WORD_W] ? COUNTER_MAX : sum[WORD_W-1:0];
  endfunction

  // AXI4-Lite handshake state
  logic [1:0] open_q;
  logic axil_open;
  logic aw_held_q;
  logic [WORD_ADDR_W-1:0] aw_addr_q;
  logic w_held_q;
  logic [WORD_W-1:0] w_data_q;
  logic [STRB_W-1:0] w_strb_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic ar_held_q;
  logic [WORD_ADDR_W-1:0] ar_addr_q;
  logic rvalid_q;
  logic [WORD_W-1:0] rdata_q;
  logic do_write;
  logic do_read;
  logic [WORD_ADDR_W-1:0] waddr;
  logic [WORD_ADDR_W-1:0] raddr;

  // Register state
  logic [WORD_W-1:0] fe_ctrl_q;
  logic [NUM_RINGS-1:0] irq_ring_q;
  logic irq_pps_q;
  logic irq_time_mark_q;
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic [ERR_BITS-1:0] err_status_q;
  logic [WORD_W-1:0] cmd_args_q[CMD_ARGS];
  logic [CMD_NUMBER_W-1:0] cmd_number_q;
  logic [WORD_W-1:0] overflow_count_q;
  logic [WORD_W-1:0] reject_count_q;
  logic [WORD_W-1:0] gap_count_q;
  logic [WORD_W-1:0] discontinuity_count_q;
  logic [WORD_W-1:0] events_lost_count_q;
  logic [WORD_W-1:0] meas_lost_count_q;
  logic [WORD_W-1:0] sample_high_q;
  logic [WORD_W-1:0] epoch_high_q;
  logic [WORD_W-1:0] mark_high_q;
  logic [SLOT_PHASE_W-1:0] mark_phase_q;
  logic [WORD_W-1:0] ring_base_lo_q[NUM_RINGS];
  logic [WORD_W-1:0] ring_base_hi_q[NUM_RINGS];
  logic [WORD_W-1:0] ring_ctrl_q[NUM_RINGS];
  logic [WORD_W-1:0] ring_read_index_q[NUM_RINGS];
  logic [WORD_W-1:0] ring_coalesce_q[NUM_RINGS];
  logic [WORD_W-1:0] ring_drop_count_q[NUM_RINGS];
  logic irq_q;

  // Derived values
  logic [IRQ_BITS-1:0] irq_status;
  logic [ERR_BITS-1:0] err_set;
  logic [ERR_BITS-1:0] err_clear;
  logic [WORD_W-1:0] read_value;
  logic [LEVEL_W-1:0] fifo_level;
  logic fifo_in_ready;
  logic [ENTRY_W-1:0] fifo_out;
  logic push_request;
  logic push_refused;
  cmd_entry_t push_entry;

  // Open the port two cycles after reset
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= {open_q[0], 1'b1};
    end
  end

  assign axil_open = open_q[1];

  // Accept write address and data
  assign s_axil_awready_o = axil_open && !aw_held_q;
  assign s_axil_wready_o = axil_open && !w_held_q;
  assign do_write = aw_held_q && w_held_q && !bvalid_q;
  assign waddr = aw_addr_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      bvalid_q  <= 1'b0;
      bresp_q   <= AXI_RESP_OKAY;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_held_q <= 1'b1;
      end else if (do_write) begin
        aw_held_q <= 1'b0;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_held_q <= 1'b1;
      end else if (do_write) begin
        w_held_q <= 1'b0;
      end
      if (do_write) begin
        bvalid_q <= 1'b1;
        bresp_q  <= push_refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if (s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (s_axil_awvalid_i && s_axil_awready_o) begin
      aw_addr_q <= s_axil_awaddr_i[AXIL_ADDR_W-1:2];
    end
    if (s_axil_wvalid_i && s_axil_wready_o) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;

  // Accept read address
  assign s_axil_arready_o = axil_open && !ar_held_q;
  assign do_read = ar_held_q && (!rvalid_q || s_axil_rready_i);
  assign raddr = ar_addr_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      ar_held_q <= 1'b0;
      rvalid_q  <= 1'b0;
    end else begin
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_held_q <= 1'b1;
      end else if (do_read) begin
        ar_held_q <= 1'b0;
      end
      if (do_read) begin
        rvalid_q <= 1'b1;
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (s_axil_arvalid_i && s_axil_arready_o) begin
      ar_addr_q <= s_axil_araddr_i[AXIL_ADDR_W-1:2];
    end
    if (do_read) begin
      rdata_q <= read_value;
    end
  end

  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o  = rdata_q;
  assign s_axil_rresp_o  = AXI_RESP_OKAY;

  // Decode accesses
  function automatic logic is_word(logic [WORD_ADDR_W-1:0] word, logic [AXIL_ADDR_W-1:0] register);
    return {word, 2'b00} == register;
  endfunction

  logic read_ring_block;
  logic write_ring_block;

  assign read_ring_block  = {raddr[WORD_ADDR_W-1:5], 7'd0} == REG_RING0;
  assign write_ring_block = {waddr[WORD_ADDR_W-1:5], 7'd0} == REG_RING0;

  logic write_args;
  logic write_opcode;
  logic [2:0] write_arg_index;

  assign write_args = do_write && {waddr[WORD_ADDR_W-1:3], 5'd0} == REG_CMD_ARG0;
  assign write_arg_index = waddr[2:0];
  assign write_opcode = do_write && is_word(waddr, REG_CMD_OPCODE);

  // Push a command entry
  assign push_request = write_opcode && w_strb_q[0];
  assign push_refused = push_request && !fifo_in_ready;

  always_comb begin
    push_entry.number = cmd_number_q;
    push_entry.opcode = opcode_e'(w_data_q[7:0]);
    for (int unsigned a = 0; a < CMD_ARGS; a++) begin
      push_entry.args[a] = cmd_args_q[a];
    end
  end

  az_fifo_ram #(
      .WIDTH(ENTRY_W),
      .DEPTH(CMD_FIFO_DEPTH)
  ) u_cmd_fifo (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (push_request),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (push_entry),
      .out_valid_o(cmd_valid_o),
      .out_ready_i(cmd_ready_i),
      .out_data_o (fifo_out),
      .level_o    (fifo_level)
  );

  assign cmd_o = cmd_entry_t'(fifo_out);

  // Store argument words and count accepted pushes
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      for (int unsigned a = 0; a < CMD_ARGS; a++) begin
        cmd_args_q[a] <= '0;
      end
      cmd_number_q <= '0;
    end else begin
      if (write_args) begin
        cmd_args_q[write_arg_index] <=
            apply_strobes(cmd_args_q[write_arg_index], w_data_q, w_strb_q);
      end
      if (push_request && fifo_in_ready) begin
        cmd_number_q <= cmd_number_q + 1'b1;
      end
    end
  end

  // Write control registers
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      fe_ctrl_q <= FE_CTRL_RESET;
      irq_enable_q <= '0;
      for (int unsigned r = 0; r < NUM_RINGS; r++) begin
        ring_base_lo_q[r] <= '0;
        ring_base_hi_q[r] <= '0;
        ring_ctrl_q[r] <= '0;
        ring_read_index_q[r] <= '0;
        ring_coalesce_q[r] <= COALESCE_RESET;
      end
    end else if (do_write) begin
      if (is_word(waddr, REG_FE_CTRL)) begin
        fe_ctrl_q <= apply_strobes(fe_ctrl_q, w_data_q, w_strb_q) & FE_CTRL_MASK & ~FE_CTRL_ABSENT;
      end
      if (is_word(waddr, REG_IRQ_ENABLE)) begin
        irq_enable_q <= IRQ_BITS'(apply_strobes(32'(irq_enable_q), w_data_q, w_strb_q));
      end
      if (write_ring_block) begin
        for (int unsigned r = 0; r < NUM_RINGS; r++) begin
          if (waddr[4:3] == 2'(r)) begin
            case (waddr[2:0])
              RING_BASE_LO:
              ring_base_lo_q[r] <= apply_strobes(
                  ring_base_lo_q[r], w_data_q, w_strb_q
              ) & ring_base_mask(
                  r
              );
              RING_BASE_HI:
              ring_base_hi_q[r] <= apply_strobes(ring_base_hi_q[r], w_data_q, w_strb_q);
              RING_CTRL: begin
                ring_ctrl_q[r] <= apply_strobes(
                    ring_ctrl_q[r], w_data_q, w_strb_q
                ) & RING_CTRL_MASK;

                // Restart the read index with the write index, so a re-enabled ring is empty
                if (!ring_ctrl_q[r][0] && apply_strobes(
                        ring_ctrl_q[r], w_data_q, w_strb_q
                    ) [0]) begin
                  ring_read_index_q[r] <= '0;
                end
              end
              RING_READ_INDEX:
              ring_read_index_q[r] <= apply_strobes(ring_read_index_q[r], w_data_q, w_strb_q);
              RING_COALESCE:
              ring_coalesce_q[r] <= apply_strobes(ring_coalesce_q[r], w_data_q, w_strb_q);
              default: ;
            endcase
          end
        end
      end
    end
  end

  // Drive the front end and rings
  assign dc_enable_o = fe_ctrl_q[NUM_BANDS_MAX-1:0];
  assign agc_log2_o  = fe_ctrl_q[11:8];

  for (genvar r = 0; r < NUM_RINGS; r++) begin : gen_ring_cfg
    assign ring_cfg_o[r].enable = ring_ctrl_q[r][0];
    assign ring_cfg_o[r].size_log2 = ring_ctrl_q[r][4:1];
    assign ring_cfg_o[r].copy_offset = ring_ctrl_q[r][31:16];
    assign ring_cfg_o[r].base = {ring_base_hi_q[r], ring_base_lo_q[r]};
    assign ring_cfg_o[r].coalesce_count = ring_coalesce_q[r][15:0];
    assign ring_cfg_o[r].coalesce_timeout = ring_coalesce_q[r][31:16];
    assign ring_cfg_o[r].read_index = ring_read_index_q[r];
  end

  // Collect sticky error sources
  logic corr_dump_loss;
  logic corr_meas_loss;
  logic corr_meas_overflow;
  logic dma_copy_loss;
  logic write_err_status;
  logic write_irq_status;

  assign corr_dump_loss = corr_loss_valid_i && corr_loss_i.kind == LOSS_DUMP;
  assign corr_meas_loss = corr_loss_valid_i && corr_loss_i.kind == LOSS_MEAS;
  assign corr_meas_overflow = corr_loss_valid_i && corr_loss_i.kind == LOSS_MEAS_OVERFLOW;
  assign dma_copy_loss = dma_loss_valid_i && dma_loss_i.kind == LOSS_RING_COPY;

  always_comb begin
    err_set = '0;
    err_set[ERR_CMD_OVERFLOW] = push_refused;
    err_set[ERR_CMD_REJECTED] = cmd_reject_i;
    err_set[ERR_DISCONTINUITY] = discontinuity_i;
    err_set[ERR_SAMPLE_GAP] = gap_i;
    err_set[ERR_DUMP_LOST] = corr_dump_loss;
    err_set[ERR_DUMP_COPY_LOST] = dma_copy_loss;
    err_set[ERR_EVENTS_LOST] = events_lost_i;
    err_set[ERR_MEAS_LOST] = corr_meas_loss || corr_meas_overflow;
    err_set[ERR_RING_WRITE+:NUM_RINGS] = ring_error_i;
    err_set[ERR_LATE_START] = late_start_i;
    err_set[ERR_LOOP_INPUT_LOST] = loop_input_lost_i;
    err_set[ERR_BSYNC_INPUT_LOST] = bsync_input_lost_i;
  end

  assign write_err_status = do_write && is_word(waddr, REG_ERR_STATUS);
  assign write_irq_status = do_write && is_word(waddr, REG_IRQ_STATUS);
  assign err_clear = write_err_status ? ERR_BITS'(apply_strobes('0, w_data_q, w_strb_q)) : '0;

  // Update sticky and interrupt status; a new event wins over a clear
  logic [IRQ_BITS-1:0] irq_clear;

  assign irq_clear = write_irq_status ? IRQ_BITS'(apply_strobes('0, w_data_q, w_strb_q)) : '0;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      err_status_q <= '0;
      irq_ring_q <= '0;
      irq_pps_q <= 1'b0;
      irq_time_mark_q <= 1'b0;
    end else begin
      err_status_q <= (err_status_q & ~err_clear) | err_set;
      irq_ring_q <= (irq_ring_q & ~irq_clear[NUM_RINGS-1:0]) | ring_irq_i;
      irq_pps_q <= (irq_pps_q && !irq_clear[IRQ_PPS]) || pps_irq_i;
      irq_time_mark_q <= (irq_time_mark_q && !irq_clear[IRQ_TIME_MARK]) || time_mark_irq_i;
    end
  end

  // Show the correlator and the ring writer whether their losses still stand in ERR_STATUS
  assign dump_lost_status_o = err_status_q[ERR_DUMP_LOST];
  assign copy_lost_status_o = err_status_q[ERR_DUMP_COPY_LOST];

  // The error bit follows ERR_STATUS and is cleared there
  always_comb begin
    irq_status = '0;
    irq_status[NUM_RINGS-1:0] = irq_ring_q;
    irq_status[IRQ_ERROR] = |err_status_q;
    irq_status[IRQ_PPS] = irq_pps_q;
    irq_status[IRQ_TIME_MARK] = irq_time_mark_q;
  end

  // Register the interrupt
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Count events; a clearing read and an increment in one cycle leave a count of one
  logic read_overflow;
  logic read_reject;
  logic read_gap;
  logic read_discontinuity;
  logic read_events_lost;
  logic read_meas_lost;

  assign read_overflow = do_read && is_word(raddr, REG_CMD_OVERFLOW_COUNT);
  assign read_reject = do_read && is_word(raddr, REG_CMD_REJECT_COUNT);
  assign read_gap = do_read && is_word(raddr, REG_SAMPLE_GAP_COUNT);
  assign read_discontinuity = do_read && is_word(raddr, REG_DISCONTINUITY_COUNT);
  assign read_events_lost = do_read && is_word(raddr, REG_EVENTS_LOST_COUNT);
  assign read_meas_lost = do_read && is_word(raddr, REG_MEAS_LOST_COUNT);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      overflow_count_q <= '0;
      reject_count_q <= '0;
      gap_count_q <= '0;
      discontinuity_count_q <= '0;
      events_lost_count_q <= '0;
      meas_lost_count_q <= '0;
    end else begin
      overflow_count_q <= count_next(overflow_count_q, read_overflow, push_refused);
      reject_count_q <= count_next(reject_count_q, read_reject, cmd_reject_i);
      gap_count_q <= count_next(gap_count_q, read_gap, gap_i);
      discontinuity_count_q <= count_next(
          discontinuity_count_q, read_discontinuity, discontinuity_i
      );
      events_lost_count_q <= count_next(events_lost_count_q, read_events_lost, events_lost_i);
      meas_lost_count_q <= corr_meas_overflow ? COUNTER_MAX : count_next(
          meas_lost_count_q, read_meas_lost, corr_meas_loss
      );
    end
  end

  // Count records dropped by disabled rings
  logic [NUM_RINGS-1:0] read_drop;
  logic [NUM_RINGS-1:0][WORD_W-1:0] drop_count;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : gen_drop_count
    assign read_drop[r]  = do_read && is_word(raddr, REG_RING_DROP0 + AXIL_ADDR_W'(4 * r));
    assign drop_count[r] = ring_drop_count_q[r];

    always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
      if (!core_rst_ni) begin
        ring_drop_count_q[r] <= '0;
      end else begin
        ring_drop_count_q[r] <=
            count_add(ring_drop_count_q[r], read_drop[r], ring_status_i[r].dropped);
      end
    end

    // Index signals declared outside the loop here. Verilator takes sampled expressions of the
    // loop's own signals as equal in every iteration, so each would read the first one's past.
    `AZ_ASSERT(drop_count_moves_on_drop_or_read, core_clk_i, core_rst_ni,
               ring_status_i[r].dropped == '0 && !read_drop[r] |=> $stable(drop_count[r]))
  end

  // Clear the slices' refill maximum in the cycle that the read samples it
  assign refill_max_clear_o = do_read && is_word(raddr, REG_CODE_REFILL_MAX);

  // Latch high words on low-word reads
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      sample_high_q <= '0;
      epoch_high_q  <= '0;
      mark_high_q   <= '0;
      mark_phase_q  <= '0;
    end else if (do_read) begin
      if (is_word(raddr, REG_SAMPLE_COUNT_LO)) begin
        sample_high_q <= sample_count_i[63:32];
      end
      if (is_word(raddr, REG_EPOCH_COUNT_LO)) begin
        epoch_high_q <= epoch_count_i[63:32];
      end
      if (is_word(raddr, REG_TIME_MARK_LO)) begin
        mark_high_q  <= time_mark_count_i[63:32];
        mark_phase_q <= time_mark_phase_i;
      end
    end
  end

  // Keep the channel registers
  logic chan_hit;
  logic [WORD_W-1:0] chan_value;

  az_regs_chan u_chan (
      .core_clk_i         (core_clk_i),
      .core_rst_ni        (core_rst_ni),
      .read_i             (do_read),
      .read_word_i        (raddr),
      .hit_o              (chan_hit),
      .value_o            (chan_value),
      .chan_status_i      (chan_status_i),
      .phase_lock_i       (phase_lock_i),
      .code_lock_i        (code_lock_i),
      .bsync_running_i    (bsync_running_i),
      .cn0_i              (cn0_i),
      .dump_loss_valid_i  (corr_dump_loss),
      .dump_loss_channel_i(corr_loss_i.channel),
      .dump_loss_count_i  (corr_loss_i.count),
      .copy_loss_valid_i  (dma_copy_loss),
      .copy_loss_channel_i(dma_loss_i.channel)
  );

  // Compose the front-end words
  function automatic logic [WORD_W-1:0] fe_word(
      logic [BAND_W-1:0] band, logic [1:0] register, logic [NUM_BANDS_MAX-1:0][31:0] mag,
      logic [NUM_BANDS_MAX-1:0][31:0] sat, logic [NUM_BANDS_MAX-1:0][15:0] dc);
    if (32'(band) >= NUM_BANDS) begin
      return '0;
    end
    case (register)
      2'd0: return mag[band];
      2'd1: return sat[band];
      2'd2: return 32'(dc[band]);
      default: return '0;
    endcase
  endfunction

  // Select the read value
  logic [1:0] read_ring;
  logic fe_band;

  assign read_ring = raddr[4:3];
  assign fe_band   = raddr[2];

  always_comb begin
    read_value = '0;
    if (chan_hit) begin
      read_value = chan_value;
    end else if (read_ring_block) begin
      case (raddr[2:0])
        RING_BASE_LO: read_value = ring_base_lo_q[read_ring];
        RING_BASE_HI: read_value = ring_base_hi_q[read_ring];
        RING_CTRL: read_value = ring_ctrl_q[read_ring];
        RING_WRITE_INDEX: read_value = ring_status_i[read_ring].write_index;
        RING_READ_INDEX: read_value = ring_read_index_q[read_ring];
        RING_COALESCE: read_value = ring_coalesce_q[read_ring];
        RING_FAIL_COUNT: read_value = ring_status_i[read_ring].fail_count;
        default: read_value = ring_status_i[read_ring].last_fail;
      endcase
    end else if ({raddr[WORD_ADDR_W-1:3], 5'd0} == REG_FE_BAND0) begin
      read_value = fe_word(BAND_W'(fe_band), raddr[1:0], agc_mag_i, agc_sat_i, dc_i);
    end else if ({raddr[WORD_ADDR_W-1:2], 4'd0} == REG_RING_DROP0) begin
      read_value = ring_drop_count_q[raddr[1:0]];
    end else if ({raddr[WORD_ADDR_W-1:3], 5'd0} == REG_CMD_ARG0) begin
      read_value = cmd_args_q[raddr[2:0]];
    end else begin
      case ({
        raddr, 2'b00
      })
        REG_ID: read_value = BLOCK_ID;
        REG_CONFIG: read_value = CONFIG_VALUE;
        REG_FE_CTRL: read_value = fe_ctrl_q;
        REG_STATUS: begin
          read_value[0]   = running_i;
          read_value[1]   = dispatch_busy_i;
          read_value[7:2] = fifo_level;
          for (int unsigned r = 0; r < NUM_RINGS; r++) begin
            read_value[8+r] = ring_status_i[r].full;
          end
          read_value[12] = acq_busy_i;
        end
        REG_IRQ_STATUS: read_value = 32'(irq_status);
        REG_IRQ_ENABLE: read_value = 32'(irq_enable_q);
        REG_ERR_STATUS: read_value = 32'(err_status_q);
        REG_CMD_STATUS: read_value = {cmd_number_q, dispatch_opcode_i, 2'b00, fifo_level};
        REG_CMD_OVERFLOW_COUNT: read_value = overflow_count_q;
        REG_CMD_REJECT_COUNT: read_value = reject_count_q;
        REG_SAMPLE_COUNT_LO: read_value = sample_count_i[31:0];
        REG_SAMPLE_COUNT_HI: read_value = sample_high_q;
        REG_EPOCH_COUNT_LO: read_value = epoch_count_i[31:0];
        REG_EPOCH_COUNT_HI: read_value = epoch_high_q;
        REG_SAMPLE_GAP_COUNT: read_value = gap_count_q;
        REG_DISCONTINUITY_COUNT: read_value = discontinuity_count_q;
        REG_EVENTS_LOST_COUNT: read_value = events_lost_count_q;
        REG_MEAS_LOST_COUNT: read_value = meas_lost_count_q;
        REG_TIME_MARK_LO: read_value = time_mark_count_i[31:0];
        REG_TIME_MARK_HI: read_value = mark_high_q;
        REG_TIME_MARK_PHASE: read_value = 32'(mark_phase_q);
        REG_CODE_REFILL_MAX: read_value = 32'(refill_max_i);
        REG_FE_AGC_MAG_B2: read_value = fe_word(BAND_W'(2), 2'd0, agc_mag_i, agc_sat_i, dc_i);
        REG_FE_AGC_SAT_B2: read_value = fe_word(BAND_W'(2), 2'd1, agc_mag_i, agc_sat_i, dc_i);
        REG_FE_DC_B2: read_value = fe_word(BAND_W'(2), 2'd2, agc_mag_i, agc_sat_i, dc_i);
        default: read_value = '0;
      endcase
    end
  end

  // Count losses of every generation alike. Measurement and ring-copy reports stand for one loss.
  logic unused_loss_fields;
  assign unused_loss_fields = ^{corr_loss_i.gen, dma_loss_i.gen, dma_loss_i.count};

  // Decode whole words only
  logic unused_byte_address;
  assign unused_byte_address = ^{s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  // Check the AXI4-Lite handshakes
  `AZ_ASSERT(closed_after_reset, core_clk_i, core_rst_ni,
             !axil_open |-> !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o)

  `AZ_ASSERT(bvalid_held, core_clk_i, core_rst_ni,
             s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable(s_axil_bresp_o))

  `AZ_ASSERT(rvalid_held, core_clk_i, core_rst_ni,
             s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable(s_axil_rdata_o))

  `AZ_ASSERT(awvalid_held, core_clk_i, core_rst_ni,
             s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i)

  `AZ_ASSERT(wvalid_held, core_clk_i, core_rst_ni,
             s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i)

  `AZ_ASSERT(arvalid_held, core_clk_i, core_rst_ni,
             s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i)

  // Check the command FIFO and the loss sources
  `AZ_ASSERT(cmd_held, core_clk_i, core_rst_ni,
             cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o))

  `AZ_ASSERT(
      corr_loss_kind, core_clk_i, core_rst_ni,
      corr_loss_valid_i |-> corr_loss_i.kind inside {LOSS_DUMP, LOSS_MEAS, LOSS_MEAS_OVERFLOW})

  `AZ_ASSERT(corr_dump_loss_counted, core_clk_i, core_rst_ni,
             corr_dump_loss |-> corr_loss_i.count != '0)

  `AZ_ASSERT(dma_loss_kind, core_clk_i, core_rst_ni,
             dma_loss_valid_i |-> dma_loss_i.kind == LOSS_RING_COPY)

  // Keep the DC-removal bits of bands that the build lacks at zero
  `AZ_ASSERT(absent_band_bits_clear, core_clk_i, core_rst_ni, (fe_ctrl_q & FE_CTRL_ABSENT) == '0)

  `AZ_COVER(push_refused_seen, core_clk_i, core_rst_ni, push_refused)

  `AZ_COVER(clear_meets_increment, core_clk_i, core_rst_ni, read_gap && gap_i)

  `AZ_COVER(w1c_meets_set, core_clk_i, core_rst_ni, irq_clear[0] && ring_irq_i[0])

  `AZ_COVER(band_two_read, core_clk_i, core_rst_ni,
            do_read && {raddr[WORD_ADDR_W-1:2], 4'd0} == REG_FE_AGC_MAG_B2)

endmodule
