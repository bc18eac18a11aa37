// Dispatcher channel records

`include "az_assert.svh"

module az_dispatch_records
  import az_pkg::*;
#(
    localparam int unsigned SLOT_END_W = CODE_SLOT_W + 1
) (
    input logic core_clk_i,
    input logic core_rst_ni,

    input chan_status_t [NUM_CHANNELS-1:0] chan_status_i,
    input logic                            acq_busy_i,

    input  logic [ CHANNEL_W-1:0] channel_i,
    input  logic                  lookup_i,
    input  logic                  scan_i,
    input  logic [           1:0] sec_slot_i,
    input  logic [SLOT_END_W-1:0] write_first_i,
    input  logic [SLOT_END_W-1:0] write_end_i,
    output logic [     GEN_W-1:0] gen_o,
    output logic [     TAG_W-1:0] tag_o,
    output logic                  active_o,
    output logic                  staged_o,
    output logic                  sec_enable_o,
    output logic [           1:0] sec_slot_o,
    output logic                  sec_in_use_o,
    output logic                  code_in_use_o,
    output logic                  status_active_o,
    output logic [     GEN_W-1:0] status_gen_o,

    input logic                  stage_i,
    input code_cfg_t             stage_cfg_i,
    input logic                  start_i,
    input logic      [GEN_W-1:0] start_gen_i,
    input code_cfg_t             start_cfg_i,
    input logic                  update_i,
    input logic      [TAG_W-1:0] update_tag_i,
    input logic                  search_apply_i
);

  localparam int unsigned CODE_CHANNELS = NUM_CHANNELS + 1;
  localparam int unsigned CHANNEL_ENTRIES = 2 ** CHANNEL_W;
  localparam int unsigned SLOT_CHIPS_LOG2 = 12;
  localparam int unsigned SLOT_ROUND = (1 << SLOT_CHIPS_LOG2) - 1;

  typedef struct packed {
    logic                   uses_ram;
    logic [CODE_SLOT_W-1:0] first;
    logic [SLOT_END_W-1:0]  last_end;
  } slot_range_t;

  // Find the code RAM slots of a Weil or memory code
  function automatic slot_range_t code_slots(code_type_e code_type, logic [PRIME_W-1:0] prime,
                                             logic [CHIP_W-1:0] length,
                                             logic [CODE_SLOT_W-1:0] first);
    slot_range_t range;
    logic [CHIP_W:0] bits;
    bits = (code_type == CODE_WEIL) ? (CHIP_W + 1)'(prime) : (CHIP_W + 1)'(length);
    range.uses_ram = code_type != CODE_LFSR;
    range.first = first;
    range.last_end = SLOT_END_W'(first)
        + SLOT_END_W'((bits + (CHIP_W + 1)'(SLOT_ROUND)) >> SLOT_CHIPS_LOG2);
    return range;
  endfunction

  // Per-channel records
  logic [GEN_W-1:0] gen_q[NUM_CHANNELS];
  logic [TAG_W-1:0] tag_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] sec_enable_q;
  logic [1:0] sec_slot_q[NUM_CHANNELS];
  slot_range_t range_q[NUM_CHANNELS];
  logic [CODE_CHANNELS-1:0] staged_q;
  slot_range_t acq_range_q;
  slot_range_t stage_range;
  slot_range_t start_range;

  assign stage_range = code_slots(
      stage_cfg_i.code_type,
      stage_cfg_i.a_taps[PRIME_W-1:0],
      stage_cfg_i.length,
      stage_cfg_i.a_short[CODE_SLOT_W-1:0]
  );
  assign start_range = code_slots(
      start_cfg_i.code_type,
      start_cfg_i.a_taps[PRIME_W-1:0],
      start_cfg_i.length,
      start_cfg_i.a_short[CODE_SLOT_W-1:0]
  );

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        gen_q[c] <= '0;
        tag_q[c] <= '0;
        sec_slot_q[c] <= '0;
        range_q[c] <= '0;
      end
      sec_enable_q <= '0;
      staged_q <= '0;
      acq_range_q <= '0;
    end else begin
      for (int unsigned c = 0; c < CODE_CHANNELS; c++) begin
        if (stage_i && 32'(channel_i) == c) begin
          staged_q[c] <= 1'b1;
        end
      end
      if (stage_i && 32'(channel_i) == ACQ_CHANNEL) begin
        acq_range_q <= stage_range;
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (start_i && 32'(channel_i) == c) begin
          gen_q[c] <= start_gen_i;
          tag_q[c] <= '0;
          sec_enable_q[c] <= start_cfg_i.sec_enable;
          sec_slot_q[c] <= start_cfg_i.sec_slot;
          range_q[c] <= start_range;
        end
        if (update_i && 32'(channel_i) == c) begin
          tag_q[c] <= update_tag_i;
        end

        // Count a channel as applying its secondary code once a search will write its phase
        if (search_apply_i && 32'(channel_i) == c) begin
          sec_enable_q[c] <= 1'b1;
        end
      end
    end
  end

  // Pad the records with zeros, so that no channel number can read past the last one
  logic [GEN_W-1:0] gen_padded[CHANNEL_ENTRIES];
  logic [TAG_W-1:0] tag_padded[CHANNEL_ENTRIES];
  logic [1:0] sec_slot_padded[CHANNEL_ENTRIES];
  logic [GEN_W-1:0] status_gen_padded[CHANNEL_ENTRIES];
  logic [CHANNEL_ENTRIES-1:0] active_padded;
  logic [CHANNEL_ENTRIES-1:0] staged_padded;
  logic [CHANNEL_ENTRIES-1:0] sec_enable_padded;

  always_comb begin
    active_padded = '0;
    staged_padded = '0;
    sec_enable_padded = '0;
    staged_padded[CODE_CHANNELS-1:0] = staged_q;
    sec_enable_padded[NUM_CHANNELS-1:0] = sec_enable_q;
    for (int unsigned c = 0; c < CHANNEL_ENTRIES; c++) begin
      gen_padded[c] = '0;
      tag_padded[c] = '0;
      sec_slot_padded[c] = '0;
      status_gen_padded[c] = '0;
      if (c < NUM_CHANNELS) begin
        gen_padded[c] = gen_q[c];
        tag_padded[c] = tag_q[c];
        sec_slot_padded[c] = sec_slot_q[c];
        status_gen_padded[c] = chan_status_i[c].gen;
        active_padded[c] = chan_status_i[c].active;
      end
    end
  end

  // Look up the channel of the command
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      gen_o <= '0;
      tag_o <= '0;
      active_o <= 1'b0;
      staged_o <= 1'b0;
      sec_enable_o <= 1'b0;
      sec_slot_o <= '0;
    end else if (lookup_i) begin
      gen_o <= gen_padded[channel_i];
      tag_o <= tag_padded[channel_i];
      active_o <= active_padded[channel_i];
      staged_o <= staged_padded[channel_i];
      sec_enable_o <= sec_enable_padded[channel_i];
      sec_slot_o <= sec_slot_padded[channel_i];
    end
  end

  // Follow the correlator's status of the command's channel, so that the dispatcher can wait until
  // a start or stop has reached the context
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      status_active_o <= 1'b0;
      status_gen_o <= '0;
    end else begin
      status_active_o <= active_padded[channel_i];
      status_gen_o <= status_gen_padded[channel_i];
    end
  end

  // Scan every running channel and the queued acquisition code for the slots a load writes
  function automatic logic overlaps(slot_range_t range, logic [SLOT_END_W-1:0] first,
                                    logic [SLOT_END_W-1:0] last_end);
    return range.uses_ram && first < range.last_end && SLOT_END_W'(range.first) < last_end;
  endfunction

  logic [NUM_CHANNELS-1:0] running;
  logic sec_in_use;
  logic code_in_use;

  always_comb begin
    sec_in_use  = 1'b0;
    code_in_use = acq_busy_i && overlaps(acq_range_q, write_first_i, write_end_i);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      running[c] = chan_status_i[c].active && chan_status_i[c].gen == gen_q[c];
      if (running[c] && sec_enable_q[c] && sec_slot_q[c] == sec_slot_i) begin
        sec_in_use = 1'b1;
      end
      if (running[c] && overlaps(range_q[c], write_first_i, write_end_i)) begin
        code_in_use = 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      sec_in_use_o  <= 1'b0;
      code_in_use_o <= 1'b0;
    end else if (scan_i) begin
      sec_in_use_o  <= sec_in_use;
      code_in_use_o <= code_in_use;
    end
  end

  // Only the code type, prime, length and first slot locate a code
  logic unused_cfg;
  assign unused_cfg = ^{stage_cfg_i, start_cfg_i};

  `AZ_ASSERT(one_record_change, core_clk_i, core_rst_ni, $onehot0({stage_i, start_i, update_i,
                                                                   search_apply_i}))

  `AZ_ASSERT(start_in_range, core_clk_i, core_rst_ni,
             start_i || update_i || search_apply_i |-> 32'(channel_i) < NUM_CHANNELS)

  `AZ_COVER(code_slot_in_use, core_clk_i, core_rst_ni, scan_i && code_in_use)

  `AZ_COVER(acq_code_in_use, core_clk_i, core_rst_ni, scan_i && acq_busy_i && overlaps(
            acq_range_q, write_first_i, write_end_i))

endmodule
