// Synchronous FIFO in a register file

`include "az_assert.svh"

module az_fifo_ram #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16,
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
  localparam int unsigned STAGE_DEPTH = 2;
  localparam int STAGE_LEVEL_WIDTH = $clog2(STAGE_DEPTH + 1);

  logic [POINTER_WIDTH-1:0] write_pointer_q;
  logic [POINTER_WIDTH-1:0] read_pointer_q;
  logic [LEVEL_WIDTH-1:0] level_q;
  logic [LEVEL_WIDTH-1:0] level_d;
  logic [LEVEL_WIDTH-1:0] stored_q;
  logic full_q;
  logic read_pending_q;
  logic push;
  logic pop;
  logic read;
  logic [WIDTH-1:0] read_data;
  logic stage_ready;
  logic [STAGE_LEVEL_WIDTH-1:0] stage_level;
  logic [STAGE_LEVEL_WIDTH:0] stage_claimed;

  assign push = in_valid_i && !full_q;
  assign pop = out_valid_o && out_ready_i;

  // Read ahead while the output stage has room for every word in flight
  assign stage_claimed = {1'b0, stage_level} + (STAGE_LEVEL_WIDTH + 1)'(read_pending_q);
  assign read = stored_q != '0 && (stage_claimed < (STAGE_LEVEL_WIDTH + 1)'(STAGE_DEPTH) || pop);

  az_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(write_pointer_q),
      .wdata_i(in_data_i),
      .re_i   (read),
      .raddr_i(read_pointer_q),
      .rdata_o(read_data)
  );

  // Count the held words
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
      stored_q <= '0;
      full_q <= 1'b1;
      read_pending_q <= 1'b0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LAST_ENTRY) ? '0 : write_pointer_q + 1'b1;
      end
      if (read) begin
        read_pointer_q <= (read_pointer_q == LAST_ENTRY) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !read) begin
        stored_q <= stored_q + 1'b1;
      end else if (read && !push) begin
        stored_q <= stored_q - 1'b1;
      end
      level_q <= level_d;
      full_q <= (level_d == FULL_LEVEL);
      read_pending_q <= read;
    end
  end

  // Hold the head words in flops
  az_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_pending_q),
      .in_ready_o (stage_ready),
      .in_data_i  (read_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .level_o    (stage_level)
  );

  assign in_ready_o = !full_q;
  assign level_o = level_q;

  // Check parameters
  if (DEPTH < 2) begin : gen_depth_check
    $error("az_fifo_ram needs a depth of at least two");
  end

  `AZ_ASSERT(level_in_range, clk_i, rst_ni, 32'(level_q) <= DEPTH)

  `AZ_ASSERT(level_adds_up, clk_i, rst_ni,
             level_q == stored_q + LEVEL_WIDTH'(read_pending_q) + LEVEL_WIDTH'(stage_level))

  `AZ_ASSERT(stage_takes_read, clk_i, rst_ni, read_pending_q |-> stage_ready)

  `AZ_ASSERT(refuse_when_full, clk_i, rst_ni, (level_q == FULL_LEVEL) |-> !in_ready_o)

  `AZ_ASSERT(output_held, clk_i, rst_ni, out_valid_o && !out_ready_i |=> out_valid_o && $stable
                                         (out_data_o))

  `AZ_ASSERT(known_handshake, clk_i, rst_ni, !$isunknown({in_valid_i, out_ready_i}))

  `AZ_COVER(reached_full, clk_i, rst_ni, full_q)

  `AZ_COVER(read_on_pop, clk_i, rst_ni, read && pop && stage_claimed == 2)

endmodule
