// Bit synchronizer definitions

package az_bsync_pkg;

  import az_pkg::*;

  // Sizes
  localparam int unsigned BSYNC_SLOTS = 32;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned ALIGNMENTS = 20;
  localparam int unsigned ALIGN_W = 5;
  localparam int unsigned BUFFER_SUMS = 32;
  localparam int unsigned BUFFER_W = 5;
  localparam int unsigned HEAD_W = 6;
  localparam int unsigned INPUT_DEPTH = 32;
  localparam int unsigned REPORTED_BITS = 64;
  localparam int unsigned BIT_COUNT_W = 7;

  // Lowest slot whose bit is set, slot 0 when none is
  function automatic logic [SLOT_W-1:0] lowest_slot(logic [BSYNC_SLOTS-1:0] mask);
    lowest_slot = '0;
    for (int s = BSYNC_SLOTS - 1; s >= 0; s--) begin
      if (mask[s]) begin
        lowest_slot = SLOT_W'(s);
      end
    end
  endfunction

  // Arithmetic widths
  localparam int unsigned PROMPT_W = ACC_W;
  localparam int unsigned X_W = ACC_W + 2;
  localparam int unsigned TOTAL_W = 34;
  localparam int unsigned NUMERATOR_W = 7;
  localparam int unsigned DIVIDEND_W = 45;
  localparam int unsigned QUOTIENT_W = 17;
  localparam int unsigned Y_W = 16;
  localparam int unsigned BRANCH_W = 19;
  localparam int unsigned METRIC_W = 36;
  localparam int unsigned COUNT16_W = 16;
  localparam int unsigned MARGIN_W = 16;

  localparam logic signed [Y_W-1:0] Y_LIMIT = 16'sd32767;
  localparam logic signed [METRIC_W:0] METRIC_NONE = {1'b0, {METRIC_W{1'b1}}};

  // Secondary search sizes
  localparam int unsigned SEC_WORDS = SEC_CHIPS / 64;
  localparam int unsigned SEC_WORD_W = $clog2(SEC_WORDS);
  localparam int unsigned LANES = 64;
  localparam int unsigned CORR_W = 13;
  localparam int unsigned EXTENDED_WORDS = 66;
  localparam int unsigned PERIODS_W = 12;

  // Dump as the engine keeps it
  typedef struct packed {
    logic [CHANNEL_W-1:0]       channel;
    logic [GEN_W-1:0]           gen;
    logic [SEQ_W-1:0]           seq;
    logic [COUNT_W-1:0]         boundary;
    logic signed [PROMPT_W-1:0] prompt;
  } bsync_dump_t;

  // Where a follower stands in its channel's dumps
  typedef enum logic [1:0] {
    FOLLOW_WAIT  = 2'd0,
    FOLLOW_FIRST = 2'd1,
    FOLLOW_SUM   = 2'd2
  } follow_e;

  // Event status
  typedef enum logic [1:0] {
    STATUS_NONE      = 2'd0,
    STATUS_DECIDED   = 2'd1,
    STATUS_UNDECIDED = 2'd2,
    STATUS_ABORTED   = 2'd3
  } status_e;

  // One alignment of a slot in the trellis RAM
  typedef struct packed {
    logic [BIT_COUNT_W-1:0]     count;
    logic [REPORTED_BITS-1:0]   bits_minus;
    logic [REPORTED_BITS-1:0]   bits_plus;
    logic signed [METRIC_W-1:0] metric_minus;
    logic signed [METRIC_W-1:0] metric_plus;
  } alignment_t;

  // Slot settings the trellis reads
  typedef struct packed {
    logic                   tint3;
    logic [ALIGN_W-1:0]     ppb;
    logic [MARGIN_W-1:0]    margin;
    logic [COUNT16_W-1:0]   min_sums;
    logic [COUNT16_W-1:0]   max_sums;
    logic [COUNT16_W-1:0]   taken;
    logic [ALIGN_W-1:0]     phase;
    logic [NUMERATOR_W-1:0] numerator;
    logic [TOTAL_W-1:0]     total;
  } slot_view_t;

  // Outcome of one trellis step
  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic                     decided;
    logic                     undecided;
    logic [ALIGN_W-1:0]       edge_index;
    logic [REPORTED_BITS-1:0] signs;
  } step_result_t;

  // Search command
  typedef struct packed {
    logic [CHANNEL_W-1:0]   channel;
    logic [GEN_W-1:0]       gen;
    logic [COUNT_W-1:0]     after;
    logic                   apply;
    logic [PERIODS_W-1:0]   periods;
    logic [1:0]             sec_slot;
    logic [SEC_INDEX_W-1:0] length_m1;
  } search_cmd_t;

endpackage
