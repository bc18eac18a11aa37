// Code engine types

package az_codeng_pkg;

  import az_pkg::*;

  localparam int unsigned NUM_REQUESTERS = NUM_CHANNELS + 1;
  localparam int unsigned STAGES_W = 5;
  localparam int unsigned ADVANCE_W = $clog2(HALF_CHIPS + 1);
  localparam int unsigned SEC_WORD_CHIPS = 64;
  localparam int unsigned SEC_WORDS = SEC_CHIPS / SEC_WORD_CHIPS;
  localparam int unsigned SEC_WORD_W = $clog2(SEC_WORDS);
  localparam int unsigned SEC_BIT_W = $clog2(SEC_WORD_CHIPS);

  // Code constants that every step reads
  typedef struct packed {
    logic [LFSR_W-1:0]   a_taps;
    logic [LFSR_W-1:0]   b_taps;
    logic [LFSR_W-1:0]   a_init;
    logic [LFSR_W-1:0]   b_init;
    logic [CHIP_W-1:0]   a_short;
    logic [CHIP_W-1:0]   b_short;
    logic [CHIP_W-1:0]   length;
    logic [STAGES_W-1:0] a_stages;
    logic [STAGES_W-1:0] b_stages;
    logic                b_enable;
  } lfsr_code_t;

  // Generator state at the next chip to deliver, with the chips left before each restart
  typedef struct packed {
    logic [LFSR_W-1:0] a_state;
    logic [LFSR_W-1:0] b_state;
    logic [CHIP_W-1:0] period_left;
    logic [CHIP_W-1:0] a_left;
    logic [CHIP_W-1:0] b_left;
  } lfsr_state_t;

  // One word of the context RAM
  typedef struct packed {
    code_type_e  code_type;
    lfsr_code_t  code;
    lfsr_state_t state;
  } code_context_t;

  // Operations in the pipeline
  typedef enum logic [1:0] {
    PASS_REFILL = 2'd0,
    PASS_SETUP  = 2'd1,
    PASS_SLEW   = 2'd2,
    PASS_ACQ    = 2'd3
  } pass_kind_e;

  typedef struct packed {
    pass_kind_e           kind;
    logic                 restart;
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0]     gen;
    logic                 half;
    code_type_e           code_type;
  } pass_tag_t;

  // Window requests that az_weil holds at most, counted by the code engine
  localparam int unsigned WEIL_CREDITS = 8;

  // Request fields that az_weil returns with the window
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [GEN_W-1:0]     gen;
    logic                 half;
    logic                 acq;
  } weil_ticket_t;

  // Weil and memory code windows from az_weil
  typedef struct packed {
    weil_ticket_t           ticket;
    code_type_e             code_type;
    logic [CHIP_W-1:0]      length;
    logic [CHIP_W-1:0]      first_chip;
    logic [PRIME_W-1:0]     prime;
    logic [PRIME_W-1:0]     shift;
    logic [PRIME_W-1:0]     insert_index;
    logic [6:0]             inserted;
    logic [CODE_SLOT_W-1:0] slot;
  } weil_req_t;

  typedef struct packed {
    weil_ticket_t          ticket;
    logic [HALF_CHIPS-1:0] chips;
  } weil_rsp_t;

endpackage
