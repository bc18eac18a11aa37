// Loop engine definitions

package az_loop_pkg;

  import az_pkg::*;

  // Engine timing
  localparam int unsigned SLOT = 4;
  localparam int unsigned QUEUE_DEPTH = 128;
  localparam int unsigned RATE_DEPTH = 16;
  localparam int unsigned CREDIT_W = $clog2(RATE_DEPTH + 1);
  localparam int unsigned CORDIC_LATENCY = 20;
  localparam int unsigned MONITOR_LATENCY = 14;
  localparam int unsigned SETTINGS_BANKS = 3;

  // Cycles after issue at which each step of a job happens
  //   The filter takes its settings word with the errors, 2 cycles after the angle, so the
  //   second settings read is issued a cycle before that. Its state leaves 12 cycles after the
  //   angle and its rates 8 cycles after the quotient.
  localparam int unsigned AT_SETTINGS = 1;
  localparam int unsigned AT_PROMPT = 1;
  localparam int unsigned AT_MONITOR = 2;
  localparam int unsigned AT_LOCK = AT_MONITOR + MONITOR_LATENCY;
  localparam int unsigned AT_CONTROL_WRITE = AT_LOCK + 2;
  localparam int unsigned AT_FILTER = AT_PROMPT + CORDIC_LATENCY;
  localparam int unsigned AT_FILTER_READ = AT_FILTER - 3;
  localparam int unsigned AT_SEED = AT_FILTER_READ + 1;
  localparam int unsigned AT_SEED_WRITE = AT_FILTER_READ + 3;
  localparam int unsigned AT_FILTER_SETTINGS = AT_FILTER + 2;
  localparam int unsigned AT_SETTINGS_AGAIN = AT_FILTER_SETTINGS - 1;
  localparam int unsigned AT_DIVIDE = AT_FILTER + 3;
  localparam int unsigned AT_FILTER_WRITE = AT_FILTER + 12;
  localparam int unsigned AT_CODE_ERROR = AT_DIVIDE + CORDIC_LATENCY;
  localparam int unsigned AT_RATE = AT_CODE_ERROR + 8;

  // Arithmetic widths
  localparam int unsigned CORDIC_W = 34;
  localparam int unsigned ANGLE_W = 27;
  localparam int unsigned CORDIC_STEPS = 18;
  localparam int unsigned ERROR_W = 16;
  localparam int unsigned CODE_ERROR_W = 18;
  localparam int unsigned STATE_W = 48;
  localparam int unsigned MANTISSA_W = 24;
  localparam int unsigned COEFF_SHIFT_W = 5;
  localparam int unsigned SCALED_W = 16;
  localparam int unsigned NARROW_W = 24;
  localparam int unsigned WIDE_W = 39;
  localparam int unsigned DIFF_W = 40;
  localparam int unsigned POWER_W = 48;
  localparam int unsigned BITS_W = 5;
  localparam int unsigned LOG_W = 16;
  localparam int unsigned LOG_FRACTION_W = 10;
  localparam int unsigned LOG_INDEX_W = 6;
  localparam int unsigned POSITION_W = $clog2(POWER_W);
  localparam int unsigned DB_W = 18;
  localparam int unsigned CN0_W = 16;
  localparam int unsigned LENGTH_W = 32;
  localparam int unsigned WINDOW_W = 8;
  localparam int unsigned THRESHOLD_W = 8;
  localparam int unsigned COEFF_WORD_W = 32;
  localparam int unsigned AIDING_W = 16;
  localparam int unsigned SCALE_BITS = 12;
  localparam int unsigned DB_FACTOR = 49321;
  localparam int unsigned DB_OFFSET = 19487;

  // Dump as queued, without the taps the loops do not use
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0]     gen;
    logic [TAG_W-1:0]     tag;
    logic                 short_dump;
    logic [COUNT_W-1:0]   boundary_count;
    corr_sum_t            early;
    corr_sum_t            prompt;
    corr_sum_t            late;
  } loop_entry_t;

  typedef enum logic [2:0] {
    JOB_NONE  = 3'd0,
    JOB_DUMP  = 3'd1,
    JOB_START = 3'd2,
    JOB_STOP  = 3'd3,
    JOB_STAGE = 3'd4,
    JOB_BIND  = 3'd5
  } job_kind_e;

  // Control and C/N0 window of a channel
  typedef struct packed {
    logic [GEN_W-1:0]           gen;
    logic                       loop_enable;
    logic                       has_settings;
    logic                       staged_valid;
    logic                       bound_valid;
    logic [1:0]                 active_bank;
    logic [1:0]                 bound_bank;
    logic [TAG_W-1:0]           bound_tag;
    logic                       reseed_valid;
    logic                       reseed_carrier;
    logic                       reseed_code;
    logic [TAG_W-1:0]           reseed_tag;
    logic                       previous_valid;
    logic [LENGTH_W-1:0]        previous_count;
    logic [WINDOW_W-1:0]        window_count;
    logic [BITS_W-1:0]          shift;
    logic [BITS_W-1:0]          window_bits;
    logic [BITS_W-1:0]          previous_bits;
    logic signed [NARROW_W-1:0] sum_i;
    logic signed [NARROW_W-1:0] sum_q;
    logic [WIDE_W-1:0]          wide;
    logic signed [DIFF_W-1:0]   difference;
  } loop_control_t;

  // Filter state of a channel
  typedef struct packed {
    logic signed [STATE_W-1:0] v;
    logic signed [STATE_W-1:0] a;
    logic [PHASE_W-1:0]        carrier_start;
    logic [PHASE_W-1:0]        code_start;
    logic signed [ERROR_W-1:0] theta;
    logic                      theta_valid;
  } loop_filter_t;

  // Job travelling down the engine pipeline
  typedef struct packed {
    job_kind_e            kind;
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0]     gen;
    logic                 match;
    logic                 process;
    logic                 pilot;
    logic                 fll;
    logic                 third_order;
    logic [1:0]           bank;
    logic                 reseed;
    logic                 reseed_carrier;
    logic                 reseed_code;
    logic                 quiet;
  } loop_token_t;

  // Filter total as two words that add up to it
  typedef struct packed {
    logic [STATE_W-1:0] partial;
    logic [STATE_W-1:0] carry;
  } loop_pair_t;

  // Rates a channel's filter last computed or was seeded with
  typedef struct packed {
    logic [PHASE_W-1:0] carrier;
    logic [PHASE_W-1:0] code;
  } loop_rates_t;

  // What the monitor reports at the end of a window
  typedef struct packed {
    logic             phase_lock;
    logic             code_lock;
    logic [CN0_W-1:0] cn0;
  } loop_lock_t;

endpackage
