// Synchronous FIFO

`include "az_assert.svh"

module az_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  logic [      WIDTH-1:0] in_data_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output logic [      WIDTH-1:0] out_data_o,
    output logic [LEVEL_WIDTH-1:0] level_o
);

  localparam int POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_WIDTH-1:0] LAST_ENTRY = POINTER_WIDTH'(DEPTH - 1);
  localparam logic [LEVEL_WIDTH-1:0] FULL_LEVEL = LEVEL_WIDTH'(DEPTH);

  logic [WIDTH-1:0] memory_q[DEPTH];
  logic [WIDTH-1:0] read_words[2**POINTER_WIDTH];
  logic [POINTER_WIDTH-1:0] write_pointer_q;
  logic [POINTER_WIDTH-1:0] read_pointer_q;
  logic [LEVEL_WIDTH-1:0] level_q;
  logic full_q;
  logic empty_q;
  logic push;
  logic pop;
  logic [LEVEL_WIDTH-1:0] level_d;

  assign push = in_valid_i && !full_q;
  assign pop  = out_valid_o && out_ready_i;

  // Store the pushed word
  always_ff @(posedge clk_i) begin
    if (push) begin
      memory_q[write_pointer_q] <= in_data_i;
    end
  end

  // Read zero past the end rather than an undefined word
  for (genvar a = 0; a < 2 ** POINTER_WIDTH; a++) begin : gen_read_word
    if (a < DEPTH) begin : gen_stored
      assign read_words[a] = memory_q[a];
    end else begin : gen_past_end
      assign read_words[a] = '0;
    end
  end

  // Count the stored words
  always_comb begin
    level_d = level_q;
    if (push && !pop) begin
      level_d = level_q + 1'b1;
    end else if (pop && !push) begin
      level_d = level_q - 1'b1;
    end
  end

  // Advance the pointers and flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      level_q <= '0;
      full_q <= 1'b1;
      empty_q <= 1'b1;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LAST_ENTRY) ? '0 : write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q == LAST_ENTRY) ? '0 : read_pointer_q + 1'b1;
      end
      level_q <= level_d;
      full_q  <= (level_d == FULL_LEVEL);
      empty_q <= (level_d == '0);
    end
  end

  assign in_ready_o = !full_q;
  assign out_valid_o = !empty_q;
  assign out_data_o = read_words[read_pointer_q];
  assign level_o = level_q;

  // Check parameters
  if (DEPTH < 2) begin : gen_depth_check
    $error("az_fifo needs a depth of at least two");
  end

  `AZ_ASSERT(level_in_range, clk_i, rst_ni, 32'(level_q) <= DEPTH)

  `AZ_ASSERT(empty_matches_level, clk_i, rst_ni, empty_q == (level_q == '0))

  `AZ_ASSERT(refuse_when_full, clk_i, rst_ni, (level_q == FULL_LEVEL) |-> !in_ready_o)

  `AZ_ASSERT(output_held, clk_i, rst_ni, out_valid_o && !out_ready_i |=> out_valid_o && $stable
                                         (out_data_o))

  `AZ_ASSERT(known_handshake, clk_i, rst_ni, !$isunknown({in_valid_i, out_ready_i}))

  `AZ_COVER(reached_full, clk_i, rst_ni, full_q)

  `AZ_COVER(push_pop_same_cycle, clk_i, rst_ni, push && pop)

endmodule
