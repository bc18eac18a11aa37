// Legendre table builder

`include "az_assert.svh"

module az_weil_builder
  import az_pkg::*;
  import az_weil_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  logic        [CODE_SLOT_W-1:0] slot_i,
    input  logic        [    PRIME_W-1:0] prime_i,
    output logic                          busy_o,
    output logic                          wr_valid_o,
    output code_write_t                   wr_o,
    input  logic                          wr_ready_i
);

  localparam int unsigned INIT_STEPS = 2 * BUILD_LANES;
  localparam int unsigned STEP_W = $clog2(INIT_STEPS + 2);
  localparam int unsigned LEFT_W = PRIME_W + 1;
  localparam int unsigned CHUNKS_W = PRIME_W - CHUNK_W;
  localparam int unsigned TABLE_WORD_W = PRIME_W - BIT_W;

  typedef enum logic [1:0] {
    BUILD_IDLE,
    BUILD_INIT,
    BUILD_SWEEP,
    BUILD_WRITE
  } build_state_e;

  build_state_e                    state_q;
  build_state_e                    state_d;
  logic         [     PRIME_W-1:0] prime_q;
  logic         [ CODE_ADDR_W-1:0] base_q;
  logic         [TABLE_WORD_W-1:0] last_word_q;

  // Serial start: squares of 1 to 16 and 128 mod p
  logic         [      STEP_W-1:0] step_q;
  logic         [     PRIME_W-1:0] square_q;
  logic         [     PRIME_W-1:0] odd_q;
  logic         [     PRIME_W-1:0] growth_q;
  logic         [     PRIME_W-1:0] lane_first_q     [BUILD_LANES];
  logic         [     PRIME_W-1:0] lane_first_step_q[BUILD_LANES];

  // Sweep lanes, lane j on k = 8m + j + 1
  logic         [     PRIME_W-1:0] lane_square_q    [BUILD_LANES];
  logic         [     PRIME_W-1:0] lane_step_q      [BUILD_LANES];
  logic         [      LEFT_W-1:0] left_q;
  logic         [    CHUNKS_W-1:0] chunk_q;
  logic         [CHUNK_WORD_W-1:0] word_q;
  logic         [  CHUNK_BITS-1:0] buffer_q;
  logic         [  CHUNK_BITS-1:0] marks;

  logic                            chunk_load;
  logic                            write_take;
  logic         [TABLE_WORD_W-1:0] table_word;

  // Add and subtract modulo p, with both operands below p
  function automatic logic [PRIME_W-1:0] add_mod(logic [PRIME_W-1:0] a, logic [PRIME_W-1:0] b,
                                                 logic [PRIME_W-1:0] p);
    logic [PRIME_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, p}) ? PRIME_W'(sum - {1'b0, p}) : PRIME_W'(sum);
  endfunction

  function automatic logic [PRIME_W-1:0] sub_mod(logic [PRIME_W-1:0] a, logic [PRIME_W-1:0] b,
                                                 logic [PRIME_W-1:0] p);
    return (a >= b) ? a - b : a + (p - b);
  endfunction

  assign table_word = {chunk_q, word_q};
  assign write_take = state_q == BUILD_WRITE && wr_ready_i;
  // Load the lanes one cycle after the last serial step has recorded its lane
  assign chunk_load = (state_q == BUILD_INIT && 32'(step_q) == INIT_STEPS + 1) ||
      (write_take && word_q == '1 && table_word != last_word_q);

  // Sequence the build
  always_comb begin
    state_d = state_q;
    case (state_q)
      BUILD_IDLE: begin
        if (start_i) begin
          state_d = BUILD_INIT;
        end
      end
      BUILD_INIT: begin
        if (chunk_load) begin
          state_d = BUILD_SWEEP;
        end
      end
      BUILD_SWEEP: begin
        if (left_q <= LEFT_W'(BUILD_LANES)) begin
          state_d = BUILD_WRITE;
        end
      end
      BUILD_WRITE: begin
        if (write_take && table_word == last_word_q) begin
          state_d = BUILD_IDLE;
        end else if (chunk_load) begin
          state_d = BUILD_SWEEP;
        end
      end
      default: state_d = BUILD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BUILD_IDLE;
      step_q  <= '0;
      chunk_q <= '0;
      word_q  <= '0;
      left_q  <= '0;
    end else begin
      state_q <= state_d;
      if (start_i && state_q == BUILD_IDLE) begin
        step_q  <= STEP_W'(1);
        chunk_q <= '0;
      end else if (state_q == BUILD_INIT) begin
        step_q <= step_q + STEP_W'(1);
      end
      if (chunk_load) begin
        left_q <= LEFT_W'(prime_q >> 1);
        word_q <= '0;
        if (state_q == BUILD_WRITE) begin
          chunk_q <= chunk_q + CHUNKS_W'(1);
        end
      end else if (state_q == BUILD_SWEEP) begin
        left_q <= left_q - LEFT_W'(BUILD_LANES);
      end else if (write_take) begin
        word_q <= word_q + CHUNK_WORD_W'(1);
      end
    end
  end

  // Take the command
  always_ff @(posedge clk_i) begin
    if (start_i && state_q == BUILD_IDLE) begin
      prime_q     <= prime_i;
      base_q      <= {slot_i, {SLOT_WORD_W{1'b0}}};
      last_word_q <= TABLE_WORD_W'((prime_i - PRIME_W'(1)) >> BIT_W);
    end
  end

  // Step the serial square by 2k + 1 and record the first squares and lane steps. The lane step
  // (k + 8)^2 - k^2 grows by 128 mod p, which seven doublings give.
  always_ff @(posedge clk_i) begin
    if (start_i && state_q == BUILD_IDLE) begin
      square_q <= PRIME_W'(1);
      odd_q    <= PRIME_W'(3);
      growth_q <= PRIME_W'(1);
    end else if (state_q == BUILD_INIT) begin
      square_q <= add_mod(square_q, odd_q, prime_q);
      odd_q    <= add_mod(odd_q, PRIME_W'(2), prime_q);
      if (32'(step_q) < BUILD_LANES) begin
        growth_q <= add_mod(growth_q, growth_q, prime_q);
      end
      for (int j = 0; j < BUILD_LANES; j++) begin
        if (32'(step_q) == j + 1) begin
          lane_first_q[j] <= square_q;
        end
        if (32'(step_q) == j + 1 + BUILD_LANES) begin
          lane_first_step_q[j] <= sub_mod(square_q, lane_first_q[j], prime_q);
        end
      end
    end
  end

  // Mark the squares that fall in the chunk, skipping 0 for a p that is not prime
  always_comb begin
    marks = '0;
    for (int j = 0; j < BUILD_LANES; j++) begin
      if (left_q > LEFT_W'(j) && lane_square_q[j] != '0 &&
          lane_square_q[j][PRIME_W-1:CHUNK_W] == chunk_q) begin
        marks[lane_square_q[j][CHUNK_W-1:0]] = 1'b1;
      end
    end
  end

  // Restart the lanes for each chunk and step them by their own increments
  always_ff @(posedge clk_i) begin
    if (chunk_load) begin
      buffer_q <= '0;
      for (int j = 0; j < BUILD_LANES; j++) begin
        lane_square_q[j] <= lane_first_q[j];
        lane_step_q[j]   <= lane_first_step_q[j];
      end
    end else if (state_q == BUILD_SWEEP) begin
      buffer_q <= buffer_q | marks;
      for (int j = 0; j < BUILD_LANES; j++) begin
        lane_square_q[j] <= add_mod(lane_square_q[j], lane_step_q[j], prime_q);
        lane_step_q[j]   <= add_mod(lane_step_q[j], growth_q, prime_q);
      end
    end
  end

  // Write the chunk out a word at a time
  assign busy_o = state_q != BUILD_IDLE;
  assign wr_valid_o = state_q == BUILD_WRITE;
  assign wr_o.addr = base_q + CODE_ADDR_W'(table_word);
  assign wr_o.data = buffer_q[word_q*CODE_WORD_W+:CODE_WORD_W];

  `AZ_ASSERT(prime_in_range, clk_i, rst_ni,
             start_i && state_q == BUILD_IDLE |-> prime_i >= PRIME_W'(7))

  `AZ_ASSERT(
      table_in_ram, clk_i, rst_ni,
      start_i && state_q == BUILD_IDLE |-> 32'(slot_i) * SLOT_WORDS + ((32'(prime_i) + CODE_WORD_W - 1) / CODE_WORD_W) <= CODE_WORDS)

  `AZ_ASSERT(lanes_below_prime, clk_i, rst_ni,
             state_q == BUILD_SWEEP |-> lane_square_q[0] < prime_q && lane_step_q[0] < prime_q)

  `AZ_ASSERT(write_held, clk_i, rst_ni, wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(wr_o))

  `AZ_COVER(second_chunk, clk_i, rst_ni, chunk_load && state_q == BUILD_WRITE)

endmodule
