// Code RAM definitions

package az_weil_pkg;

  import az_pkg::*;

  // Geometry of 128 slots of 64 words, interleaved over the banks by word
  localparam int unsigned CODE_WORD_W = 64;
  localparam int unsigned CODE_BANKS = 8;
  localparam int unsigned CODE_WORDS = 8192;
  localparam int unsigned CODE_ADDR_W = $clog2(CODE_WORDS);
  localparam int unsigned CODE_BANK_W = $clog2(CODE_BANKS);
  localparam int unsigned BANK_WORDS = CODE_WORDS / CODE_BANKS;
  localparam int unsigned BANK_ADDR_W = CODE_ADDR_W - CODE_BANK_W;
  localparam int unsigned SLOT_WORDS = 64;
  localparam int unsigned SLOT_WORD_W = $clog2(SLOT_WORDS);
  localparam int unsigned BIT_W = $clog2(CODE_WORD_W);
  localparam int unsigned INSERT_CHIPS = 7;

  // Legendre builder chunk, marked in flops and then written out
  localparam int unsigned BUILD_LANES = 8;
  localparam int unsigned CHUNK_WORDS = 16;
  localparam int unsigned CHUNK_BITS = CHUNK_WORDS * CODE_WORD_W;
  localparam int unsigned CHUNK_W = $clog2(CHUNK_BITS);
  localparam int unsigned CHUNK_WORD_W = $clog2(CHUNK_WORDS);

  // Window reads of the A and B spans, up to two words each, and of the table's first word
  typedef enum logic [2:0] {
    ROLE_A0   = 3'd0,
    ROLE_A1   = 3'd1,
    ROLE_B0   = 3'd2,
    ROLE_B1   = 3'd3,
    ROLE_HEAD = 3'd4
  } read_role_e;
  localparam int unsigned READ_ROLES = 5;

  // One word write into the code RAM
  typedef struct packed {
    logic [CODE_ADDR_W-1:0] addr;
    logic [CODE_WORD_W-1:0] data;
  } code_write_t;

endpackage
