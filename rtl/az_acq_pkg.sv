// Acquisition search types

package az_acq_pkg;

  import az_pkg::*;

  // Search widths
  localparam int unsigned COH_W = ACQ_WORD_W + 4;
  localparam int unsigned SQUARE_W = 2 * ACQ_WORD_W;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned SEG_EXP_W = 8;
  localparam int unsigned SCALE_W = 10;
  // Suppression reach, every point within one chip at the lowest chip rate
  localparam int unsigned REACH_MAX = ACQ_POINTS / ACQ_MIN_CPM - 1;
  localparam int unsigned REACH_W = $clog2(REACH_MAX + 1);
  localparam int unsigned CACHE_ENTRIES = 2;
  localparam int unsigned CACHE_INDEX_W = 1;
  localparam int unsigned CHIP_FIFO_DEPTH = 16;
  localparam int unsigned SNAP_WORD_SAMPLES = 4;
  localparam int unsigned SNAP_WORDS = SNAPSHOT_SAMPLES / SNAP_WORD_SAMPLES;
  localparam int unsigned SNAP_WORD_ADDR_W = SNAPSHOT_ADDR_W - 2;
  localparam int unsigned SNAP_MS_W = $clog2(ACQ_MAX_MS + 1);

  // Wipe-off points reach 2032 before the shift, and the replica is a quarter of full scale
  localparam int unsigned WIPE_SHIFT = ACQ_WORD_W - 12;
  localparam int unsigned REPLICA_SHIFT = ACQ_WORD_W - 2;
  localparam logic signed [ACQ_WORD_W-1:0] REPLICA_ONE = ACQ_WORD_W'(1) <<< REPLICA_SHIFT;

  // Drop 9 bits from the product and saturate it to the word. The frame's sum of parts then stays
  // below 8.5 x 10^6 for any snapshot and code, so the inverse bounds hold with an exponent of 7.
  localparam int unsigned PRODUCT_SHIFT = 9;
  localparam int unsigned PRODUCT_PART_W = ACQ_WORD_W;

  // Bounds given to the transforms with each frame, exponent and part bound
  localparam int unsigned SPECTRUM_EXPONENT = 13;
  localparam int unsigned SEGMENT_EXPONENT = 14;
  localparam int unsigned FORWARD_BOUND = 17;
  localparam int unsigned INVERSE_EXPONENT = 7;
  localparam int unsigned INVERSE_BOUND = PRODUCT_PART_W - 1;

  // Exponent of a segment relative to the correlation, less 13 for the unnormalized inverse
  localparam int signed SEGMENT_EXP_OFFSET = int'(PRODUCT_SHIFT) - int'(WIPE_SHIFT) -
      int'(REPLICA_SHIFT) - int'(ACQ_POINT_W);

  // Record units are |corr|^2 / 2^24
  localparam int signed RECORD_SHIFT = 24;

  // Doppler to phase rate, round(2^52 / 8184000), and the shift that goes with it
  localparam logic [29:0] RATE_FACTOR = 30'd550293210;
  localparam int unsigned RATE_SHIFT = 20;

  // Record status
  localparam logic [7:0] STATUS_DONE = 8'd0;
  localparam logic [7:0] STATUS_REJECTED = 8'd1;
  localparam logic [7:0] STATUS_FE_RESET = 8'd2;
  localparam logic [7:0] STATUS_DISCONTINUITY = 8'd3;

  typedef enum logic [1:0] {
    FRAME_DRAIN    = 2'd0,
    FRAME_SPECTRUM = 2'd1,
    FRAME_SEGMENT  = 2'd2
  } frame_kind_e;

  // One frame as it travels through the transforms
  typedef struct packed {
    frame_kind_e          kind;
    logic [ACQ_BIN_W-1:0] bin;
    logic                 first_coh;
    logic                 last_coh;
    logic                 first_group;
    logic                 last_group;
    logic                 last_bin;
    logic                 last_frame;
  } frame_t;

  // Frame on the inverse side, with its exponent so far
  typedef struct packed {
    frame_t                      frame;
    logic signed [SEG_EXP_W-1:0] exponent;
  } inverse_frame_t;

  // Cell value leaving the accumulators
  typedef struct packed {
    logic [POWER_W-1:0]     value;
    logic [ACQ_BIN_W-1:0]   bin;
    logic [ACQ_POINT_W-1:0] point;
    logic                   last_bin;
  } cell_t;

  // Search settings of one job
  typedef struct packed {
    logic                     spectrum;
    logic [CACHE_INDEX_W-1:0] entry;
    logic [3:0]               coh_m1;
    logic [4:0]               noncoh;
    logic [ACQ_BIN_W-1:0]     bin_count;
    logic [ACQ_CPM_W-1:0]     chips_per_ms;
    logic [31:0]              first_bin_hz;
    logic [15:0]              bin_step_hz;
    code_cfg_t                code;
  } search_cfg_t;

endpackage
