// Secondary-code phase search

`include "az_assert.svh"

module az_bsync_search
  import az_pkg::*;
  import az_bsync_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        start_i,
    input search_cmd_t start_cmd_i,
    input logic        abort_i,

    output logic                 busy_o,
    output logic                 live_o,
    output logic [CHANNEL_W-1:0] channel_o,
    output logic [    GEN_W-1:0] gen_o,

    input  logic        dump_valid_i,
    input  bsync_dump_t dump_i,
    output logic        dump_ready_o,

    input logic                  sec_wr_valid_i,
    input logic [           1:0] sec_wr_slot_i,
    input logic [SEC_WORD_W-1:0] sec_wr_word_i,
    input logic [          63:0] sec_wr_data_i,

    output logic             phase_valid_o,
    output sec_phase_write_t phase_o,
    input  logic             phase_ready_i,

    output logic   ev_valid_o,
    output event_t ev_o,
    input  logic   ev_ready_i
);

  localparam int unsigned LANE_W = 6;
  localparam int unsigned CHUNK_W = SEC_INDEX_W - LANE_W;
  localparam int unsigned E_ADDR_W = $clog2(EXTENDED_WORDS);
  localparam int unsigned LENGTH_W = SEC_INDEX_W + 1;
  localparam int unsigned SUM_DEPTH = 3;

  typedef enum logic [2:0] {
    S_IDLE,
    S_RUN,
    S_PASS,
    S_DRAIN,
    S_PHASE,
    S_EVENT
  } state_e;

  typedef logic signed [CORR_W-1:0] lane_t;

  state_e                        state_q;
  search_cmd_t                   cmd_q;
  follow_e                       follow_q;
  logic        [      SEQ_W-1:0] expect_q;
  logic        [  PERIODS_W-1:0] count_q;
  logic        [SEC_INDEX_W-1:0] lane_q;
  logic        [    COUNT_W-1:0] boundary_q;
  status_e                       status_q;
  logic        [   LENGTH_W-1:0] length;
  logic        [   LENGTH_W-1:0] limit;
  logic        [      CHUNK_W:0] chunks;
  logic                          summing;

  assign length  = LENGTH_W'(cmd_q.length_m1) + 1'b1;
  assign limit   = (cmd_q.periods < length) ? cmd_q.periods : length;
  assign chunks  = (CHUNK_W + 1)'((limit + LENGTH_W'(LANES - 1)) >> LANE_W);
  assign summing = state_q == S_RUN && count_q < cmd_q.periods;

  // Extend the code to 2m chips and more, so that every window is a plain slice
  logic                   copy_read;
  logic                   build_active_q;
  logic [SEC_INDEX_W-1:0] build_chip_q;
  logic                   chip_valid_q;
  logic                   fetch_q;
  logic [           63:0] chip_word_q;
  logic [           62:0] assembly_q;
  logic [     LANE_W-1:0] build_bit_q;
  logic [   E_ADDR_W-1:0] build_word_q;
  logic [   E_ADDR_W-1:0] build_words;
  logic                   build_take;
  logic                   build_write;
  logic [           63:0] build_data;
  logic                   chip_wraps;

  assign build_words = E_ADDR_W'(((length + LENGTH_W'(LANES - 1)) >> LANE_W) + LENGTH_W'(chunks) + 1'b1);
  assign copy_read = build_active_q && !chip_valid_q && !fetch_q && !sec_wr_valid_i;
  assign build_take = build_active_q && chip_valid_q;
  assign build_write = build_take && build_bit_q == '1;
  assign build_data = {chip_word_q[build_chip_q[LANE_W-1:0]], assembly_q[62:0]};
  assign chip_wraps = build_chip_q == cmd_q.length_m1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_active_q <= 1'b0;
      build_chip_q <= '0;
      chip_valid_q <= 1'b0;
      fetch_q <= 1'b0;
      build_bit_q <= '0;
      build_word_q <= '0;
    end else begin
      fetch_q <= copy_read;
      if (start_i) begin
        build_active_q <= 1'b1;
        build_chip_q <= '0;
        chip_valid_q <= 1'b0;
        build_bit_q <= '0;
        build_word_q <= '0;
      end else if (state_q == S_EVENT) begin
        build_active_q <= 1'b0;
      end else begin
        if (fetch_q) begin
          chip_valid_q <= 1'b1;
        end
        if (build_take) begin
          build_bit_q  <= build_bit_q + 1'b1;
          build_chip_q <= chip_wraps ? '0 : build_chip_q + 1'b1;
          if (chip_wraps || build_chip_q[LANE_W-1:0] == '1) begin
            chip_valid_q <= 1'b0;
          end
        end
        if (build_write) begin
          build_word_q <= build_word_q + 1'b1;
          if (build_word_q + 1'b1 == build_words) begin
            build_active_q <= 1'b0;
          end
        end
      end
    end
  end

  // Secondary slots as loaded
  logic [SEC_WORD_W+1:0] copy_addr;
  logic [          63:0] copy_rdata;

  assign copy_addr = sec_wr_valid_i ? {sec_wr_slot_i, sec_wr_word_i}
      : {cmd_q.sec_slot, SEC_WORD_W'(build_chip_q >> LANE_W)};

  az_ram_1p #(
      .WIDTH(64),
      .DEPTH(SEC_SLOTS * SEC_WORDS)
  ) u_copy (
      .clk_i  (clk_i),
      .en_i   (sec_wr_valid_i || copy_read),
      .we_i   (sec_wr_valid_i),
      .addr_i (copy_addr),
      .wdata_i(sec_wr_data_i),
      .rdata_o(copy_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (fetch_q) begin
      chip_word_q <= copy_rdata;
    end
    if (build_take && build_bit_q != '1) begin
      assembly_q[build_bit_q] <= chip_word_q[build_chip_q[LANE_W-1:0]];
    end
  end

  // Extended code, read during the pass
  logic                   pass_read;
  logic [SEC_INDEX_W-1:0] pass_phase_q;
  logic [      CHUNK_W:0] pass_step_q;
  logic [    CHUNK_W-1:0] pass_chunk;
  logic                   pass_done_q;
  logic [   E_ADDR_W-1:0] pass_word;
  logic [           63:0] extended_rdata;

  az_ram_1p #(
      .WIDTH(64),
      .DEPTH(EXTENDED_WORDS)
  ) u_extended (
      .clk_i  (clk_i),
      .en_i   (build_write || pass_read),
      .we_i   (build_write),
      .addr_i (build_write ? build_word_q : pass_word),
      .wdata_i(build_data),
      .rdata_o(extended_rdata)
  );

  // Fold the prompt signs into one accumulator per k mod m
  logic                    take_dump;
  logic                    fold_q;
  logic                    fold_fresh_q;
  logic                    fold_negative_q;
  logic  [SEC_INDEX_W-1:0] fold_lane_q;
  logic                    fold_read;
  logic  [    CHUNK_W-1:0] fold_addr;
  lane_t [      LANES-1:0] folded_rdata;
  lane_t [      LANES-1:0] folded_wdata;
  logic  [    CHUNK_W-1:0] folded_addr;
  logic                    sequence_ok;

  assign dump_ready_o = !fold_q;
  assign take_dump = dump_valid_i && dump_ready_o;
  assign sequence_ok = dump_i.seq == expect_q;
  assign fold_read = take_dump && summing && follow_q == FOLLOW_SUM && sequence_ok
      || take_dump && summing && follow_q == FOLLOW_FIRST;
  assign fold_addr = CHUNK_W'(lane_q >> LANE_W);

  always_comb begin
    folded_wdata = folded_rdata;
    if (fold_fresh_q) begin
      folded_wdata[fold_lane_q[LANE_W-1:0]] = fold_negative_q ? -lane_t'(1) : lane_t'(1);
    end else begin
      folded_wdata[fold_lane_q[LANE_W-1:0]] = folded_rdata[fold_lane_q[LANE_W-1:0]]
          + (fold_negative_q ? -lane_t'(1) : lane_t'(1));
    end
  end

  always_comb begin
    if (fold_q) begin
      folded_addr = CHUNK_W'(fold_lane_q >> LANE_W);
    end else if (fold_read) begin
      folded_addr = fold_addr;
    end else begin
      folded_addr = pass_chunk;
    end
  end

  az_ram_1p #(
      .WIDTH(CORR_W * LANES),
      .DEPTH(SEC_WORDS)
  ) u_folded (
      .clk_i  (clk_i),
      .en_i   (fold_q || fold_read || pass_read),
      .we_i   (fold_q),
      .addr_i (folded_addr),
      .wdata_i(folded_wdata),
      .rdata_o(folded_rdata)
  );

  // Follow the channel's dumps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_q <= FOLLOW_WAIT;
      expect_q <= '0;
      count_q <= '0;
      lane_q <= '0;
      boundary_q <= '0;
      fold_q <= 1'b0;
      fold_fresh_q <= 1'b0;
      fold_negative_q <= 1'b0;
      fold_lane_q <= '0;
    end else begin
      fold_q <= fold_read;
      if (start_i) begin
        follow_q <= FOLLOW_WAIT;
        count_q <= '0;
        lane_q <= '0;
        boundary_q <= '0;
      end else if (take_dump && summing) begin
        boundary_q <= dump_i.boundary;
        case (follow_q)
          FOLLOW_WAIT: begin
            if (dump_i.boundary > cmd_q.after) begin
              follow_q <= FOLLOW_FIRST;
            end
          end
          default: begin
            if (follow_q == FOLLOW_FIRST || sequence_ok) begin
              follow_q <= FOLLOW_SUM;
              expect_q <= dump_i.seq + 1'b1;
              count_q <= count_q + 1'b1;
              lane_q <= (lane_q == cmd_q.length_m1) ? '0 : lane_q + 1'b1;
              fold_fresh_q <= count_q < length;
              fold_negative_q <= dump_i.prompt < 0;
              fold_lane_q <= lane_q;
            end
          end
        endcase
      end
    end
  end

  // Correlate every phase, one chunk of 64 chips per cycle
  logic                    arrive_q;
  logic                    arrive_first_q;
  logic                    arrive_last_q;
  logic  [SEC_INDEX_W-1:0] arrive_phase_q;
  logic  [      CHUNK_W:0] arrive_step_q;
  logic  [           63:0] previous_word_q;
  lane_t [      LANES-1:0] previous_lanes_q;

  assign pass_read  = state_q == S_PASS && !pass_done_q;
  assign pass_chunk = CHUNK_W'(pass_step_q);
  assign pass_word  = E_ADDR_W'((pass_phase_q >> LANE_W) + pass_step_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_phase_q <= '0;
      pass_step_q <= '0;
      pass_done_q <= 1'b0;
      arrive_q <= 1'b0;
    end else begin
      arrive_q <= pass_read;
      if (state_q != S_PASS) begin
        pass_phase_q <= '0;
        pass_step_q  <= '0;
        pass_done_q  <= 1'b0;
      end else if (pass_read) begin
        if (pass_step_q == chunks) begin
          pass_step_q  <= '0;
          pass_phase_q <= pass_phase_q + 1'b1;
          if (pass_phase_q == cmd_q.length_m1) begin
            pass_done_q <= 1'b1;
          end
        end else begin
          pass_step_q <= pass_step_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    arrive_phase_q <= pass_phase_q;
    arrive_step_q  <= pass_step_q;
    arrive_first_q <= pass_step_q == 1;
    arrive_last_q  <= pass_step_q == chunks;
    if (arrive_q) begin
      previous_word_q  <= extended_rdata;
      previous_lanes_q <= folded_rdata;
    end
  end

  // Slice the window and sign each folded lane
  logic                    window_valid_q;
  logic                    window_first_q;
  logic                    window_last_q;
  logic  [SEC_INDEX_W-1:0] window_phase_q;
  lane_t [      LANES-1:0] term_q;
  logic  [           63:0] window;

  assign window = 64'({extended_rdata, previous_word_q} >> arrive_phase_q[LANE_W-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= 1'b0;
    end else begin
      window_valid_q <= arrive_q && arrive_step_q != '0 && state_q == S_PASS;
    end
  end

  always_ff @(posedge clk_i) begin
    window_first_q <= arrive_first_q;
    window_last_q  <= arrive_last_q;
    window_phase_q <= arrive_phase_q;
    for (int k = 0; k < LANES; k++) begin
      if (LENGTH_W'((32'(arrive_step_q) - 1) * LANES + k) >= limit) begin
        term_q[k] <= '0;
      end else begin
        term_q[k] <= window[k] ? -previous_lanes_q[k] : previous_lanes_q[k];
      end
    end
  end

  // Add the 64 terms, two tree levels per stage
  logic  [  SUM_DEPTH-1:0] sum_valid_q;
  logic  [  SUM_DEPTH-1:0] sum_first_q;
  logic  [  SUM_DEPTH-1:0] sum_last_q;
  logic  [SEC_INDEX_W-1:0] sum_phase_q [SUM_DEPTH];
  lane_t                   sum1_q      [       16];
  lane_t                   sum2_q      [        4];
  lane_t                   sum3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= '0;
    end else begin
      sum_valid_q <= {sum_valid_q[SUM_DEPTH-2:0], window_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    sum_first_q <= {sum_first_q[SUM_DEPTH-2:0], window_first_q};
    sum_last_q <= {sum_last_q[SUM_DEPTH-2:0], window_last_q};
    sum_phase_q[0] <= window_phase_q;
    for (int d = 1; d < SUM_DEPTH; d++) begin
      sum_phase_q[d] <= sum_phase_q[d-1];
    end
    for (int k = 0; k < 16; k++) begin
      sum1_q[k] <= term_q[4*k] + term_q[4*k+1] + term_q[4*k+2] + term_q[4*k+3];
    end
    for (int k = 0; k < 4; k++) begin
      sum2_q[k] <= sum1_q[4*k] + sum1_q[4*k+1] + sum1_q[4*k+2] + sum1_q[4*k+3];
    end
    sum3_q <= sum2_q[0] + sum2_q[1] + sum2_q[2] + sum2_q[3];
  end

  // Accumulate each phase and keep the first largest magnitude
  lane_t                   correlation;
  logic                    phase_valid_q;
  logic  [SEC_INDEX_W-1:0] phase_q;
  lane_t                   phase_sum_q;
  lane_t                   running_q;
  logic  [SEC_INDEX_W-1:0] best_phase_q;
  logic  [     CORR_W-1:0] best_magnitude_q;
  logic  [     CORR_W-1:0] magnitude;

  assign correlation = sum_first_q[SUM_DEPTH-1] ? sum3_q : running_q + sum3_q;
  assign magnitude   = (phase_sum_q < 0) ? CORR_W'(-phase_sum_q) : CORR_W'(phase_sum_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_valid_q <= 1'b0;
      best_phase_q <= '0;
      best_magnitude_q <= '0;
    end else begin
      phase_valid_q <= sum_valid_q[SUM_DEPTH-1] && sum_last_q[SUM_DEPTH-1];
      if (state_q == S_RUN) begin
        best_phase_q <= '0;
        best_magnitude_q <= '0;
      end else if (phase_valid_q && (phase_q == '0 || magnitude > best_magnitude_q)) begin
        best_phase_q <= phase_q;
        best_magnitude_q <= magnitude;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q[SUM_DEPTH-1]) begin
      running_q <= correlation;
    end
    phase_q <= sum_phase_q[SUM_DEPTH-1];
    phase_sum_q <= correlation;
  end

  // Run the search
  logic                   pipeline_busy;
  logic [SEC_INDEX_W-1:0] applied_index_q;
  logic [   LENGTH_W-1:0] applied_sum;

  assign pipeline_busy = arrive_q || window_valid_q || (|sum_valid_q) || phase_valid_q;
  assign applied_sum   = LENGTH_W'(best_phase_q) + LENGTH_W'(lane_q) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      cmd_q <= '0;
      status_q <= STATUS_NONE;
      applied_index_q <= '0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (start_i) begin
            state_q <= S_RUN;
            cmd_q <= start_cmd_i;
            status_q <= STATUS_NONE;
          end
        end
        S_RUN: begin
          if (abort_i || take_dump && summing && follow_q == FOLLOW_SUM && !sequence_ok) begin
            state_q  <= S_EVENT;
            status_q <= STATUS_ABORTED;
          end else if (count_q == cmd_q.periods && !fold_q && !build_active_q) begin
            state_q <= S_PASS;
          end
        end
        S_PASS: begin
          if (abort_i) begin
            state_q  <= S_EVENT;
            status_q <= STATUS_ABORTED;
          end else if (pass_done_q) begin
            state_q <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (abort_i) begin
            state_q  <= S_EVENT;
            status_q <= STATUS_ABORTED;
          end else if (!pipeline_busy) begin
            status_q <= STATUS_DECIDED;
            applied_index_q <= (applied_sum >= length) ? SEC_INDEX_W'(applied_sum - length)
                : SEC_INDEX_W'(applied_sum);
            state_q <= cmd_q.apply ? S_PHASE : S_EVENT;
          end
        end
        // A write under way cannot be withdrawn, so an abort now only marks the event
        S_PHASE: begin
          if (abort_i) begin
            status_q <= STATUS_ABORTED;
          end
          if (phase_ready_i) begin
            state_q <= S_EVENT;
          end
        end
        default: begin
          if (ev_ready_i) begin
            state_q <= S_IDLE;
          end
        end
      endcase
    end
  end

  assign busy_o = state_q != S_IDLE;
  assign live_o = summing;
  assign channel_o = cmd_q.channel;
  assign gen_o = cmd_q.gen;

  assign phase_valid_o = state_q == S_PHASE;
  assign phase_o = '{channel: cmd_q.channel, gen: cmd_q.gen, sec_index: applied_index_q};

  // Report the phase found or the abort
  always_comb begin
    ev_o = '0;
    ev_o.event_type = EV_SECONDARY;
    ev_o.channel = cmd_q.channel;
    ev_o.words23 = boundary_q;
    ev_o.word1[13:12] = status_q;
    if (status_q == STATUS_DECIDED) begin
      ev_o.word1[10:0] = best_phase_q;
      ev_o.word1[11] = cmd_q.apply;
      ev_o.word1[31:16] = 16'(best_magnitude_q);
    end
  end

  assign ev_valid_o = state_q == S_EVENT;

  // The queue already matched the channel and generation
  logic unused_dump_fields;
  assign unused_dump_fields = ^{dump_i.channel, dump_i.gen};

  `AZ_ASSERT(start_when_idle, clk_i, rst_ni, start_i |-> state_q == S_IDLE)

  `AZ_ASSERT(periods_given, clk_i, rst_ni, start_i |-> start_cmd_i.periods != '0)

  `AZ_ASSERT(phase_held, clk_i, rst_ni,
             phase_valid_o && !phase_ready_i |=> phase_valid_o && $stable(phase_o))

  `AZ_ASSERT(event_held, clk_i, rst_ni, ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(ev_o))

  `AZ_ASSERT(fold_lane_in_range, clk_i, rst_ni, fold_q |-> fold_lane_q <= cmd_q.length_m1)

  `AZ_COVER(search_found, clk_i, rst_ni, ev_valid_o && ev_ready_i && status_q == STATUS_DECIDED)

  `AZ_COVER(abort_during_phase_write, clk_i, rst_ni, phase_valid_o && abort_i)

  `AZ_COVER(search_aborted, clk_i, rst_ni, ev_valid_o && ev_ready_i && status_q == STATUS_ABORTED)

endmodule
