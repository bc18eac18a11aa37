// Azurite-GNSS shared definitions

package az_pkg;

  // Block size
  localparam int unsigned NUM_BANDS_MAX = 3;
  localparam int unsigned NUM_SLICES = 8;
  localparam int unsigned CONTEXTS_PER_SLICE = 13;
  localparam int unsigned NUM_CHANNELS = NUM_SLICES * CONTEXTS_PER_SLICE;
  localparam int unsigned ACQ_CHANNEL = NUM_CHANNELS;
  localparam int unsigned SLOT_CYCLES = 13;

  // Field widths
  localparam int unsigned BAND_W = 2;
  localparam int unsigned CHANNEL_W = 7;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned REFILL_LATENCY_W = 16;
  localparam int unsigned COUNT_W = 64;
  localparam int unsigned SAMPLE_W = 4;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned ACC_W = 28;
  localparam int unsigned CHIP_W = 17;
  localparam int unsigned LFSR_W = 17;
  localparam int unsigned SEC_INDEX_W = 11;
  localparam int unsigned SEC_SLOTS = 4;
  localparam int unsigned SEC_CHIPS = 2048;
  localparam int unsigned CODE_SLOT_W = 7;
  localparam int unsigned PRIME_W = 14;
  localparam int unsigned SPACING_W = 4;
  localparam int unsigned DUMP_PERIODS_W = 8;
  localparam int unsigned NUM_TAPS = 5;
  localparam int unsigned WINDOW_CHIPS = 64;
  localparam int unsigned HALF_CHIPS = 32;
  localparam int unsigned SLOT_PHASE_W = 4;
  localparam int unsigned CMD_FIFO_DEPTH = 32;
  localparam int unsigned CMD_ARGS = 8;
  localparam int unsigned CMD_NUMBER_W = 16;
  localparam int unsigned EPOCH_NUMBER_W = 16;

  // Timing constants
  localparam int unsigned FE_FIFO_DEPTH_LOG2 = 4;
  localparam int unsigned FE_START_LEVEL = 4;
  localparam int unsigned REFILL_DEADLINE = 1456;
  localparam int unsigned DUMP_MAX_SAMPLES = 818400;
  localparam int unsigned PPS_DEFAULT_PERIOD = 40920000;

  // AXI
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_MAX_WRITES = 8;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // Carrier table, indexed by the top three bits of a carrier or LO phase
  localparam int unsigned CARRIER_TABLE_W = 5;
  typedef logic signed [CARRIER_TABLE_W-1:0] carrier_value_t;

  function automatic carrier_value_t carrier_cos(logic [2:0] index);
    case (index)
      3'd0, 3'd7: return carrier_value_t'(14);
      3'd1, 3'd6: return carrier_value_t'(6);
      3'd2, 3'd5: return -carrier_value_t'(6);
      default: return -carrier_value_t'(14);
    endcase
  endfunction

  function automatic carrier_value_t carrier_sin(logic [2:0] index);
    case (index)
      3'd0, 3'd3: return carrier_value_t'(6);
      3'd1, 3'd2: return carrier_value_t'(14);
      3'd4, 3'd7: return -carrier_value_t'(6);
      default: return -carrier_value_t'(14);
    endcase
  endfunction

  // Samples
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } sample_t;

  // One front-end FIFO entry
  typedef struct packed {
    logic                                valid;
    sample_t [NUM_BANDS_MAX-1:0] sample;
  } fe_word_t;

  // Sample that starts a slot
  typedef struct packed {
    logic                                present;
    logic                                gap;
    sample_t [NUM_BANDS_MAX-1:0] sample;
  } fe_slot_t;

  // Sample token seen by every consumer
  typedef struct packed {
    logic                                present;
    logic                                gap;
    logic                                epoch;
    sample_t [NUM_BANDS_MAX-1:0] sample;
    logic [COUNT_W-1:0]                  count;
  } slot_token_t;

  // Code definitions
  typedef enum logic [1:0] {
    CODE_LFSR   = 2'd0,
    CODE_WEIL   = 2'd1,
    CODE_MEMORY = 2'd2
  } code_type_e;

  typedef struct packed {
    code_type_e        code_type;
    logic [1:0]        boc;
    logic              sec_enable;
    logic [1:0]        sec_slot;
    logic [4:0]        a_stages;
    logic [4:0]        b_stages;
    logic              b_enable;
    logic [CHIP_W-1:0] length;
    logic [LFSR_W-1:0] a_taps;
    logic [LFSR_W-1:0] a_init;
    logic [LFSR_W-1:0] b_taps;
    logic [LFSR_W-1:0] b_init;
    logic [CHIP_W-1:0] a_short;
    logic [CHIP_W-1:0] b_short;
  } code_cfg_t;

  // Weil and memory codes reuse the LFSR fields
  //   a_taps[13:0] prime, a_init[13:0] shift, b_taps[13:0] insertion index,
  //   b_init[6:0] inserted chips (bit 6 first), a_short[6:0] first code RAM slot

  // Code engine operations
  typedef enum logic [1:0] {
    CODENG_SETUP    = 2'd0,
    CODENG_TEARDOWN = 2'd1
  } codeng_op_e;

  typedef struct packed {
    codeng_op_e           op;
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0]     gen;
    code_cfg_t            cfg;
    logic [CHIP_W-1:0]    first_chip;
  } codeng_cmd_t;

  // Window refill
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0]     gen;
    logic                 half;
  } refill_req_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0]  channel;
    logic [GEN_W-1:0]      gen;
    logic                  half;
    logic [HALF_CHIPS-1:0] chips;
  } refill_rsp_t;

  // Secondary-code chip fetch
  typedef struct packed {
    logic [CHANNEL_W-1:0]   channel;
    logic [1:0]             slot;
    logic [SEC_INDEX_W-1:0] index;
  } sec_req_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0]   channel;
    logic [SEC_INDEX_W-1:0] index;
    logic                   chip;
  } sec_rsp_t;

  // Correlator channel commands
  typedef enum logic [1:0] {
    CHAN_OP_START  = 2'd0,
    CHAN_OP_STOP   = 2'd1,
    CHAN_OP_UPDATE = 2'd2
  } chan_op_e;

  typedef struct packed {
    logic carrier_rate;
    logic code_rate;
    logic spacing;
    logic dump_periods;
    logic sec_index;
    logic loop;
  } update_mask_t;

  typedef struct packed {
    chan_op_e                  op;
    logic [CHANNEL_W-1:0]      channel;
    logic [GEN_W-1:0]          gen;
    logic [TAG_W-1:0]          tag;
    update_mask_t              mask;
    logic [BAND_W-1:0]         band;
    logic                      loop_enable;
    logic [SPACING_W-1:0]      spacing;
    logic [DUMP_PERIODS_W-1:0] dump_periods;
    logic [1:0]                boc;
    logic                      sec_enable;
    logic [1:0]                sec_slot;
    logic [SEC_INDEX_W-1:0]    sec_length_m1;
    logic [SEC_INDEX_W-1:0]    sec_index;
    logic [CHIP_W-1:0]         length;
    logic [CHIP_W-1:0]         start_chip;
    logic [PHASE_W-1:0]        carrier_rate;
    logic [PHASE_W-1:0]        code_rate;
    logic [PHASE_W-1:0]        code_fraction;
    logic [PHASE_W-1:0]        carrier_phase;
    logic [COUNT_W-1:0]        start_count;
  } chan_cmd_t;

  // Loop rate write into a context's pending set
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0]     gen;
    logic [PHASE_W-1:0]   carrier_rate;
    logic [PHASE_W-1:0]   code_rate;
  } rate_write_t;

  // Secondary phase from a search
  typedef struct packed {
    logic [CHANNEL_W-1:0]   channel;
    logic [GEN_W-1:0]       gen;
    logic [SEC_INDEX_W-1:0] sec_index;
  } sec_phase_write_t;

  // Correlator outputs
  typedef struct packed {
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
  } corr_sum_t;

  typedef enum logic [2:0] {
    TAP_VERY_EARLY = 3'd0,
    TAP_EARLY      = 3'd1,
    TAP_PROMPT     = 3'd2,
    TAP_LATE       = 3'd3,
    TAP_VERY_LATE  = 3'd4
  } tap_e;

  typedef struct packed {
    logic short_dump;
    logic long_dump;
    logic lost_before;
  } dump_flags_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0]      channel;
    logic [GEN_W-1:0]          gen;
    logic [SEQ_W-1:0]          seq;
    logic [TAG_W-1:0]          tag;
    logic [DUMP_PERIODS_W-1:0] periods;
    dump_flags_t               flags;
    logic [COUNT_W-1:0]        boundary_count;
    corr_sum_t [NUM_TAPS-1:0]  sums;
  } dump_t;

  typedef struct packed {
    logic [CHANNEL_W-1:0]      channel;
    logic [GEN_W-1:0]          gen;
    logic [EPOCH_NUMBER_W-1:0] epoch_number;
    logic [14:0]               period_count;
    logic [CHIP_W-1:0]         chip;
    logic [PHASE_W-1:0]        code_fraction;
    logic [PHASE_W-1:0]        carrier_phase;
    logic [PHASE_W-1:0]        carrier_cycles;
    logic [PHASE_W-1:0]        carrier_rate;
    logic [PHASE_W-1:0]        code_rate;
  } meas_t;

  // Per-channel status shown in CHAN_STATUS
  typedef struct packed {
    logic             active;
    logic [GEN_W-1:0] gen;
    logic [TAG_W-1:0] tag;
  } chan_status_t;

  // Loss reports counted per channel
  typedef enum logic [1:0] {
    LOSS_DUMP          = 2'd0,
    LOSS_RING_COPY     = 2'd1,
    LOSS_MEAS          = 2'd2,
    LOSS_MEAS_OVERFLOW = 2'd3
  } loss_kind_e;

  // A dump-loss report counts every loss of its channel that waited for it and carries the
  // generation of the first. It counts three losses at most, because one run closes dumps at least
  // 4 samples apart and a report leaves within 8 slots, so three bits leave room. Measurement and
  // ring-copy reports count one loss each.
  localparam int unsigned LOSS_COUNT_W = 3;

  typedef struct packed {
    logic [LOSS_COUNT_W-1:0] count;
    loss_kind_e              kind;
    logic [CHANNEL_W-1:0]    channel;
    logic [GEN_W-1:0]        gen;
  } loss_t;

  // Acquisition result
  typedef struct packed {
    logic [31:0] value;
    logic [12:0] code_point;
    logic [6:0]  bin;
  } acq_peak_t;

  typedef struct packed {
    logic [7:0]         job_id;
    logic [7:0]         status;
    logic [7:0]         bin_count;
    logic [3:0]         coh;
    logic [7:0]         noncoh;
    logic [COUNT_W-1:0] snapshot_count;
    logic [31:0]        noise_floor;
    acq_peak_t [2:0]    peaks;
    logic [31:0]        first_bin_hz;
    logic [31:0]        invalid_samples;
    logic [15:0]        saturated_frames;
  } acq_result_t;

  // Acquisition sizes
  localparam int unsigned ACQ_JOBS = 8;
  localparam int unsigned ACQ_POINTS = 8192;
  localparam int unsigned ACQ_POINT_W = 13;
  localparam int unsigned ACQ_MAX_MS = 16;
  localparam int unsigned ACQ_MAX_BINS = 64;
  localparam int unsigned ACQ_BIN_W = 7;
  localparam int unsigned ACQ_CPM_W = 14;
  localparam int unsigned ACQ_MIN_CPM = 256;
  localparam int unsigned SNAPSHOT_MS_SAMPLES = 8184;
  localparam int unsigned SNAPSHOT_SAMPLES = ACQ_MAX_MS * SNAPSHOT_MS_SAMPLES;
  localparam int unsigned SNAPSHOT_ADDR_W = 17;
  localparam int unsigned DECIMATION = 5;

  // Complex word of the transforms
  localparam int unsigned ACQ_WORD_W = 18;
  localparam int unsigned ACQ_EXP_W = 5;

  typedef struct packed {
    logic signed [ACQ_WORD_W-1:0] re;
    logic signed [ACQ_WORD_W-1:0] im;
  } acq_cplx_t;

  // Acquisition job, as the dispatcher queues it
  typedef struct packed {
    logic [CMD_NUMBER_W-1:0] number;
    logic [7:0]              job_id;
    logic [BAND_W-1:0]       band;
    logic                    capture;
    logic [3:0]              coh_m1;
    logic [7:0]              noncoh;
    logic [31:0]             first_bin_hz;
    logic [15:0]             bin_step_hz;
    logic [ACQ_BIN_W-1:0]    bin_count;
    logic [ACQ_CPM_W-1:0]    chips_per_ms;
    logic [PHASE_W-1:0]      lo_rate;
    logic [COUNT_W-1:0]      start_count;
    code_cfg_t               code;
  } acq_job_t;

  // Snapshot capture request to the front end
  typedef struct packed {
    logic [BAND_W-1:0]  band;
    logic [PHASE_W-1:0] lo_rate;
    logic [COUNT_W-1:0] start_count;
    logic [4:0]         ms;
  } snap_capture_t;

  // Code of pseudo-channel 104 for the acquisition replica
  //   Every accepted request brings exactly one response of the next 32 chips, chip base + j in
  //   bit j. A restart request sets the generator up at chip 0 of cfg and answers chips 0 to 31.
  typedef struct packed {
    logic      restart;
    code_cfg_t cfg;
  } acq_code_req_t;

  // Code RAM commands
  typedef enum logic {
    WEIL_OP_LOAD  = 1'b0,
    WEIL_OP_BUILD = 1'b1
  } weil_op_e;

  typedef struct packed {
    weil_op_e               op;
    logic [CODE_SLOT_W-1:0] slot;
    logic [PRIME_W-1:0]     prime;
    logic [19:0]            chips;
  } weil_cmd_t;

  // Loop settings of CHAN_LOOP
  typedef struct packed {
    logic        enable;
    logic        third_order;
    logic        pilot;
    logic        fll;
    logic [7:0]  cn0_window;
    logic [31:0] k1;
    logic [31:0] k2;
    logic [31:0] k3;
    logic [31:0] f1;
    logic [31:0] f2;
    logic [31:0] d1;
    logic [7:0]  phase_lock_threshold;
    logic [7:0]  code_lock_threshold;
    logic [15:0] aiding_ratio;
  } loop_settings_t;

  // Loop engine operations, ordered with the dumps
  //   START: a channel starts with its rates, STOP: it stops,
  //   STAGE: CHAN_LOOP stages settings, BIND: CHAN_UPDATE binds the staged settings and its
  //   commanded rates to its tag
  typedef enum logic [1:0] {
    LOOP_OP_START = 2'd0,
    LOOP_OP_STOP  = 2'd1,
    LOOP_OP_STAGE = 2'd2,
    LOOP_OP_BIND  = 2'd3
  } loop_op_e;

  typedef struct packed {
    loop_op_e             op;
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0]     gen;
    logic [TAG_W-1:0]     tag;
    logic                 loop_enable;
    logic                 settings_bind;
    logic                 carrier_set;
    logic                 code_set;
    logic [PHASE_W-1:0]   carrier_rate;
    logic [PHASE_W-1:0]   code_rate;
    loop_settings_t       settings;
  } loop_cmd_t;

  // Bit synchronizer operations
  //   START: BITSYNC, SEARCH: SECONDARY_SEARCH, STOP: the channel stopped
  typedef enum logic [1:0] {
    BSYNC_OP_START  = 2'd0,
    BSYNC_OP_SEARCH = 2'd1,
    BSYNC_OP_STOP   = 2'd2
  } bsync_op_e;

  typedef struct packed {
    bsync_op_e              op;
    logic [CHANNEL_W-1:0]   channel;
    logic [GEN_W-1:0]       gen;
    logic [COUNT_W-1:0]     sample_count;
    logic                   tint3;
    logic [5:0]             ppb_m1;
    logic [15:0]            margin;
    logic [15:0]            min_sums;
    logic [15:0]            max_sums;
    logic                   apply;
    logic [11:0]            periods;
    logic [1:0]             sec_slot;
    logic [SEC_INDEX_W-1:0] sec_length_m1;
  } bsync_cmd_t;

  // Events
  typedef enum logic [7:0] {
    EV_CMD_REJECTED         = 8'h10,
    EV_LATE_START           = 8'h11,
    EV_CMD_DONE             = 8'h12,
    EV_ACQ_DONE             = 8'h13,
    EV_SAMPLE_DISCONTINUITY = 8'h20,
    EV_DUMP_LOST            = 8'h21,
    EV_DUMP_COPY_LOST       = 8'h22,
    EV_RING_FULL            = 8'h23,
    EV_RING_ERROR           = 8'h24,
    EV_RING_DISABLED        = 8'h25,
    EV_LOCK                 = 8'h30,
    EV_BITSYNC              = 8'h31,
    EV_SECONDARY            = 8'h32,
    EV_EPOCH                = 8'h40,
    EV_TIME_MARK            = 8'h41
  } event_type_e;

  typedef struct packed {
    event_type_e          event_type;
    logic [CHANNEL_W-1:0] channel;
    logic [31:0]          word1;
    logic [63:0]          words23;
  } event_t;

  // Event sources on the events queue, lowest index first
  typedef enum logic [2:0] {
    EVSRC_DISPATCH = 3'd0,
    EVSRC_CORR     = 3'd1,
    EVSRC_FE       = 3'd2,
    EVSRC_TIME     = 3'd3,
    EVSRC_LOOP     = 3'd4,
    EVSRC_BSYNC    = 3'd5,
    EVSRC_ACQ      = 3'd6,
    EVSRC_START    = 3'd7
  } event_source_e;
  localparam int unsigned NUM_EVENT_SOURCES = 8;

  // Commands
  typedef enum logic [7:0] {
    OP_CHAN_CODE        = 8'h01,
    OP_CHAN_START       = 8'h02,
    OP_CHAN_STOP        = 8'h03,
    OP_CHAN_UPDATE      = 8'h04,
    OP_CHAN_LOOP        = 8'h05,
    OP_CODE_LOAD        = 8'h06,
    OP_SECONDARY_LOAD   = 8'h07,
    OP_LEGENDRE_BUILD   = 8'h08,
    OP_ACQ              = 8'h09,
    OP_BITSYNC          = 8'h0A,
    OP_SECONDARY_SEARCH = 8'h0B,
    OP_EPOCH            = 8'h0C,
    OP_PPS              = 8'h0D
  } opcode_e;

  typedef enum logic [7:0] {
    REJ_NONE         = 8'd0,
    REJ_BAD_OPCODE   = 8'd1,
    REJ_BAD_CHANNEL  = 8'd2,
    REJ_BAD_ARGUMENT = 8'd3,
    REJ_UNIT_ABSENT  = 8'd4,
    REJ_CHANNEL_BUSY = 8'd5,
    REJ_CHANNEL_IDLE = 8'd6,
    REJ_SLOT_IN_USE  = 8'd7,
    REJ_QUEUE_FULL   = 8'd8,
    REJ_LOAD_ERROR   = 8'd9,
    REJ_NO_CODE      = 8'd10
  } reject_cause_e;

  typedef struct packed {
    logic [CMD_NUMBER_W-1:0]   number;
    opcode_e                   opcode;
    logic [CMD_ARGS-1:0][31:0] args;
  } cmd_entry_t;

  // Band bits of CHAN_START and ACQ in ARG0. The low bit keeps its two-band place and the high
  // bit sits one bit away, because the bits next to the low bit carry the spacing and the capture
  // flag.
  localparam int unsigned START_BAND_LOW = 8;
  localparam int unsigned START_BAND_HIGH = 14;
  localparam int unsigned ACQ_BAND_LOW = 0;
  localparam int unsigned ACQ_BAND_HIGH = 2;

  // Rings
  typedef enum logic [1:0] {
    RING_DUMP  = 2'd0,
    RING_MEAS  = 2'd1,
    RING_ACQ   = 2'd2,
    RING_EVENT = 2'd3
  } ring_e;
  localparam int unsigned NUM_RINGS = 4;

  typedef enum logic [7:0] {
    REC_DUMP  = 8'h01,
    REC_MEAS  = 8'h02,
    REC_ACQ   = 8'h03,
    REC_EVENT = 8'h04
  } record_type_e;

  typedef struct packed {
    logic                  enable;
    logic [3:0]            size_log2;
    logic [15:0]           copy_offset;
    logic [AXI_ADDR_W-1:0] base;
    logic [15:0]           coalesce_count;
    logic [15:0]           coalesce_timeout;
    logic [31:0]           read_index;
  } ring_cfg_t;

  // Records one ring can drop in a cycle: its whole queue and one offered record
  localparam int unsigned RING_DROP_W = 4;

  typedef struct packed {
    logic [31:0]            write_index;
    logic [31:0]            fail_count;
    logic [31:0]            last_fail;
    logic                   full;
    logic [RING_DROP_W-1:0] dropped;
  } ring_status_t;

  // Time base programming
  typedef struct packed {
    logic               valid;
    logic [COUNT_W-1:0] period;
    logic [COUNT_W-1:0] first;
  } epoch_cfg_t;

  typedef struct packed {
    logic                    valid;
    logic [COUNT_W-1:0]      first;
    logic [SLOT_PHASE_W-1:0] phase;
    logic [31:0]             period;
    logic [15:0]             width;
  } pps_cfg_t;

  // Sticky error bits of ERR_STATUS
  typedef enum int unsigned {
    ERR_CMD_OVERFLOW     = 0,
    ERR_CMD_REJECTED     = 1,
    ERR_DISCONTINUITY    = 2,
    ERR_SAMPLE_GAP       = 3,
    ERR_DUMP_LOST        = 4,
    ERR_DUMP_COPY_LOST   = 5,
    ERR_EVENTS_LOST      = 6,
    ERR_MEAS_LOST        = 7,
    ERR_RING_WRITE       = 8,
    ERR_LATE_START       = 12,
    ERR_LOOP_INPUT_LOST  = 13,
    ERR_BSYNC_INPUT_LOST = 14
  } err_bit_e;
  localparam int unsigned ERR_BITS = 15;

  // Register addresses
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_FE_CTRL = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_STATUS = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_ARG0 = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_OPCODE = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_STATUS = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_OVERFLOW_COUNT = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_REJECT_COUNT = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SAMPLE_COUNT_LO = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_SAMPLE_COUNT_HI = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_EPOCH_COUNT_LO = 12'h058;
  localparam logic [AXIL_ADDR_W-1:0] REG_EPOCH_COUNT_HI = 12'h05C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SAMPLE_GAP_COUNT = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_DISCONTINUITY_COUNT = 12'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_EVENTS_LOST_COUNT = 12'h068;
  localparam logic [AXIL_ADDR_W-1:0] REG_MEAS_LOST_COUNT = 12'h06C;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIME_MARK_LO = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIME_MARK_HI = 12'h074;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIME_MARK_PHASE = 12'h078;
  localparam logic [AXIL_ADDR_W-1:0] REG_CODE_REFILL_MAX = 12'h07C;
  localparam logic [AXIL_ADDR_W-1:0] REG_FE_BAND0 = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_DROP0 = 12'h0A0;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING0 = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] REG_FE_AGC_MAG_B2 = 12'h180;
  localparam logic [AXIL_ADDR_W-1:0] REG_FE_AGC_SAT_B2 = 12'h184;
  localparam logic [AXIL_ADDR_W-1:0] REG_FE_DC_B2 = 12'h188;
  localparam logic [AXIL_ADDR_W-1:0] REG_CHAN_STATUS0 = 12'h400;
  localparam logic [AXIL_ADDR_W-1:0] REG_CHAN_LOSS0 = 12'h600;
  localparam logic [31:0] BLOCK_ID = 32'h415A_4731;

endpackage
