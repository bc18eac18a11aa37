// Correlator internal types

package az_corr_pkg;

  import az_pkg::*;

  localparam int unsigned WINDOW_POS_W = 6;
  localparam int unsigned PERIOD_COUNT_W = 15;
  localparam int unsigned SAMPLES_W = 20;
  localparam int unsigned TAP_POS_W = WINDOW_POS_W + 4;
  localparam int unsigned PRODUCT_W = 9;
  localparam int unsigned TABLE_W = 5;

  // Per-context arrays hold an entry for every value of the context index, so that no read can pass
  // the end of an array. The entries past the last context stay zero.
  function automatic int unsigned context_entries(int unsigned contexts);
    return (contexts > 1) ? 2 ** $clog2(contexts) : 2;
  endfunction

  // Context state kept in the state RAM
  typedef struct packed {
    logic [PHASE_W-1:0]        carrier_phase;
    logic [PHASE_W-1:0]        carrier_rate;
    logic [PHASE_W-1:0]        code_fraction;
    logic [PHASE_W-1:0]        code_rate;
    logic [PHASE_W-1:0]        carrier_cycles;
    logic [CHIP_W-1:0]         chip;
    logic [WINDOW_POS_W-1:0]   window_pos;
    logic [PERIOD_COUNT_W-1:0] period_count;
    logic [DUMP_PERIODS_W-1:0] periods;
    logic [SAMPLES_W-1:0]      samples;
    logic                      wrapped;
    logic                      first_dump;
    logic [SPACING_W-1:0]      spacing;
    logic [DUMP_PERIODS_W-1:0] dump_periods;
    logic [SEQ_W-1:0]          seq;
  } state_t;

  // Start sample and command number of an armed context
  typedef struct packed {
    logic [COUNT_W-1:0]      count;
    logic [CMD_NUMBER_W-1:0] number;
  } start_t;

  typedef corr_sum_t [NUM_TAPS-1:0] sums_t;

  // Dump fields decided at the boundary
  typedef struct packed {
    logic [SEQ_W-1:0]          seq;
    logic [TAG_W-1:0]          tag;
    logic [DUMP_PERIODS_W-1:0] periods;
    logic                      short_dump;
    logic                      long_dump;
    logic [COUNT_W-1:0]        boundary_count;
  } dump_head_t;

  // Fields of a channel update that the context applies itself
  typedef struct packed {
    logic                      carrier_rate_set;
    logic                      code_rate_set;
    logic                      spacing_set;
    logic                      dump_periods_set;
    logic [TAG_W-1:0]          tag;
    logic [PHASE_W-1:0]        carrier_rate;
    logic [PHASE_W-1:0]        code_rate;
    logic [SPACING_W-1:0]      spacing;
    logic [DUMP_PERIODS_W-1:0] dump_periods;
  } update_t;

endpackage
