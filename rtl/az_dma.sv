// Ring writers and AXI4 master

`include "az_assert.svh"

module az_dma
  import az_pkg::*;
#(
    parameter logic [NUM_EVENT_SOURCES-1:0] CAN_WAIT = NUM_EVENT_SOURCES'(
        (1 << EVSRC_DISPATCH) | (1 << EVSRC_BSYNC) | (1 << EVSRC_ACQ) | (1 << EVSRC_START)),
    parameter int unsigned DUMP_QUEUE_DEPTH = 8,
    parameter int unsigned MEAS_QUEUE_DEPTH = 8,
    parameter int unsigned ACQ_QUEUE_DEPTH = 2,
    parameter int unsigned EVENT_QUEUE_DEPTH = 8
) (
    input logic core_clk_i,
    input logic core_rst_ni,

    input  ring_cfg_t    [NUM_RINGS-1:0] ring_cfg_i,
    output ring_status_t [NUM_RINGS-1:0] ring_status_o,
    input  logic         [  COUNT_W-1:0] sample_count_i,

    input  logic  dump_valid_i,
    input  dump_t dump_i,
    output logic  dump_ready_o,

    input  logic  meas_valid_i,
    input  meas_t meas_i,
    output logic  meas_ready_o,

    input  logic                    acq_valid_i,
    input  acq_result_t             acq_i,
    output logic                    acq_ready_o,
    output logic        [SEQ_W-1:0] acq_seq_o,

    input  logic   [NUM_EVENT_SOURCES-1:0] ev_valid_i,
    input  event_t [NUM_EVENT_SOURCES-1:0] ev_i,
    output logic   [NUM_EVENT_SOURCES-1:0] ev_ready_o,
    output logic                           events_lost_o,

    output logic  loss_valid_o,
    output loss_t loss_o,
    input  logic  copy_lost_status_i,

    output logic [NUM_RINGS-1:0] ring_irq_o,
    output logic [NUM_RINGS-1:0] ring_error_o,

    input  logic                  rd_cmd_valid_i,
    input  logic [AXI_ADDR_W-1:0] rd_cmd_addr_i,
    input  logic [          15:0] rd_cmd_words_i,
    output logic                  rd_cmd_ready_o,
    output logic                  rd_data_valid_o,
    input  logic                  rd_data_ready_i,
    output logic [AXI_DATA_W-1:0] rd_data_o,
    output logic                  rd_data_last_o,
    output logic                  rd_data_error_o,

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
    output logic                    m_axi_rready_o
);

  localparam int unsigned MAX_BEATS = 8;
  localparam int unsigned BEAT_W = $clog2(MAX_BEATS);
  localparam int unsigned RECORD_WORDS = 2 * MAX_BEATS;
  localparam int unsigned STROBE_W = AXI_DATA_W / 8;
  localparam int unsigned NUM_REQUESTS = 2 * NUM_RINGS;
  localparam int unsigned COPY_LOST_SLOT = 2 * NUM_RINGS - 1;
  localparam int unsigned DISABLED_SLOT = 2 * NUM_RINGS;
  localparam int unsigned NUM_INTERNAL = DISABLED_SLOT + NUM_RINGS - 1;
  localparam int unsigned RING_IN_W = $bits(dump_t);
  localparam int unsigned DUMP_RING = int'(RING_DUMP);
  localparam int unsigned MEAS_RING = int'(RING_MEAS);
  localparam int unsigned ACQ_RING = int'(RING_ACQ);
  localparam int unsigned EVENT_RING = int'(RING_EVENT);
  localparam int unsigned NUM_MERGED = NUM_EVENT_SOURCES + 1;
  localparam int unsigned OWN_SOURCE = NUM_EVENT_SOURCES;
  localparam logic [NUM_MERGED-1:0] MERGE_CAN_WAIT = {1'b1, CAN_WAIT};

  typedef logic [RECORD_WORDS-1:0][31:0] record_words_t;
  typedef logic [MAX_BEATS-1:0][AXI_DATA_W-1:0] record_beats_t;

  typedef struct packed {
    logic       copy;
    logic [1:0] ring;
    logic       session;
  } response_tag_t;

  // Ring shapes: queue width, queue depth and record size
  function automatic int unsigned ring_width(int unsigned ring);
    case (ring)
      DUMP_RING: return $bits(dump_t);
      MEAS_RING: return $bits(meas_t);
      ACQ_RING:  return $bits(acq_result_t);
      default:   return $bits(event_t);
    endcase
  endfunction

  function automatic int unsigned ring_depth(int unsigned ring);
    case (ring)
      DUMP_RING: return DUMP_QUEUE_DEPTH;
      MEAS_RING: return MEAS_QUEUE_DEPTH;
      ACQ_RING:  return ACQ_QUEUE_DEPTH;
      default:   return EVENT_QUEUE_DEPTH;
    endcase
  endfunction

  function automatic int unsigned record_bytes_log2(int unsigned ring);
    case (ring)
      DUMP_RING: return 6;
      MEAS_RING: return 5;
      ACQ_RING:  return 6;
      default:   return 4;
    endcase
  endfunction

  // Sign-extend a correlator sum to a word
  function automatic logic [31:0] extend_sum(logic signed [ACC_W-1:0] sum);
    return {{(32 - ACC_W) {sum[ACC_W-1]}}, sum};
  endfunction

  // Lay out each record type
  function automatic record_beats_t pack_dump(dump_t dump, logic [SEQ_W-1:0] seq);
    record_words_t words = '0;
    words[0] = {1'b0, dump.channel, REC_DUMP, seq};
    words[1] = {
      8'h00,
      dump.periods,
      dump.tag,
      1'b0,
      dump.flags.lost_before,
      dump.flags.long_dump,
      dump.flags.short_dump,
      dump.gen
    };
    words[2] = {16'h0000, dump.seq};
    words[4] = dump.boundary_count[31:0];
    words[5] = dump.boundary_count[63:32];
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      words[6+2*tap] = extend_sum(dump.sums[tap].i);
      words[7+2*tap] = extend_sum(dump.sums[tap].q);
    end
    return record_beats_t'(words);
  endfunction

  function automatic record_beats_t pack_meas(meas_t meas, logic [SEQ_W-1:0] seq);
    record_words_t words = '0;
    words[0] = {1'b0, meas.channel, REC_MEAS, seq};
    words[1] = {meas.epoch_number, 12'h000, meas.gen};
    words[2] = {meas.period_count, meas.chip};
    words[3] = meas.code_fraction;
    words[4] = meas.carrier_phase;
    words[5] = meas.carrier_cycles;
    words[6] = meas.carrier_rate;
    words[7] = meas.code_rate;
    return record_beats_t'(words);
  endfunction

  function automatic record_beats_t pack_acq(acq_result_t acq, logic [SEQ_W-1:0] seq);
    record_words_t words = '0;
    words[0] = {acq.job_id, REC_ACQ, seq};
    words[1] = {4'h0, acq.noncoh, acq.coh, acq.bin_count, acq.status};
    words[2] = acq.snapshot_count[31:0];
    words[3] = acq.snapshot_count[63:32];
    words[4] = acq.noise_floor;
    for (int peak = 0; peak < 3; peak++) begin
      words[5+2*peak] = acq.peaks[peak].value;
      words[6+2*peak] = {9'h000, acq.peaks[peak].bin, 3'b000, acq.peaks[peak].code_point};
    end
    words[11] = acq.first_bin_hz;
    words[12] = acq.invalid_samples;
    words[13] = {16'h0000, acq.saturated_frames};
    return record_beats_t'(words);
  endfunction

  function automatic record_beats_t pack_event(event_t event_in, logic [SEQ_W-1:0] seq);
    record_words_t words = '0;
    words[0] = {1'b0, event_in.channel, event_in.event_type, seq};
    words[1] = event_in.word1;
    words[2] = event_in.words23[31:0];
    words[3] = event_in.words23[63:32];
    return record_beats_t'(words);
  endfunction

  logic [1:0] awake_q;

  logic [NUM_RINGS-1:0] ring_in_valid;
  logic [NUM_RINGS-1:0] ring_in_ready;
  logic [NUM_RINGS-1:0][RING_IN_W-1:0] ring_in_data;
  logic [NUM_RINGS-1:0][RING_IN_W-1:0] ring_head;
  logic [NUM_RINGS-1:0][SEQ_W-1:0] ring_seq;
  logic [NUM_RINGS-1:0][SEQ_W-1:0] entry_seq;
  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] record_address;
  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] copy_address;
  logic [NUM_RINGS-1:0][31:0] copy_index;
  logic [NUM_RINGS-1:0] record_request;
  logic [NUM_RINGS-1:0] copy_request;
  logic [NUM_RINGS-1:0] record_grant;
  logic [NUM_RINGS-1:0] copy_grant;
  logic [NUM_RINGS-1:0] session;
  logic [NUM_RINGS-1:0] publish;
  logic [NUM_RINGS-1:0] copy_done;
  logic [NUM_RINGS-1:0] ring_drop;
  logic [NUM_RINGS-1:0] error_event;
  logic [NUM_RINGS-1:0] error_decerr;
  logic [NUM_RINGS-1:0][31:0] error_index;
  logic [NUM_RINGS-1:0] full_event;
  logic [NUM_RINGS-1:0] disabled_event;
  logic [NUM_RINGS-1:0][RING_DROP_W-1:0] disabled_dropped;
  record_beats_t [NUM_RINGS-1:0] record_beats;

  logic [NUM_REQUESTS-1:0] request;
  logic [NUM_REQUESTS-1:0] grant;
  logic write_valid;
  logic write_ready;
  logic write_accept;
  logic [AXI_ADDR_W-1:0] write_address;
  logic [BEAT_W-1:0] write_last_beat;
  logic [STROBE_W-1:0] write_strobe;
  record_beats_t write_data;
  response_tag_t write_tag;
  logic response_valid;
  response_tag_t response_tag;
  logic [1:0] response_resp;

  logic event_valid;
  logic event_ready;
  event_t event_merged;
  logic [NUM_MERGED-1:0] merge_valid;
  event_t [NUM_MERGED-1:0] merge_event;
  logic [NUM_MERGED-1:0] merge_ready;

  logic [NUM_INTERNAL-1:0] raise;
  event_t [NUM_INTERNAL-1:0] raise_event;
  logic [NUM_INTERNAL-1:0] internal_lost;
  logic internal_valid;
  event_t internal_event;

  logic unused_event_ring_error;
  logic loss_valid_q;
  loss_t loss_q;

  // Issue nothing in the two cycles after reset
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      awake_q <= '0;
    end else begin
      awake_q <= {awake_q[0], 1'b1};
    end
  end

  // Connect the ring inputs
  assign ring_in_valid = {event_valid, acq_valid_i, meas_valid_i, dump_valid_i};
  assign ring_in_data[DUMP_RING] = dump_i;
  assign ring_in_data[MEAS_RING] = RING_IN_W'(meas_i);
  assign ring_in_data[ACQ_RING] = RING_IN_W'(acq_i);
  assign ring_in_data[EVENT_RING] = RING_IN_W'(event_merged);
  assign dump_ready_o = ring_in_ready[DUMP_RING];
  assign meas_ready_o = ring_in_ready[MEAS_RING];
  assign acq_ready_o = ring_in_ready[ACQ_RING];
  assign event_ready = ring_in_ready[EVENT_RING];

  // Build the four rings
  for (genvar r = 0; r < NUM_RINGS; r++) begin : gen_ring
    localparam int unsigned WIDTH = ring_width(r);
    logic [WIDTH-1:0] head;
    logic [RING_IN_W-1:0] head_wide;
    logic ring_error;

    az_dma_ring #(
        .WIDTH            (WIDTH),
        .DEPTH            (ring_depth(r)),
        .RECORD_BYTES_LOG2(record_bytes_log2(r)),
        .DROP_WHEN_FULL   (r == DUMP_RING)
    ) u_ring (
        .clk_i             (core_clk_i),
        .rst_ni            (core_rst_ni),
        .cfg_i             (ring_cfg_i[r]),
        .in_valid_i        (ring_in_valid[r]),
        .in_ready_o        (ring_in_ready[r]),
        .in_data_i         (ring_in_data[r][WIDTH-1:0]),
        .drop_o            (ring_drop[r]),
        .record_request_o  (record_request[r]),
        .record_grant_i    (record_grant[r]),
        .record_data_o     (head),
        .record_seq_o      (ring_seq[r]),
        .entry_seq_o       (entry_seq[r]),
        .record_address_o  (record_address[r]),
        .session_o         (session[r]),
        .copy_request_o    (copy_request[r]),
        .copy_grant_i      (copy_grant[r]),
        .copy_address_o    (copy_address[r]),
        .copy_index_o      (copy_index[r]),
        .publish_i         (publish[r]),
        .copy_done_i       (copy_done[r]),
        .publish_session_i (response_tag.session),
        .publish_resp_i    (response_resp),
        .status_o          (ring_status_o[r]),
        .irq_o             (ring_irq_o[r]),
        .error_o           (ring_error),
        .error_event_o     (error_event[r]),
        .error_decerr_o    (error_decerr[r]),
        .error_index_o     (error_index[r]),
        .full_event_o      (full_event[r]),
        .disabled_event_o  (disabled_event[r]),
        .disabled_dropped_o(disabled_dropped[r])
    );

    always_comb begin
      head_wide = '0;
      head_wide[WIDTH-1:0] = head;
    end

    assign ring_head[r] = head_wide;
    assign ring_error_o[r] = ring_error;
    assign publish[r] = response_valid && !response_tag.copy && response_tag.ring == r;
    assign copy_done[r] = response_valid && response_tag.copy && response_tag.ring == r;
  end

  // Tell the acquisition engine the sequence its record gets on entry
  assign acq_seq_o = entry_seq[ACQ_RING];

  // The other rings' producers need no sequence
  logic unused_entry_seq;
  assign unused_entry_seq = ^{entry_seq[DUMP_RING], entry_seq[MEAS_RING], entry_seq[EVENT_RING]};

  // Lay out the head record of every ring
  assign record_beats[DUMP_RING] = pack_dump(dump_t'(ring_head[DUMP_RING]), ring_seq[DUMP_RING]);
  assign record_beats[MEAS_RING] = pack_meas(
      meas_t'(ring_head[MEAS_RING][$bits(meas_t)-1:0]), ring_seq[MEAS_RING]
  );
  assign record_beats[ACQ_RING] = pack_acq(
      acq_result_t'(ring_head[ACQ_RING][$bits(acq_result_t)-1:0]), ring_seq[ACQ_RING]
  );
  assign record_beats[EVENT_RING] = pack_event(
      event_t'(ring_head[EVENT_RING][$bits(event_t)-1:0]), ring_seq[EVENT_RING]
  );

  // Arbitrate records and index copies
  for (genvar r = 0; r < NUM_RINGS; r++) begin : gen_request
    assign request[2*r] = record_request[r];
    assign request[2*r+1] = copy_request[r];
    assign record_grant[r] = grant[2*r] && write_accept;
    assign copy_grant[r] = grant[2*r+1] && write_accept;
  end

  az_dma_arbiter #(
      .WIDTH(NUM_REQUESTS)
  ) u_arbiter (
      .clk_i    (core_clk_i),
      .rst_ni   (core_rst_ni),
      .request_i(request),
      .advance_i(write_accept),
      .grant_o  (grant)
  );

  assign write_valid  = awake_q[1] && request != '0;
  assign write_accept = write_valid && write_ready;

  // Select the granted burst
  always_comb begin
    write_address = '0;
    write_last_beat = '0;
    write_strobe = '0;
    write_data = '0;
    write_tag = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (grant[2*r]) begin
        write_address = record_address[r];
        write_last_beat = BEAT_W'((1 << (record_bytes_log2(r) - 3)) - 1);
        write_strobe = '1;
        write_data = record_beats[r];
        write_tag = '{copy: 1'b0, ring: 2'(r), session: session[r]};
      end
      if (grant[2*r+1]) begin
        write_address = copy_address[r];
        write_strobe = 8'h0F;
        write_data[0] = {32'h0000_0000, copy_index[r]};
        write_tag = '{copy: 1'b1, ring: 2'(r), session: session[r]};
      end
    end
  end

  az_dma_axi_write #(
      .RESPONSE_TAG_W($bits(response_tag_t)),
      .MAX_BEATS     (MAX_BEATS),
      .OUTSTANDING   (AXI_MAX_WRITES)
  ) u_write (
      .clk_i          (core_clk_i),
      .rst_ni         (core_rst_ni),
      .req_valid_i    (write_valid),
      .req_ready_o    (write_ready),
      .req_address_i  (write_address),
      .req_last_beat_i(write_last_beat),
      .req_strobe_i   (write_strobe),
      .req_data_i     (write_data),
      .req_tag_i      (write_tag),
      .rsp_valid_o    (response_valid),
      .rsp_tag_o      (response_tag),
      .rsp_resp_o     (response_resp),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awqos_o  (m_axi_awqos_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o)
  );

  // Report dump copies dropped at a full ring
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      loss_valid_q <= 1'b0;
      loss_q <= '0;
    end else begin
      loss_valid_q <= ring_drop[DUMP_RING];
      if (ring_drop[DUMP_RING]) begin
        loss_q <= '{
            count: LOSS_COUNT_W'(1),
            kind: LOSS_RING_COPY,
            channel: dump_i.channel,
            gen: dump_i.gen
        };
      end
    end
  end

  assign loss_valid_o = loss_valid_q;
  assign loss_o = loss_q;

  // Raise the block's own events
  for (genvar r = 0; r < NUM_RINGS; r++) begin : gen_full_event
    assign raise[r] = full_event[r];
    assign raise_event[r] = '{
            event_type: EV_RING_FULL,
            channel: '0,
            word1: 32'(r),
            words23: sample_count_i
        };
  end

  // Raise a ring error event for failed records only, never for failed index copies
  for (genvar r = 0; r < NUM_RINGS - 1; r++) begin : gen_error_event
    assign raise[NUM_RINGS+r] = error_event[r];
    assign raise_event[NUM_RINGS+r] = '{
            event_type: EV_RING_ERROR,
            channel: '0,
            word1: {29'h0, error_decerr[r], 2'(r)},
            words23: {32'h0000_0000, error_index[r]}
        };
  end

  // The events ring raises no event of its own failures or its own disable
  assign unused_event_ring_error = ^{
    error_event[EVENT_RING],
    error_decerr[EVENT_RING],
    error_index[EVENT_RING],
    disabled_event[EVENT_RING],
    disabled_dropped[EVENT_RING]
  };

  // Report each disable with the records it dropped from the queue
  for (genvar r = 0; r < NUM_RINGS - 1; r++) begin : gen_disabled_event
    assign raise[DISABLED_SLOT+r] = disabled_event[r];
    assign raise_event[DISABLED_SLOT+r] = '{
            event_type: EV_RING_DISABLED,
            channel: '0,
            word1: {16'(disabled_dropped[r]), 14'h0000, 2'(r)},
            words23: sample_count_i
        };
  end

  // Raise the copy-lost event only on the loss that sets the error bit, which the registers set
  // from loss_valid_o in this cycle
  assign raise[COPY_LOST_SLOT] = loss_valid_q && !copy_lost_status_i;
  assign raise_event[COPY_LOST_SLOT] = '{
          event_type: EV_DUMP_COPY_LOST,
          channel: loss_q.channel,
          word1: 32'(loss_q.gen),
          words23: sample_count_i
      };

  // Hold each own event until the merge takes it
  az_dma_event_slots #(
      .NUM_SLOTS(NUM_INTERNAL)
  ) u_event_slots (
      .clk_i        (core_clk_i),
      .rst_ni       (core_rst_ni),
      .raise_i      (raise),
      .raise_event_i(raise_event),
      .out_valid_o  (internal_valid),
      .out_ready_i  (merge_ready[OWN_SOURCE]),
      .out_o        (internal_event),
      .lost_o       (internal_lost)
  );

  // Merge every event source and the block's own events into the events ring
  assign merge_valid = {internal_valid, ev_valid_i};
  assign merge_event = {internal_event, ev_i};
  assign ev_ready_o  = merge_ready[NUM_EVENT_SOURCES-1:0];

  az_dma_event_merge #(
      .NUM_SOURCES   (NUM_MERGED),
      .CAN_WAIT      (MERGE_CAN_WAIT),
      .NUM_EXTRA_LOST(NUM_INTERNAL)
  ) u_event_merge (
      .clk_i       (core_clk_i),
      .rst_ni      (core_rst_ni),
      .ev_valid_i  (merge_valid),
      .ev_i        (merge_event),
      .ev_ready_o  (merge_ready),
      .extra_lost_i(internal_lost),
      .out_valid_o (event_valid),
      .out_ready_i (event_ready),
      .out_o       (event_merged),
      .lost_o      (events_lost_o)
  );

  // Read code and secondary loads
  az_dma_axi_read u_read (
      .clk_i          (core_clk_i),
      .rst_ni         (core_rst_ni),
      .rd_cmd_valid_i (rd_cmd_valid_i),
      .rd_cmd_addr_i  (rd_cmd_addr_i),
      .rd_cmd_words_i (rd_cmd_words_i),
      .rd_cmd_ready_o (rd_cmd_ready_o),
      .rd_data_valid_o(rd_data_valid_o),
      .rd_data_ready_i(rd_data_ready_i),
      .rd_data_o      (rd_data_o),
      .rd_data_last_o (rd_data_last_o),
      .rd_data_error_o(rd_data_error_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o (m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arqos_o  (m_axi_arqos_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  `AZ_ASSERT(nothing_issued_after_reset, core_clk_i, core_rst_ni,
             !awake_q[1] |-> !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_arvalid_o)

  `AZ_ASSERT(dump_held, core_clk_i, core_rst_ni,
             dump_valid_i && !dump_ready_o |=> dump_valid_i && $stable(dump_i))

  `AZ_ASSERT(meas_held, core_clk_i, core_rst_ni,
             meas_valid_i && !meas_ready_o |=> meas_valid_i && $stable(meas_i))

  `AZ_ASSERT(acq_held, core_clk_i, core_rst_ni,
             acq_valid_i && !acq_ready_o |=> acq_valid_i && $stable(acq_i))

  `AZ_COVER(events_ring_error, core_clk_i, core_rst_ni, ring_error_o[EVENT_RING])

  `AZ_COVER(internal_event_lost, core_clk_i, core_rst_ni, internal_lost != '0)

endmodule
