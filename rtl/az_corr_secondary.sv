// Correlator slice secondary-code chips

`include "az_assert.svh"

module az_corr_secondary
  import az_pkg::*;
  import az_corr_pkg::*;
#(
    parameter int unsigned SLICE_INDEX = 0,
    parameter int unsigned CONTEXTS = 13,
    localparam int CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int unsigned CONTEXT_ENTRIES = context_entries(CONTEXTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   start_i,
    input logic [  CONTEXT_W-1:0] start_context_i,
    input logic                   start_enable_i,
    input logic [            1:0] start_slot_i,
    input logic [SEC_INDEX_W-1:0] start_length_m1_i,
    input logic [SEC_INDEX_W-1:0] start_index_i,
    input logic                   stop_i,
    input logic [  CONTEXT_W-1:0] stop_context_i,
    input logic                   fetch_i,
    input logic                   fetch_enable_i,
    input logic [  CONTEXT_W-1:0] fetch_context_i,
    input logic [SEC_INDEX_W-1:0] fetch_index_i,

    output logic                       busy_o,
    output logic [CONTEXT_ENTRIES-1:0] enable_o,
    output logic [CONTEXT_ENTRIES-1:0] outstanding_o,
    output logic [CONTEXT_ENTRIES-1:0] run_ready_o,
    output logic                       fetch_done_o,

    input  logic                 p2_write_i,
    input  logic [CONTEXT_W-1:0] p2_context_i,
    input  logic                 p2_boundary_i,
    input  logic                 p2_wrap_i,
    output logic                 p2_apply_o,
    output logic [          2:0] p2_chips_o,

    output logic                     sec_req_valid_o,
    output sec_req_t                 sec_req_o,
    input  logic                     sec_req_ready_i,
    input  logic                     sec_rsp_valid_i,
    input  logic     [CONTEXT_W-1:0] sec_rsp_context_i,
    input  sec_rsp_t                 sec_rsp_i
);

  localparam int unsigned CHANNEL_BASE = SLICE_INDEX * CONTEXTS;
  localparam int unsigned SET = 4;
  localparam int unsigned SET_COUNT_W = $clog2(SET) + 1;

  // Chips of periods q-1, q, q+1 and q+2, lowest first
  typedef logic [SET-1:0] chip_set_t;
  typedef logic [SET-1:0][SEC_INDEX_W-1:0] index_set_t;

  logic       [CONTEXT_ENTRIES-1:0] enable_q;
  logic       [                1:0] slot_q             [CONTEXT_ENTRIES];
  logic       [    SEC_INDEX_W-1:0] length_m1_q        [CONTEXT_ENTRIES];
  logic       [    SEC_INDEX_W-1:0] run_index_q        [CONTEXT_ENTRIES];
  chip_set_t                        run_chip_q         [CONTEXT_ENTRIES];
  chip_set_t                        run_valid_q        [CONTEXT_ENTRIES];
  logic       [CONTEXT_ENTRIES-1:0] pending_q;
  logic       [CONTEXT_ENTRIES-1:0] pending_enable_q;
  logic       [    SEC_INDEX_W-1:0] pending_index_q    [       CONTEXTS];
  chip_set_t                        pending_chip_q     [CONTEXT_ENTRIES];
  logic       [       CONTEXTS-1:0] need_q;
  logic       [CONTEXT_ENTRIES-1:0] outstanding_q;

  logic                             engine_busy_q;
  logic                             engine_to_run_q;
  logic                             engine_enable_q;
  logic                             engine_prepare_q;
  logic       [    SEC_INDEX_W-1:0] engine_length_m1_q;
  logic       [      CONTEXT_W-1:0] engine_context_q;
  logic       [       CONTEXTS-1:0] engine_select_q;
  logic       [                1:0] engine_slot_q;
  logic       [    SEC_INDEX_W-1:0] engine_base_q;
  index_set_t                       engine_index_q;
  chip_set_t                        engine_chip_q;
  chip_set_t                        engine_valid_q;
  logic       [    SET_COUNT_W-1:0] engine_issued_q;
  logic       [    SET_COUNT_W-1:0] engine_received_q;
  logic                             engine_done;
  logic                             engine_begin;
  logic                             engine_issue;

  logic                             req_valid_q;
  sec_req_t                         req_q;
  logic                             req_load;
  logic       [       CONTEXTS-1:0] prefetch_request;
  logic                             prefetch_any;
  logic       [      CONTEXT_W-1:0] prefetch_context;
  logic                             prefetch_issue;

  logic                             rsp_to_engine;
  logic                             p2_apply;
  logic                             p2_advance;

  function automatic logic [SEC_INDEX_W-1:0] index_next(logic [SEC_INDEX_W-1:0] index,
                                                        logic [SEC_INDEX_W-1:0] length_m1);
    return (index == length_m1) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [SEC_INDEX_W-1:0] index_previous(logic [SEC_INDEX_W-1:0] index,
                                                            logic [SEC_INDEX_W-1:0] length_m1);
    return (index == '0) ? length_m1 : index - 1'b1;
  endfunction

  function automatic index_set_t index_set(logic [SEC_INDEX_W-1:0] index,
                                           logic [SEC_INDEX_W-1:0] length_m1);
    index_set_t set;
    set[0] = index_previous(index, length_m1);
    set[1] = index;
    set[2] = index_next(index, length_m1);
    set[3] = index_next(set[2], length_m1);
    return set;
  endfunction

  // Start the engine for a channel start or a pending phase
  assign engine_begin  = (start_i && start_enable_i) || fetch_i;
  // Duplicate indices of a short code fill several chips with one answer, so count answers
  assign engine_done   = engine_busy_q && (engine_received_q == SET_COUNT_W'(SET));
  assign rsp_to_engine = engine_busy_q && (sec_rsp_context_i == engine_context_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_busy_q <= 1'b0;
      engine_to_run_q <= 1'b0;
      engine_enable_q <= 1'b0;
      engine_prepare_q <= 1'b0;
      engine_issued_q <= '0;
      engine_received_q <= '0;
      engine_valid_q <= '0;
    end else begin
      if (engine_begin) begin
        engine_busy_q <= 1'b1;
        engine_to_run_q <= start_i;
        engine_enable_q <= !start_i && fetch_enable_i;
        engine_prepare_q <= 1'b1;
        engine_issued_q <= '0;
        engine_received_q <= '0;
        engine_valid_q <= '0;
      end else begin
        engine_prepare_q <= 1'b0;
        if (engine_done) begin
          engine_busy_q <= 1'b0;
        end
        if (engine_issue) begin
          engine_issued_q <= engine_issued_q + 1'b1;
        end
        if (sec_rsp_valid_i && rsp_to_engine) begin
          engine_received_q <= engine_received_q + 1'b1;
          for (int unsigned i = 0; i < SET; i++) begin
            if (engine_index_q[i] == sec_rsp_i.index) begin
              engine_valid_q[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  logic [SEC_INDEX_W-1:0] prefetch_run_index;
  logic [SEC_INDEX_W-1:0] prefetch_length_m1;

  // Form the index set one cycle after the command, which arrives late in the cycle
  always_ff @(posedge clk_i) begin
    if (engine_begin) begin
      if (start_i) begin
        engine_context_q   <= start_context_i;
        engine_select_q    <= CONTEXTS'(1) << start_context_i;
        engine_slot_q      <= start_slot_i;
        engine_base_q      <= start_index_i;
        engine_length_m1_q <= start_length_m1_i;
      end else begin
        engine_context_q   <= fetch_context_i;
        engine_select_q    <= CONTEXTS'(1) << fetch_context_i;
        engine_slot_q      <= slot_q[fetch_context_i];
        engine_base_q      <= fetch_index_i;
        engine_length_m1_q <= length_m1_q[fetch_context_i];
      end
    end else if (engine_prepare_q) begin
      engine_index_q <= index_set(engine_base_q, engine_length_m1_q);
    end else if (sec_rsp_valid_i && rsp_to_engine) begin
      for (int unsigned i = 0; i < SET; i++) begin
        if (engine_index_q[i] == sec_rsp_i.index) begin
          engine_chip_q[i] <= sec_rsp_i.chip;
        end
      end
    end
  end

  // Pick the next prefetch of a running channel, masking the engine's context by a one-hot copy
  // to keep its decode off the path into the request
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      prefetch_request[c] = need_q[c] && !outstanding_q[c] && !(engine_busy_q && engine_select_q[c]);
    end
  end

  assign req_load = !req_valid_q || sec_req_ready_i;
  assign engine_issue = req_load && engine_busy_q && !engine_prepare_q &&
      (engine_issued_q < SET_COUNT_W'(SET));
  assign prefetch_issue = req_load && !engine_issue && prefetch_any;

  az_corr_rr #(
      .COUNT(CONTEXTS)
  ) u_prefetch_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(prefetch_request),
      .take_i   (prefetch_issue),
      .any_o    (prefetch_any),
      .index_o  (prefetch_context)
  );

  assign prefetch_run_index = run_index_q[prefetch_context];
  assign prefetch_length_m1 = length_m1_q[prefetch_context];

  // Hold the request until it is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= engine_issue || prefetch_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (engine_issue) begin
      req_q.channel <= CHANNEL_W'(CHANNEL_BASE) + CHANNEL_W'(engine_context_q);
      req_q.slot    <= engine_slot_q;
      req_q.index   <= engine_index_q[engine_issued_q[SET_COUNT_W-2:0]];
    end else if (prefetch_issue) begin
      req_q.channel <= CHANNEL_W'(CHANNEL_BASE) + CHANNEL_W'(prefetch_context);
      req_q.slot    <= slot_q[prefetch_context];
      req_q.index   <= index_set(prefetch_run_index, prefetch_length_m1)[3];
    end
  end

  assign sec_req_valid_o = req_valid_q;
  assign sec_req_o = req_q;

  // Apply or advance at a boundary
  assign p2_apply = p2_boundary_i && pending_q[p2_context_i];
  assign p2_advance = p2_wrap_i && !p2_apply;
  assign p2_apply_o = p2_apply;

  always_comb begin
    p2_chips_o = run_chip_q[p2_context_i][2:0];
    if (p2_apply) begin
      p2_chips_o = pending_chip_q[p2_context_i][2:0];
    end else if (p2_advance) begin
      p2_chips_o = run_chip_q[p2_context_i][3:1];
    end
  end

  // Update the per-context state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q         <= '0;
      pending_q        <= '0;
      pending_enable_q <= '0;
      need_q           <= '0;
      outstanding_q    <= '0;
      for (int unsigned c = 0; c < CONTEXT_ENTRIES; c++) begin
        run_valid_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        if (p2_write_i && p2_context_i == CONTEXT_W'(c)) begin
          if (p2_apply) begin
            pending_q[c]        <= 1'b0;
            pending_enable_q[c] <= 1'b0;
            run_valid_q[c]      <= '1;
            // Turn the code on for a phase from a search
            if (pending_enable_q[c]) begin
              enable_q[c] <= 1'b1;
            end
          end else if (p2_advance && enable_q[c]) begin
            run_valid_q[c] <= {1'b0, run_valid_q[c][3:1]};
            need_q[c] <= 1'b1;
          end
        end
        if (prefetch_issue && prefetch_context == CONTEXT_W'(c)) begin
          need_q[c] <= 1'b0;
          outstanding_q[c] <= 1'b1;
        end
        if (sec_rsp_valid_i && !rsp_to_engine && sec_rsp_context_i == CONTEXT_W'(c)) begin
          outstanding_q[c]  <= 1'b0;
          run_valid_q[c][3] <= 1'b1;
        end
        if (engine_done && engine_context_q == CONTEXT_W'(c)) begin
          if (engine_to_run_q) begin
            run_valid_q[c] <= '1;
          end else begin
            // A later index replaces a search's index, but the search still turns the code on
            pending_q[c] <= 1'b1;
            pending_enable_q[c] <= engine_enable_q || (pending_enable_q[c] &&
                !(p2_write_i && p2_apply && p2_context_i == CONTEXT_W'(c)));
          end
        end
        if (start_i && start_context_i == CONTEXT_W'(c)) begin
          enable_q[c]         <= start_enable_i;
          run_valid_q[c]      <= start_enable_i ? '0 : '1;
          pending_q[c]        <= 1'b0;
          pending_enable_q[c] <= 1'b0;
          need_q[c]           <= 1'b0;
        end
        if (stop_i && stop_context_i == CONTEXT_W'(c)) begin
          enable_q[c]         <= 1'b0;
          run_valid_q[c]      <= '0;
          pending_q[c]        <= 1'b0;
          pending_enable_q[c] <= 1'b0;
          need_q[c]           <= 1'b0;
        end
      end
    end
  end

  // Keep the chips and indices of each context
  for (genvar c = 0; c < CONTEXT_ENTRIES; c++) begin : gen_chips
    if (c < CONTEXTS) begin : gen_context
      always_ff @(posedge clk_i) begin
        if (p2_write_i && p2_context_i == CONTEXT_W'(c)) begin
          if (p2_apply) begin
            run_index_q[c] <= pending_index_q[c];
            run_chip_q[c]  <= pending_chip_q[c];
          end else if (p2_advance) begin
            run_index_q[c] <= index_next(run_index_q[c], length_m1_q[c]);
            run_chip_q[c]  <= {1'b0, run_chip_q[c][3:1]};
          end
        end
        if (sec_rsp_valid_i && !rsp_to_engine && sec_rsp_context_i == CONTEXT_W'(c)) begin
          run_chip_q[c][3] <= sec_rsp_i.chip;
        end
        if (engine_done && engine_context_q == CONTEXT_W'(c)) begin
          if (engine_to_run_q) begin
            run_chip_q[c] <= engine_chip_q;
          end else begin
            pending_index_q[c] <= engine_base_q;
            pending_chip_q[c]  <= engine_chip_q;
          end
        end
        if (start_i && start_context_i == CONTEXT_W'(c)) begin
          slot_q[c]      <= start_slot_i;
          length_m1_q[c] <= start_length_m1_i;
          run_index_q[c] <= start_index_i;
        end
      end
    end else begin : gen_unused
      // Tie the entries past the last context to zero
      assign slot_q[c] = '0;
      assign length_m1_q[c] = '0;
      assign run_index_q[c] = '0;
      assign run_chip_q[c] = '0;
      assign pending_chip_q[c] = '0;
    end
  end

  assign busy_o = engine_busy_q;
  assign enable_o = enable_q;
  assign outstanding_o = outstanding_q;
  assign fetch_done_o = engine_done && !engine_to_run_q;

  always_comb begin
    for (int unsigned c = 0; c < CONTEXT_ENTRIES; c++) begin
      run_ready_o[c] = &run_valid_q[c][2:0];
    end
  end

  `AZ_ASSERT(engine_chips_complete, clk_i, rst_ni, engine_done |-> &engine_valid_q)

  `AZ_ASSERT(engine_answers_issued, clk_i, rst_ni,
             sec_rsp_valid_i && rsp_to_engine |-> engine_received_q < engine_issued_q)

  `AZ_ASSERT(engine_accepts_when_idle, clk_i, rst_ni, engine_begin |-> !engine_busy_q)

  `AZ_ASSERT(engine_select_matches, clk_i, rst_ni,
             engine_busy_q |-> engine_select_q == CONTEXTS'(1) << engine_context_q)

  `AZ_ASSERT(start_waits_for_prefetch, clk_i, rst_ni,
             start_i && start_enable_i |-> !outstanding_q[start_context_i])

  `AZ_ASSERT(fetch_waits_for_prefetch, clk_i, rst_ni, fetch_i |-> !outstanding_q[fetch_context_i])

  `AZ_ASSERT(prefetch_in_time, clk_i, rst_ni,
             p2_write_i && p2_advance && enable_q[p2_context_i] |-> run_valid_q[p2_context_i][3])

  `AZ_ASSERT(response_expected, clk_i, rst_ni,
             sec_rsp_valid_i && !rsp_to_engine |-> outstanding_q[sec_rsp_context_i])

  `AZ_ASSERT(request_held, clk_i, rst_ni,
             sec_req_valid_o && !sec_req_ready_i |=> sec_req_valid_o && $stable(sec_req_o))

  `AZ_ASSERT(
      response_routed, clk_i, rst_ni,
      sec_rsp_valid_i |-> sec_rsp_i.channel == CHANNEL_W'(CHANNEL_BASE) + CHANNEL_W'(sec_rsp_context_i))

  `AZ_ASSERT(enable_only_pending, clk_i, rst_ni, (pending_enable_q & ~pending_q) == '0)

  `AZ_COVER(apply_phase, clk_i, rst_ni, p2_write_i && p2_apply)

  `AZ_COVER(apply_turns_on, clk_i, rst_ni,
            p2_write_i && p2_apply && pending_enable_q[p2_context_i] && !enable_q[p2_context_i])

endmodule
