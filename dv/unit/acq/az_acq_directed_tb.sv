// Acquisition search budget testbench

`timescale 1ns / 1ps

module az_acq_directed_tb;

  import az_pkg::*;

  localparam int unsigned BUDGET_CYCLES = 3_500_000;
  localparam int unsigned TIMEOUT_CYCLES = 4_000_000;
  localparam int unsigned CODE_LATENCY = 120;
  localparam int unsigned REPORT_CYCLES = 500_000;
  localparam logic [31:0] INVALID_SAMPLES = 32'd1234;

  logic core_clk = 1'b0;
  logic core_rst_n = 1'b1;

  always #0.94 core_clk = ~core_clk;

  logic job_valid;
  acq_job_t job;
  logic job_ready;
  logic queue_full;
  logic busy;
  logic capture_valid;
  snap_capture_t capture;
  logic capture_ready;
  logic snap_valid;
  sample_t snap_sample;
  logic snap_first;
  logic [COUNT_W-1:0] snap_count;
  logic code_req_valid;
  acq_code_req_t code_req;
  logic code_req_ready;
  logic code_rsp_valid;
  logic [HALF_CHIPS-1:0] code_rsp;
  logic result_valid;
  acq_result_t result;
  logic [SEQ_W-1:0] result_seq;
  logic ev_valid;
  event_t ev;

  az_acq dut (
      .core_clk_i             (core_clk),
      .core_rst_ni            (core_rst_n),
      .job_valid_i            (job_valid),
      .job_i                  (job),
      .job_ready_o            (job_ready),
      .queue_full_o           (queue_full),
      .busy_o                 (busy),
      .capture_valid_o        (capture_valid),
      .capture_o              (capture),
      .capture_ready_i        (capture_ready),
      .capture_abort_i        (1'b0),
      .capture_discontinuity_i(1'b0),
      .snap_invalid_i         (INVALID_SAMPLES),
      .snap_valid_i           (snap_valid),
      .snap_sample_i          (snap_sample),
      .snap_first_i           (snap_first),
      .snap_count_i           (snap_count),
      .code_req_valid_o       (code_req_valid),
      .code_req_o             (code_req),
      .code_req_ready_i       (code_req_ready),
      .code_rsp_valid_i       (code_rsp_valid),
      .code_rsp_i             (code_rsp),
      .code_ram_writing_i     (1'b0),
      .result_valid_o         (result_valid),
      .result_o               (result),
      .result_ready_i         (1'b1),
      .result_seq_i           (result_seq),
      .sample_count_i         (64'(cycle / 13)),
      .ev_valid_o             (ev_valid),
      .ev_o                   (ev),
      .ev_ready_i             (1'b1)
  );

  // Count the cycles and the records
  longint unsigned cycle = 0;
  int unsigned records = 0;
  int unsigned events = 0;

  always @(posedge core_clk) begin
    cycle <= cycle + 1;
    if ((cycle % REPORT_CYCLES) == 0 && cycle != 0) begin
      $display("cycle %0d, %0d records so far", cycle, records);
    end
    if (cycle == TIMEOUT_CYCLES) begin
      $error("timed out with %0d records", records);
      $finish;
    end
  end

  // Answer code requests in order after a fixed latency
  longint unsigned answer_at[$];

  assign code_req_ready = 1'b1;

  always @(posedge core_clk) begin
    if (code_req_valid && code_req_ready) begin
      answer_at.push_back(cycle + CODE_LATENCY);
    end
  end

  always @(negedge core_clk) begin
    code_rsp_valid <= 1'b0;
    if (answer_at.size() != 0 && answer_at[0] <= cycle) begin
      void'(answer_at.pop_front());
      code_rsp_valid <= 1'b1;
      code_rsp <= $urandom;
    end
  end

  // Take the capture and deliver noise samples, one a cycle
  int unsigned samples_left = 0;
  int unsigned samples_sent = 0;

  always @(posedge core_clk) begin
    if (capture_valid && capture_ready) begin
      samples_left <= SNAPSHOT_MS_SAMPLES * int'(capture.ms);
      samples_sent <= 0;
      $display("cycle %0d: capture of %0d ms", cycle, capture.ms);
    end
  end

  always @(negedge core_clk) begin
    capture_ready <= capture_valid;
    snap_valid <= 1'b0;
    snap_first <= 1'b0;
    if (samples_left != 0) begin
      snap_valid   <= 1'b1;
      snap_first   <= (samples_sent == 0);
      snap_sample  <= sample_t'($urandom);
      snap_count   <= 64'd5000;
      samples_left <= samples_left - 1;
      samples_sent <= samples_sent + 1;
    end
  end

  // Collect the records
  longint unsigned record_cycle[2];
  acq_result_t record[2];

  always @(posedge core_clk) begin
    if (result_valid && core_rst_n) begin
      if (records < 2) begin
        record_cycle[records] = cycle;
        record[records] = result;
      end
      records++;
      $display("cycle %0d: record of job %0d, status %0d, noise floor %0d", cycle, result.job_id,
               result.status, result.noise_floor);
    end
  end

  // Number the records as the ring does and check one ACQ_DONE per record
  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      result_seq <= '0;
    end else if (result_valid) begin
      result_seq <= result_seq + 1'b1;
    end
  end

  always @(posedge core_clk) begin
    if (ev_valid && core_rst_n) begin
      if (ev.event_type != EV_ACQ_DONE || ev.word1 != {SEQ_W'(events), record[events].status,
                                                       record[events].job_id}) begin
        $error("event %0d: type %0h, word 1 %0h", events, ev.event_type, ev.word1);
      end
      events++;
    end
  end

  // Define a job
  function automatic acq_job_t make_job(logic [7:0] id, logic capture_first, int unsigned bin_count,
                                        logic [LFSR_W-1:0] b_taps);
    acq_job_t value;
    value = '0;
    value.job_id = id;
    value.capture = capture_first;
    value.coh_m1 = 4'd0;
    value.noncoh = 8'd10;
    value.first_bin_hz = -32'sd10000;
    value.bin_step_hz = 16'd500;
    value.bin_count = ACQ_BIN_W'(bin_count);
    value.chips_per_ms = ACQ_CPM_W'(1023);
    value.lo_rate = 32'h1000_0000;
    value.code.code_type = CODE_LFSR;
    value.code.a_stages = 5'd10;
    value.code.b_stages = 5'd10;
    value.code.b_enable = 1'b1;
    value.code.length = CHIP_W'(1023);
    value.code.a_taps = LFSR_W'(17'h204);
    value.code.a_init = LFSR_W'(17'h3FF);
    value.code.b_taps = b_taps;
    value.code.b_init = LFSR_W'(17'h3FF);
    value.code.a_short = CHIP_W'(1023);
    value.code.b_short = CHIP_W'(1023);
    return value;
  endfunction

  // Hold a 10 ms snapshot, then search 41 bins of it with another code
  initial begin
    longint unsigned cycles;
    job_valid = 1'b0;
    job = '0;

    // Assert the reset before the first clock edge, so that a random start sees an edge
    #0.2;
    core_rst_n = 1'b0;
    repeat (4) @(negedge core_clk);
    core_rst_n = 1'b1;
    foreach (record_cycle[k]) begin
      record_cycle[k] = 0;
    end

    for (int k = 0; k < 2; k++) begin
      @(negedge core_clk);
      job_valid = 1'b1;
      job = (k == 0) ? make_job(8'd1, 1'b1, 1, LFSR_W'(17'h2C4)) :
          make_job(8'd2, 1'b0, 41, LFSR_W'(17'h3A6));
      do @(posedge core_clk); while (!job_ready);
      @(negedge core_clk);
      job_valid = 1'b0;
      $display("cycle %0d: job %0d queued", cycle, job.job_id);
    end

    wait (records == 2);
    repeat (4) @(negedge core_clk);
    cycles = record_cycle[1] - record_cycle[0];
    $display("41 bins x 10 ms: %0d cycles from the search start to the record, target %0d", cycles,
             BUDGET_CYCLES);
    if (events != records) begin
      $error("%0d ACQ_DONE events for %0d records", events, records);
    end else if (record[1].status != 8'd0) begin
      $error("the search was rejected at start");
    end else if (record[1].invalid_samples != INVALID_SAMPLES) begin
      $error("the record reports %0d invalid samples", record[1].invalid_samples);
    end else if (cycles > BUDGET_CYCLES) begin
      $error("the search took %0d cycles", cycles);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
