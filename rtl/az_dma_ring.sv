// Ring queue, indexes and interrupt coalescing

`include "az_assert.svh"

module az_dma_ring
  import az_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned RECORD_BYTES_LOG2 = 6,
    parameter bit DROP_WHEN_FULL = 1'b0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input ring_cfg_t cfg_i,

    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             drop_o,

    output logic                  record_request_o,
    input  logic                  record_grant_i,
    output logic [     WIDTH-1:0] record_data_o,
    output logic [     SEQ_W-1:0] record_seq_o,
    output logic [     SEQ_W-1:0] entry_seq_o,
    output logic [AXI_ADDR_W-1:0] record_address_o,
    output logic                  session_o,

    output logic                  copy_request_o,
    input  logic                  copy_grant_i,
    output logic [AXI_ADDR_W-1:0] copy_address_o,
    output logic [          31:0] copy_index_o,

    input logic       publish_i,
    input logic       copy_done_i,
    input logic       publish_session_i,
    input logic [1:0] publish_resp_i,

    output ring_status_t        status_o,
    output logic                irq_o,
    output logic                error_o,
    output logic                error_event_o,
    output logic                error_decerr_o,
    output logic         [31:0] error_index_o,
    output logic                full_event_o,

    output logic                   disabled_event_o,
    output logic [RING_DROP_W-1:0] disabled_dropped_o
);

  localparam int unsigned INDEX_W = 32;
  localparam int unsigned SLOT_W = 15;
  localparam int unsigned LEVEL_W = 16;
  localparam int unsigned LOW_W = SLOT_W + RECORD_BYTES_LOG2;
  localparam int unsigned HIGH_W = AXI_ADDR_W - LOW_W;
  localparam int unsigned HALF_W = HIGH_W / 2;
  localparam int unsigned TIMER_W = 24;
  localparam int unsigned TIMER_UNIT_LOG2 = 8;
  localparam logic [AXI_ADDR_W-1:0] RECORD_MASK = AXI_ADDR_W'((1 << RECORD_BYTES_LOG2) - 1);
  localparam int unsigned OUTSTANDING_W = $clog2(AXI_MAX_WRITES + 1);

  logic awake_q;
  logic enable;
  logic active_d;
  logic active_q;
  logic was_active_q;
  logic start;
  logic stopping;
  logic idle;
  logic session_q;
  logic cooldown_q;
  logic [1:0] warm_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;

  logic offered_drop;
  logic [RING_DROP_W-1:0] queue_count;
  logic [RING_DROP_W-1:0] dropped_d;
  logic [RING_DROP_W-1:0] dropped_q;
  logic disabled_event_q;
  logic [RING_DROP_W-1:0] disabled_dropped_q;

  logic queue_in_valid;
  logic queue_in_ready;
  logic queue_out_valid;
  logic queue_pop;
  logic [$clog2(DEPTH+1)-1:0] queue_level;

  logic [LOW_W-1:0] base_low_q;
  logic [HIGH_W-1:0] base_high_q;
  logic [HALF_W:0] base_lower_next_q;
  logic [HIGH_W-HALF_W-1:0] base_upper_next_q;
  logic [HIGH_W-1:0] base_high_next_q;
  logic [LOW_W:0] record_low;
  logic [LOW_W:0] copy_low_q;
  logic [15:0] copy_offset_q;
  logic copy_enable_q;
  logic [AXI_ADDR_W-1:0] copy_address_q;
  logic [LEVEL_W-1:0] read_index;
  logic [15:0] timeout_q;
  logic [LEVEL_W-1:0] size_mask_q;
  logic [INDEX_W-1:0] issue_q;
  logic [INDEX_W-1:0] write_q;
  logic room_q;
  logic full_d;
  logic full_q;
  logic full_event_q;

  logic publish;
  logic publish_failed;
  logic write_failed;
  logic [INDEX_W-1:0] fail_count_q;
  logic [INDEX_W-1:0] last_fail_q;
  logic error_q;
  logic error_event_q;
  logic error_decerr_q;
  logic copy_pending_q;

  logic [15:0] threshold_m1_q;
  logic [15:0] count_q;
  logic [TIMER_W-1:0] timer_q;
  logic fire_count;
  logic fire_timeout;
  logic irq_q;

  assign enable = cfg_i.enable;
  assign publish = publish_i && (publish_session_i == session_q);
  assign publish_failed = publish && publish_resp_i[1];

  // Count a failed record or write-index copy of this session
  assign write_failed = (publish_i || copy_done_i) && (publish_session_i == session_q) &&
      publish_resp_i[1];

  // Hold the input closed for the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  // Start the ring only when no write of the previous session is outstanding and its queue is
  // empty, so every response belongs to the running session and no dropped record is written.
  assign idle = outstanding_q == '0 && !copy_pending_q && !queue_out_valid;
  assign active_d = enable && (active_q || idle);
  assign start = active_d && !active_q;
  assign stopping = was_active_q && !active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      was_active_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      active_q <= active_d;
      was_active_q <= active_q;
      outstanding_q <= outstanding_q + OUTSTANDING_W'(record_grant_i || copy_grant_i) -
          OUTSTANDING_W'(publish_i || copy_done_i);
    end
  end

  // Queue the ring's records
  assign queue_in_valid = in_valid_i && active_q && awake_q;
  assign queue_pop = record_grant_i || !active_q;

  az_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queue_in_valid),
      .in_ready_o (queue_in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(queue_out_valid),
      .out_ready_i(queue_pop),
      .out_data_o (record_data_o),
      .level_o    (queue_level)
  );

  // Accept or drop the input
  if (DROP_WHEN_FULL) begin : gen_drop
    assign in_ready_o = awake_q && (!active_q || queue_in_ready || !room_q);
    assign drop_o = in_valid_i && awake_q && active_q && !queue_in_ready && !room_q;
  end else begin : gen_wait
    assign in_ready_o = awake_q && (!active_q || queue_in_ready);
    assign drop_o = 1'b0;
  end

  // Count the queue at the disable and every record offered while disabled
  assign offered_drop = in_valid_i && awake_q && !active_q;
  assign dropped_d = (stopping ? queue_count : '0) + RING_DROP_W'(offered_drop);

  always_comb begin
    queue_count = '0;
    queue_count[$bits(queue_level)-1:0] = queue_level;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
      disabled_event_q <= 1'b0;
      disabled_dropped_q <= '0;
    end else begin
      dropped_q <= dropped_d;
      disabled_event_q <= stopping;
      disabled_dropped_q <= queue_count;
    end
  end

  // Take the base, size and copy offset as they stand when the ring starts
  //
  // The incremented base and the copy address settle three cycles after the start, so the first
  // record request waits for them (warm_q).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_low_q <= '0;
      base_high_q <= '0;
      base_lower_next_q <= '0;
      base_upper_next_q <= '0;
      base_high_next_q <= '0;
      copy_offset_q <= '0;
      copy_enable_q <= 1'b0;
      copy_low_q <= '0;
      copy_address_q <= '0;
      timeout_q <= '0;
      size_mask_q <= '0;
      threshold_m1_q <= '0;
      warm_q <= '0;
    end else begin
      if (start) begin
        base_low_q <= cfg_i.base[LOW_W-1:0] & ~LOW_W'(RECORD_MASK);
        base_high_q <= cfg_i.base[AXI_ADDR_W-1:LOW_W];
        copy_offset_q <= cfg_i.copy_offset;
        size_mask_q <= ~('1 << cfg_i.size_log2);
      end
      warm_q <= start ? '0 : {warm_q[0], 1'b1};
      base_lower_next_q <= {1'b0, base_high_q[HALF_W-1:0]} + 1'b1;
      base_upper_next_q <= base_high_q[HIGH_W-1:HALF_W] + 1'b1;
      base_high_next_q <= {
        base_lower_next_q[HALF_W] ? base_upper_next_q : base_high_q[HIGH_W-1:HALF_W],
        base_lower_next_q[HALF_W-1:0]
      };
      copy_enable_q <= copy_offset_q != '0;
      copy_low_q <= {1'b0, base_low_q} + (LOW_W + 1)'({copy_offset_q[15:3], 3'b000});
      copy_address_q <= {copy_low_q[LOW_W] ? base_high_next_q : base_high_q, copy_low_q[LOW_W-1:0]};
      timeout_q <= cfg_i.coalesce_timeout;
      threshold_m1_q <= (cfg_i.coalesce_count == '0) ? '0 : cfg_i.coalesce_count - 1'b1;
    end
  end

  // Compare the published records with the read index
  assign read_index = cfg_i.read_index[LEVEL_W-1:0];

  assign full_d = active_q && (((write_q[LEVEL_W-1:0] - read_index) & ~size_mask_q) != '0);

  // Request a record burst
  assign record_request_o = queue_out_valid && active_q && room_q && !cooldown_q && warm_q[1];
  assign record_seq_o = issue_q[SEQ_W-1:0];
  assign record_low = {1'b0, base_low_q} +
      (LOW_W + 1)'({issue_q[SLOT_W-1:0] & size_mask_q[SLOT_W-1:0], {RECORD_BYTES_LOG2{1'b0}}});
  assign record_address_o = {
    record_low[LOW_W] ? base_high_next_q : base_high_q, record_low[LOW_W-1:0]
  };
  assign session_o = session_q;

  // Give a record entering the queue the sequence it will be issued with, after the records ahead
  // of it. A disabled ring discards the record, so it reads 0.
  assign entry_seq_o = active_q ? issue_q[SEQ_W-1:0] + SEQ_W'(queue_level) : '0;

  // Request a write-index copy, also after a disable for the records still publishing
  assign copy_request_o = copy_pending_q;
  assign copy_address_o = copy_address_q;
  assign copy_index_o = write_q;

  // Track the session, issue and write indexes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_q <= 1'b0;
      cooldown_q <= 1'b0;
      issue_q <= '0;
      write_q <= '0;
      room_q <= 1'b0;
      full_q <= 1'b0;
      full_event_q <= 1'b0;
      copy_pending_q <= 1'b0;
    end else begin
      cooldown_q <= record_grant_i;
      room_q <= ((issue_q[LEVEL_W-1:0] - read_index) & ~size_mask_q) == '0;
      full_q <= full_d;
      full_event_q <= full_d && !full_q;
      if (start) begin
        session_q <= !session_q;
        issue_q   <= '0;
        write_q   <= '0;
      end else begin
        if (record_grant_i) begin
          issue_q <= issue_q + 1'b1;
        end
        if (publish) begin
          write_q <= write_q + 1'b1;
        end
      end
      if (publish && copy_enable_q) begin
        copy_pending_q <= 1'b1;
      end else if (copy_grant_i) begin
        copy_pending_q <= 1'b0;
      end
    end
  end

  // Record failed writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_count_q <= '0;
      last_fail_q <= '0;
      error_q <= 1'b0;
      error_event_q <= 1'b0;
      error_decerr_q <= 1'b0;
    end else begin
      error_q <= write_failed;
      error_event_q <= publish_failed;
      error_decerr_q <= publish_resp_i == AXI_RESP_DECERR;
      if (publish_failed) begin
        last_fail_q <= write_q;
      end
      if (write_failed && fail_count_q != '1) begin
        fail_count_q <= fail_count_q + 1'b1;
      end
    end
  end

  // Coalesce interrupts by count or timeout
  assign fire_count = publish && (count_q >= threshold_m1_q);
  assign fire_timeout = (count_q != '0) && (timeout_q != '0) &&
      (timer_q[TIMER_W-1:TIMER_UNIT_LOG2] >= timeout_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      timer_q <= '0;
      irq_q   <= 1'b0;
    end else begin
      irq_q <= active_q && (fire_count || fire_timeout);
      if (!active_q || fire_count) begin
        count_q <= '0;
        timer_q <= '0;
      end else if (fire_timeout) begin
        // Count a record published as the timeout fires toward the next interrupt, so that it
        // never waits for a later record to be reported
        count_q <= 16'(publish);
        timer_q <= '0;
      end else begin
        if (publish && count_q != '1) begin
          count_q <= count_q + 1'b1;
        end
        if (count_q == '0) begin
          timer_q <= '0;
        end else if (timer_q != '1) begin
          timer_q <= timer_q + 1'b1;
        end
      end
    end
  end

  // Drive the status
  assign status_o.write_index = write_q;
  assign status_o.fail_count = fail_count_q;
  assign status_o.last_fail = last_fail_q;
  assign status_o.full = full_q;
  assign status_o.dropped = dropped_q;
  assign disabled_event_o = disabled_event_q;
  assign disabled_dropped_o = disabled_dropped_q;
  assign irq_o = irq_q;
  assign error_o = error_q;
  assign error_event_o = error_event_q;
  assign error_decerr_o = error_decerr_q;
  assign error_index_o = last_fail_q;
  assign full_event_o = full_event_q;

  `AZ_ASSERT(grant_only_when_requested, clk_i, rst_ni, record_grant_i |-> record_request_o)

  `AZ_ASSERT(one_response_at_a_time, clk_i, rst_ni, !(publish_i && copy_done_i))

  `AZ_ASSERT(copy_grant_only_when_requested, clk_i, rst_ni, copy_grant_i |-> copy_request_o)

  `AZ_ASSERT(publish_behind_issue, clk_i, rst_ni, (issue_q - write_q) <= AXI_MAX_WRITES)

  `AZ_ASSERT(input_held, clk_i, rst_ni, in_valid_i && !in_ready_o |=> in_valid_i && $stable
                                        (in_data_i))

  `AZ_ASSERT(record_in_one_page, clk_i, rst_ni,
             record_request_o |-> (record_address_o[11:0] & 12'(RECORD_MASK)) == '0)

  // Check the disable rules
  if (DEPTH + 1 >= 2 ** RING_DROP_W) begin : gen_drop_width_check
    $error("az_dma_ring drops more records in a cycle than the drop count carries");
  end

  `AZ_ASSERT(no_issue_while_disabled, clk_i, rst_ni, !active_q |-> !record_grant_i)

  `AZ_ASSERT(publish_only_issued, clk_i, rst_ni, publish_i |-> issue_q != write_q)

  `AZ_ASSERT(response_outstanding, clk_i, rst_ni, publish_i || copy_done_i |-> outstanding_q != '0)

  `AZ_ASSERT(response_in_session, clk_i, rst_ni,
             publish_i || copy_done_i |-> publish_session_i == session_q)

  `AZ_ASSERT(outstanding_in_range, clk_i, rst_ni, 32'(outstanding_q) <= AXI_MAX_WRITES)

  `AZ_ASSERT(start_clean, clk_i, rst_ni, start |-> outstanding_q == '0 && queue_level == '0)

  `AZ_ASSERT(disabled_ring_frozen, clk_i, rst_ni, !active_q && !start |=> $stable(issue_q))

  `AZ_ASSERT(offered_record_taken_once, clk_i, rst_ni, in_valid_i && in_ready_o |-> $onehot
                                                       ({queue_in_valid && queue_in_ready, drop_o,
                                                         offered_drop}))

`ifndef SYNTHESIS
  // Account for every record that entered the queue since the ring started
  logic [31:0] entered_q;
  logic [31:0] dropped_queued_q;
  logic [31:0] discarded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q <= '0;
      dropped_queued_q <= '0;
      discarded_q <= '0;
    end else if (start) begin
      entered_q <= '0;
      dropped_queued_q <= '0;
      discarded_q <= '0;
    end else begin
      entered_q <= entered_q + 32'(queue_in_valid && queue_in_ready);
      dropped_queued_q <= dropped_queued_q + (stopping ? 32'(queue_level) : '0);
      discarded_q <= discarded_q + 32'(queue_out_valid && !active_q);
    end
  end

  `AZ_ASSERT(queued_records_accounted, clk_i, rst_ni,
             active_q || stopping |-> entered_q == issue_q + 32'(queue_level) + dropped_queued_q)

  `AZ_ASSERT(counted_drops_discarded, clk_i, rst_ni, start |-> discarded_q == dropped_queued_q)
`endif

  `AZ_COVER(disabled_with_queue, clk_i, rst_ni, stopping && queue_level != '0)

  `AZ_COVER(disabled_with_writes_outstanding, clk_i, rst_ni, stopping && outstanding_q != '0)

  `AZ_COVER(enabled_during_drain, clk_i, rst_ni, enable && !active_q && !idle)

  `AZ_COVER(ring_became_full, clk_i, rst_ni, full_event_q)

  `AZ_COVER(copy_dropped, clk_i, rst_ni, drop_o)

  `AZ_COVER(interrupt_by_timeout, clk_i, rst_ni, fire_timeout && !fire_count)

  `AZ_COVER(publish_at_timeout, clk_i, rst_ni, fire_timeout && !fire_count && publish)

  `AZ_COVER(base_written_while_running, clk_i, rst_ni,
            active_q && cfg_i.base[AXI_ADDR_W-1:LOW_W] != base_high_q)

endmodule
