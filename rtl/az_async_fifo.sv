// Asynchronous FIFO with Gray pointers

`include "az_assert.svh"

module az_async_fifo #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH_LOG2 = 4,
    parameter int unsigned SYNC_STAGES = 2,
    localparam int unsigned LEVEL_WIDTH = DEPTH_LOG2 + 1
) (
    input  logic                   wr_clk_i,
    input  logic                   wr_rst_ni,
    input  logic                   wr_push_i,
    input  logic [      WIDTH-1:0] wr_data_i,
    output logic                   wr_full_o,
    output logic [LEVEL_WIDTH-1:0] wr_level_o,
    input  logic                   rd_clk_i,
    input  logic                   rd_rst_ni,
    input  logic                   rd_pop_i,
    output logic [      WIDTH-1:0] rd_data_o,
    output logic                   rd_empty_o,
    output logic [LEVEL_WIDTH-1:0] rd_level_o,
    output logic                   rd_writer_reset_o
);

  localparam int unsigned DEPTH = 2 ** DEPTH_LOG2;
  localparam logic [LEVEL_WIDTH-1:0] FULL_LEVEL = LEVEL_WIDTH'(DEPTH);

  function automatic logic [LEVEL_WIDTH-1:0] to_gray(logic [LEVEL_WIDTH-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic logic [LEVEL_WIDTH-1:0] from_gray(logic [LEVEL_WIDTH-1:0] gray);
    logic [LEVEL_WIDTH-1:0] binary;
    binary[LEVEL_WIDTH-1] = gray[LEVEL_WIDTH-1];
    for (int i = int'(LEVEL_WIDTH) - 2; i >= 0; i--) begin
      binary[i] = binary[i+1] ^ gray[i];
    end
    return binary;
  endfunction

  logic [WIDTH-1:0] memory_q[DEPTH];

  logic wr_held_q;
  logic wr_reader_held;
  logic wr_cleared_q;
  logic wr_echo;
  logic wr_clear;
  logic wr_push;
  logic [LEVEL_WIDTH-1:0] wr_binary_q;
  logic [LEVEL_WIDTH-1:0] wr_binary_d;
  logic [LEVEL_WIDTH-1:0] wr_gray_q;
  logic [LEVEL_WIDTH-1:0] wr_level_q;
  logic [LEVEL_WIDTH-1:0] wr_level_d;
  logic wr_full_q;
  logic [LEVEL_WIDTH-1:0] rd_gray_synced;

  logic rd_held_q;
  logic rd_writer_held;
  logic rd_cleared_q;
  logic rd_echo;
  logic rd_clear;
  logic rd_pop;
  logic [LEVEL_WIDTH-1:0] rd_binary_q;
  logic [LEVEL_WIDTH-1:0] rd_binary_d;
  logic [LEVEL_WIDTH-1:0] rd_gray_q;
  logic [LEVEL_WIDTH-1:0] rd_level_q;
  logic [LEVEL_WIDTH-1:0] rd_level_d;
  logic rd_empty_q;
  logic [LEVEL_WIDTH-1:0] wr_gray_synced;

  // Reset handshake. Each side takes only its own synchronized reset asynchronously, and clears
  // itself at its own clock edges while the other side is held. A side holds itself after its
  // reset until the other side echoes that it has cleared its pointer, so a reset of any length
  // reaches both sides, and the other side's pointer has settled at zero before this side runs.
  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_held_q    <= 1'b1;
      wr_cleared_q <= 1'b0;
    end else begin
      wr_cleared_q <= wr_reader_held;
      if (wr_echo) begin
        wr_held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_held_q    <= 1'b1;
      rd_cleared_q <= 1'b0;
    end else begin
      rd_cleared_q <= rd_writer_held;
      if (rd_echo) begin
        rd_held_q <= 1'b0;
      end
    end
  end

  az_sync #(
      .STAGES(SYNC_STAGES)
  ) u_rd_held_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_held_q),
      .q_o   (wr_reader_held)
  );

  az_sync #(
      .STAGES(SYNC_STAGES)
  ) u_wr_held_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_held_q),
      .q_o   (rd_writer_held)
  );

  az_sync #(
      .STAGES(SYNC_STAGES)
  ) u_wr_echo_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_cleared_q),
      .q_o   (wr_echo)
  );

  az_sync #(
      .STAGES(SYNC_STAGES)
  ) u_rd_echo_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_cleared_q),
      .q_o   (rd_echo)
  );

  assign wr_clear = wr_held_q || wr_reader_held;
  assign rd_clear = rd_held_q || rd_writer_held;

  // Cross the pointers
  for (genvar i = 0; i < LEVEL_WIDTH; i++) begin : gen_pointer_sync
    az_sync #(
        .STAGES(SYNC_STAGES)
    ) u_rd_gray_sync (
        .clk_i (wr_clk_i),
        .rst_ni(wr_rst_ni),
        .d_i   (rd_gray_q[i]),
        .q_o   (rd_gray_synced[i])
    );

    az_sync #(
        .STAGES(SYNC_STAGES)
    ) u_wr_gray_sync (
        .clk_i (rd_clk_i),
        .rst_ni(rd_rst_ni),
        .d_i   (wr_gray_q[i]),
        .q_o   (wr_gray_synced[i])
    );
  end

  // Store the pushed word
  always_ff @(posedge wr_clk_i) begin
    if (wr_push) begin
      memory_q[wr_binary_q[DEPTH_LOG2-1:0]] <= wr_data_i;
    end
  end

  // Advance the write pointer
  assign wr_push = wr_push_i && !wr_full_o;
  assign wr_binary_d = wr_binary_q + LEVEL_WIDTH'(wr_push);
  assign wr_level_d = wr_binary_d - from_gray(rd_gray_synced);

  // Clear the pointers at clock edges only, never asynchronously, so that the storage address and
  // the other side's synchronizers see them change only at this side's edges, no earlier than the
  // hold flag that announces the clear. The own reset clears them through the hold flag.
  always_ff @(posedge wr_clk_i) begin
    if (wr_clear) begin
      wr_binary_q <= '0;
      wr_gray_q   <= '0;
    end else begin
      wr_binary_q <= wr_binary_d;
      wr_gray_q   <= to_gray(wr_binary_d);
    end
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_level_q <= '0;
      wr_full_q  <= 1'b0;
    end else if (wr_clear) begin
      wr_level_q <= '0;
      wr_full_q  <= 1'b0;
    end else begin
      wr_level_q <= wr_level_d;
      wr_full_q  <= (wr_level_d == FULL_LEVEL);
    end
  end

  // Show a cleared side as full, so that no push lands while either side is held. The registers
  // can take a mixed pointer in the cycle that the other side's reset arrives, and the hold flag
  // crosses beside that pointer, so the outputs are masked from the same edge.
  assign wr_full_o = wr_full_q || wr_clear;
  assign wr_level_o = wr_clear ? '0 : wr_level_q;

  // Advance the read pointer
  assign rd_pop = rd_pop_i && !rd_empty_o;
  assign rd_binary_d = rd_binary_q + LEVEL_WIDTH'(rd_pop);
  assign rd_level_d = from_gray(wr_gray_synced) - rd_binary_d;

  always_ff @(posedge rd_clk_i) begin
    if (rd_clear) begin
      rd_binary_q <= '0;
      rd_gray_q   <= '0;
    end else begin
      rd_binary_q <= rd_binary_d;
      rd_gray_q   <= to_gray(rd_binary_d);
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_level_q <= '0;
      rd_empty_q <= 1'b1;
    end else if (rd_clear) begin
      rd_level_q <= '0;
      rd_empty_q <= 1'b1;
    end else begin
      rd_level_q <= rd_level_d;
      rd_empty_q <= (rd_level_d == '0);
    end
  end

  // Show a cleared side as empty
  assign rd_data_o = memory_q[rd_binary_q[DEPTH_LOG2-1:0]];
  assign rd_empty_o = rd_empty_q || rd_clear;
  assign rd_level_o = rd_clear ? '0 : rd_level_q;
  assign rd_writer_reset_o = rd_writer_held;

  // Check parameters
  if (DEPTH_LOG2 < 1) begin : gen_depth_check
    $error("az_async_fifo needs a depth of at least two");
  end

  `AZ_ASSERT(no_push_when_full, wr_clk_i, wr_rst_ni, wr_push_i |-> !wr_full_o)

  `AZ_ASSERT(no_pop_when_empty, rd_clk_i, rd_rst_ni, rd_pop_i |-> !rd_empty_o)

  `AZ_ASSERT(write_gray_one_bit, wr_clk_i, wr_rst_ni, !wr_clear && !$past(wr_clear) |-> $countones
                                                      (wr_gray_q ^ $past(wr_gray_q)) <= 1)

  `AZ_ASSERT(read_gray_one_bit, rd_clk_i, rd_rst_ni, !rd_clear && !$past(rd_clear) |-> $countones
                                                     (rd_gray_q ^ $past(rd_gray_q)) <= 1)

  `AZ_ASSERT(write_level_in_range, wr_clk_i, wr_rst_ni, wr_level_q <= FULL_LEVEL)

  `AZ_ASSERT(read_level_in_range, rd_clk_i, rd_rst_ni, rd_level_q <= FULL_LEVEL)

  `AZ_ASSERT(refuse_when_full, wr_clk_i, wr_rst_ni, (wr_level_q == FULL_LEVEL) |-> wr_full_o)

  `AZ_ASSERT(empty_matches_level, rd_clk_i, rd_rst_ni, rd_empty_o == (rd_level_o == '0))

  `AZ_ASSERT(write_cleared_at_zero, wr_clk_i, wr_rst_ni, $past(wr_clear)
                                                         |-> wr_binary_q == '0 && wr_gray_q == '0)

  `AZ_ASSERT(read_cleared_at_zero, rd_clk_i, rd_rst_ni, $past(rd_clear)
                                                        |-> rd_binary_q == '0 && rd_gray_q == '0)

  `AZ_ASSERT(write_hold_ends_once_echoed, wr_clk_i, wr_rst_ni, $fell(wr_held_q) |-> $past(wr_echo))

  `AZ_ASSERT(read_hold_ends_once_echoed, rd_clk_i, rd_rst_ni, $fell(rd_held_q) |-> $past(rd_echo))

  `AZ_COVER(write_side_full, wr_clk_i, wr_rst_ni, wr_full_q)

  `AZ_COVER(read_drains_to_empty, rd_clk_i, rd_rst_ni, rd_pop && rd_level_q == 1)

  `AZ_COVER(write_cleared_by_reader, wr_clk_i, wr_rst_ni, wr_reader_held && !wr_held_q)

  `AZ_COVER(read_cleared_by_writer, rd_clk_i, rd_rst_ni, rd_writer_held && !rd_held_q)

  `AZ_COVER(write_waits_for_echo, wr_clk_i, wr_rst_ni, wr_held_q && !wr_echo)

endmodule
