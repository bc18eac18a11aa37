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
    output logic [LEVEL_WIDTH-1:0] rd_level_o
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

  logic both_rst_n;
  logic wr_side_rst_n;
  logic rd_side_rst_n;

  logic [WIDTH-1:0] memory_q[DEPTH];

  logic wr_push;
  logic [LEVEL_WIDTH-1:0] wr_binary_q;
  logic [LEVEL_WIDTH-1:0] wr_binary_d;
  logic [LEVEL_WIDTH-1:0] wr_gray_q;
  logic [LEVEL_WIDTH-1:0] wr_level_q;
  logic [LEVEL_WIDTH-1:0] wr_level_d;
  logic wr_full_q;
  logic [LEVEL_WIDTH-1:0] rd_gray_synced;

  logic rd_pop;
  logic [LEVEL_WIDTH-1:0] rd_binary_q;
  logic [LEVEL_WIDTH-1:0] rd_binary_d;
  logic [LEVEL_WIDTH-1:0] rd_gray_q;
  logic [LEVEL_WIDTH-1:0] rd_level_q;
  logic [LEVEL_WIDTH-1:0] rd_level_d;
  logic rd_empty_q;
  logic [LEVEL_WIDTH-1:0] wr_gray_synced;

  // Hold both sides in reset while either reset is asserted. Both resets must come from ports,
  // never from another synchronizer, whose output can start low and then never fall, which in
  // simulation would leave a side without a reset edge.
  assign both_rst_n = wr_rst_ni && rd_rst_ni;

  az_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_wr_reset_sync (
      .clk_i (wr_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(wr_side_rst_n)
  );

  az_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_rd_reset_sync (
      .clk_i (rd_clk_i),
      .rst_ni(both_rst_n),
      .rst_no(rd_side_rst_n)
  );

  // Cross the pointers
  for (genvar i = 0; i < LEVEL_WIDTH; i++) begin : gen_pointer_sync
    az_sync #(
        .STAGES(SYNC_STAGES)
    ) u_rd_gray_sync (
        .clk_i (wr_clk_i),
        .rst_ni(wr_side_rst_n),
        .d_i   (rd_gray_q[i]),
        .q_o   (rd_gray_synced[i])
    );

    az_sync #(
        .STAGES(SYNC_STAGES)
    ) u_wr_gray_sync (
        .clk_i (rd_clk_i),
        .rst_ni(rd_side_rst_n),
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
  assign wr_push = wr_push_i && !wr_full_q;
  assign wr_binary_d = wr_binary_q + LEVEL_WIDTH'(wr_push);
  assign wr_level_d = wr_binary_d - from_gray(rd_gray_synced);

  // The full flag resets to one so that no push lands while this side is held in reset
  always_ff @(posedge wr_clk_i or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_binary_q <= '0;
      wr_gray_q   <= '0;
      wr_level_q  <= '0;
      wr_full_q   <= 1'b1;
    end else begin
      wr_binary_q <= wr_binary_d;
      wr_gray_q   <= to_gray(wr_binary_d);
      wr_level_q  <= wr_level_d;
      wr_full_q   <= (wr_level_d == FULL_LEVEL);
    end
  end

  assign wr_full_o = wr_full_q;
  assign wr_level_o = wr_level_q;

  // Advance the read pointer
  assign rd_pop = rd_pop_i && !rd_empty_q;
  assign rd_binary_d = rd_binary_q + LEVEL_WIDTH'(rd_pop);
  assign rd_level_d = from_gray(wr_gray_synced) - rd_binary_d;

  always_ff @(posedge rd_clk_i or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_binary_q <= '0;
      rd_gray_q   <= '0;
      rd_level_q  <= '0;
      rd_empty_q  <= 1'b1;
    end else begin
      rd_binary_q <= rd_binary_d;
      rd_gray_q   <= to_gray(rd_binary_d);
      rd_level_q  <= rd_level_d;
      rd_empty_q  <= (rd_level_d == '0);
    end
  end

  assign rd_data_o  = memory_q[rd_binary_q[DEPTH_LOG2-1:0]];
  assign rd_empty_o = rd_empty_q;
  assign rd_level_o = rd_level_q;

  // Check parameters
  if (DEPTH_LOG2 < 1) begin : gen_depth_check
    $error("az_async_fifo needs a depth of at least two");
  end

  // The other side's reset raises full or empty in mid-cycle, so only the held side drops the access
  `AZ_ASSERT(no_push_when_full, wr_clk_i, wr_side_rst_n, wr_push_i |-> !wr_full_o)

  `AZ_ASSERT(no_pop_when_empty, rd_clk_i, rd_side_rst_n, rd_pop_i |-> !rd_empty_o)

  `AZ_ASSERT(write_gray_one_bit, wr_clk_i, wr_side_rst_n, $countones(wr_gray_q ^ $past(wr_gray_q))
             <= 1)

  `AZ_ASSERT(read_gray_one_bit, rd_clk_i, rd_side_rst_n, $countones(rd_gray_q ^ $past(rd_gray_q))
             <= 1)

  `AZ_ASSERT(write_level_in_range, wr_clk_i, wr_side_rst_n, wr_level_q <= FULL_LEVEL)

  `AZ_ASSERT(read_level_in_range, rd_clk_i, rd_side_rst_n, rd_level_q <= FULL_LEVEL)

  `AZ_ASSERT(refuse_when_full, wr_clk_i, wr_side_rst_n, (wr_level_q == FULL_LEVEL) |-> wr_full_o)

  `AZ_ASSERT(empty_matches_level, rd_clk_i, rd_side_rst_n, rd_empty_q == (rd_level_q == '0))

  `AZ_COVER(write_side_full, wr_clk_i, wr_side_rst_n, wr_full_q)

  `AZ_COVER(read_drains_to_empty, rd_clk_i, rd_side_rst_n, rd_pop && rd_level_q == 1)

endmodule
