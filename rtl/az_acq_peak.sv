// Acquisition peak search and noise floor

`include "az_assert.svh"

module az_acq_peak
  import az_pkg::*;
  import az_acq_pkg::*;
(
    input logic core_clk_i,
    input logic core_rst_ni,

    input logic                 clear_i,
    input logic [REACH_MAX-1:0] near_i,

    input logic  cell_valid_i,
    input cell_t cell_i,

    output acq_peak_t [ 2:0] peaks_o,
    output logic      [31:0] noise_o,
    output logic             busy_o
);

  localparam logic [ACQ_POINT_W-1:0] LAST_POINT = ACQ_POINT_W'(ACQ_POINTS - 1);
  localparam logic [ACQ_POINT_W-1:0] TAIL_START = ACQ_POINT_W'(ACQ_POINTS - REACH_MAX);
  // Add the noise sum in two parts, the low three quarters of each value first
  localparam int unsigned NOISE_LOW_W = 3 * POWER_W / 4;
  localparam int unsigned NOISE_W = POWER_W + ACQ_POINT_W;
  localparam int unsigned NOISE_HIGH_W = NOISE_W - NOISE_LOW_W;
  localparam int unsigned DISTANCE_W = REACH_W + 1;

  typedef struct packed {
    logic                   valid;
    logic                   beaten;
    logic                   closed;
    logic [POWER_W-1:0]     value;
    logic [ACQ_BIN_W-1:0]   bin;
    logic [ACQ_POINT_W-1:0] point;
  } entry_t;

  typedef struct packed {
    logic                   valid;
    logic [POWER_W-1:0]     value;
    logic [ACQ_BIN_W-1:0]   bin;
    logic [ACQ_POINT_W-1:0] point;
  } rank_t;

  // Register the incoming cell
  entry_t cell_q;
  logic   last_bin_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      cell_q <= '0;
      last_bin_q <= 1'b0;
    end else begin
      cell_q.valid <= cell_valid_i;
      cell_q.beaten <= 1'b0;
      cell_q.closed <= 1'b0;
      cell_q.value <= cell_i.value;
      cell_q.bin <= cell_i.bin;
      cell_q.point <= cell_i.point;
      last_bin_q <= cell_valid_i && cell_i.last_bin;
    end
  end

  // Compare the cell with its neighbours in the window and with the bin's head
  entry_t window_q[REACH_MAX];
  entry_t head_q[REACH_MAX];
  entry_t window_d[REACH_MAX];
  entry_t head_d[REACH_MAX];
  entry_t incoming;
  entry_t leaving;
  logic tail_cell;
  logic [DISTANCE_W-1:0] tail_distance;
  logic [REACH_MAX:0] near_padded;

  // Pad the mask to a power of two, so that no distance reads past its end
  assign near_padded = {1'b0, near_i};

  assign tail_cell = cell_q.valid && (cell_q.point >= TAIL_START);
  assign tail_distance = DISTANCE_W'(ACQ_POINT_W'(0) - cell_q.point);

  always_comb begin
    incoming = cell_q;
    for (int j = 0; j < REACH_MAX; j++) begin
      window_d[j] = window_q[j];
      head_d[j]   = head_q[j];
    end

    // Neighbours 1 to REACH_MAX points before the cell
    for (int j = 0; j < REACH_MAX; j++) begin
      if (cell_q.valid && window_q[j].valid && (window_q[j].bin == cell_q.bin) && near_i[j]) begin
        if (cell_q.value > window_q[j].value) begin
          window_d[j].beaten = 1'b1;
        end
        if (window_q[j].value > cell_q.value) begin
          incoming.beaten = 1'b1;
        end
      end
    end

    // Head cells across the circular wrap
    for (int k = 0; k < REACH_MAX; k++) begin
      logic [DISTANCE_W-1:0] distance;
      distance = DISTANCE_W'(head_q[k].point) + tail_distance;
      if (tail_cell && head_q[k].valid && (head_q[k].bin == cell_q.bin) &&
          (distance <= DISTANCE_W'(REACH_MAX)) && (distance != '0) &&
          near_padded[REACH_W'(distance-1'b1)]) begin
        if (cell_q.value > head_q[k].value) begin
          head_d[k].beaten = 1'b1;
        end
        if (head_q[k].value > cell_q.value) begin
          incoming.beaten = 1'b1;
        end
      end
    end

    // Close the head of a bin whose last cell has arrived
    if (cell_q.valid && (cell_q.point == LAST_POINT)) begin
      for (int k = 0; k < REACH_MAX; k++) begin
        if (head_d[k].valid && (head_d[k].bin == cell_q.bin)) begin
          head_d[k].closed = 1'b1;
        end
      end
    end

    leaving = window_d[REACH_MAX-1];
  end

  // Shift the window, hold head cells, and pass on the decided ones
  logic leaving_head;
  logic leaving_body;
  logic head_pop;
  logic [DISTANCE_W-1:0] head_count_q;
  logic [DISTANCE_W-1:0] head_kept;
  rank_t candidate_q;

  assign leaving_head = leaving.valid && (leaving.point < ACQ_POINT_W'(REACH_MAX));
  assign leaving_body = leaving.valid && !leaving_head;
  assign head_pop = (head_count_q != '0) && head_d[0].closed && !leaving_body;
  assign head_kept = head_count_q - DISTANCE_W'(head_pop);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      for (int j = 0; j < REACH_MAX; j++) begin
        window_q[j] <= '0;
        head_q[j]   <= '0;
      end
      head_count_q <= '0;
      candidate_q  <= '0;
    end else begin
      window_q[0] <= incoming;
      for (int j = 1; j < REACH_MAX; j++) begin
        window_q[j] <= window_d[j-1];
      end

      for (int k = 0; k < REACH_MAX; k++) begin
        if (head_pop) begin
          head_q[k] <= (k + 1 < REACH_MAX) ? head_d[k+1] : '0;
        end else begin
          head_q[k] <= head_d[k];
        end
      end
      if (leaving_head) begin
        head_q[REACH_W'(head_kept)] <= leaving;
      end
      head_count_q <= head_kept + DISTANCE_W'(leaving_head);

      candidate_q  <= '0;
      if (leaving_body && !leaving.beaten) begin
        candidate_q <= '{
            valid: 1'b1,
            value: leaving.value,
            bin: leaving.bin,
            point: leaving.point
        };
      end else if (head_pop && !head_d[0].beaten) begin
        candidate_q <= '{
            valid: 1'b1,
            value: head_d[0].value,
            bin: head_d[0].bin,
            point: head_d[0].point
        };
      end

      if (clear_i) begin
        for (int j = 0; j < REACH_MAX; j++) begin
          window_q[j] <= '0;
          head_q[j]   <= '0;
        end
        head_count_q <= '0;
        candidate_q  <= '0;
      end
    end
  end

  // Keep the three strongest candidates, the lower bin and point first on a tie
  rank_t rank_q[3];
  logic [2:0] beats;

  always_comb begin
    for (int r = 0; r < 3; r++) begin
      beats[r] = candidate_q.valid && (!rank_q[r].valid || (candidate_q.value > rank_q[r].value) ||
                                       ((candidate_q.value == rank_q[r].value) &&
                                        ({candidate_q.bin, candidate_q.point} <
                                         {rank_q[r].bin, rank_q[r].point})));
    end
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      for (int r = 0; r < 3; r++) begin
        rank_q[r] <= '0;
      end
    end else if (clear_i) begin
      for (int r = 0; r < 3; r++) begin
        rank_q[r] <= '0;
      end
    end else if (beats[0]) begin
      rank_q[0] <= candidate_q;
      rank_q[1] <= rank_q[0];
      rank_q[2] <= rank_q[1];
    end else if (beats[1]) begin
      rank_q[1] <= candidate_q;
      rank_q[2] <= rank_q[1];
    end else if (beats[2]) begin
      rank_q[2] <= candidate_q;
    end
  end

  for (genvar r = 0; r < 3; r++) begin : gen_peak
    assign peaks_o[r].value = rank_q[r].value;
    assign peaks_o[r].code_point = rank_q[r].point;
    assign peaks_o[r].bin = rank_q[r].bin;
  end

  // Sum the last bin in two halves with a registered carry
  logic [NOISE_LOW_W-1:0] noise_low_q;
  logic [NOISE_HIGH_W-1:0] noise_high_q;
  logic noise_carry_q;
  logic [POWER_W-NOISE_LOW_W-1:0] noise_top_q;
  logic noise_pending_q;
  logic [NOISE_LOW_W:0] noise_low_sum;

  assign noise_low_sum = (NOISE_LOW_W + 1)'(noise_low_q) +
      (NOISE_LOW_W + 1)'(cell_q.value[NOISE_LOW_W-1:0]);

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      noise_low_q <= '0;
      noise_high_q <= '0;
      noise_carry_q <= 1'b0;
      noise_top_q <= '0;
      noise_pending_q <= 1'b0;
    end else if (clear_i) begin
      noise_low_q <= '0;
      noise_high_q <= '0;
      noise_carry_q <= 1'b0;
      noise_top_q <= '0;
      noise_pending_q <= 1'b0;
    end else begin
      noise_pending_q <= last_bin_q;
      if (last_bin_q) begin
        noise_low_q <= noise_low_sum[NOISE_LOW_W-1:0];
      end
      noise_carry_q <= last_bin_q && noise_low_sum[NOISE_LOW_W];
      noise_top_q   <= last_bin_q ? cell_q.value[POWER_W-1:NOISE_LOW_W] : '0;
      noise_high_q  <= noise_high_q + NOISE_HIGH_W'(noise_top_q) + NOISE_HIGH_W'(noise_carry_q);
    end
  end

  assign noise_o = {noise_high_q, noise_low_q[NOISE_LOW_W-1:ACQ_POINT_W]};

  // Report work still in the window, the head or the sums
  logic window_busy;

  always_comb begin
    window_busy = 1'b0;
    for (int j = 0; j < REACH_MAX; j++) begin
      window_busy = window_busy || window_q[j].valid;
    end
  end

  assign busy_o = cell_q.valid || window_busy || (head_count_q != '0) || candidate_q.valid ||
      noise_pending_q || noise_carry_q || (noise_top_q != '0);

  `AZ_ASSERT(head_fits, core_clk_i, core_rst_ni, 32'(head_count_q) <= REACH_MAX)

  `AZ_ASSERT(
      window_consecutive, core_clk_i, core_rst_ni,
      cell_q.valid && window_q[0].valid && (window_q[0].bin == cell_q.bin) |-> (window_q[0].point + 1'b1 == cell_q.point))

  `AZ_ASSERT(
      head_complete_at_tail, core_clk_i, core_rst_ni,
      tail_cell |-> (head_count_q == DISTANCE_W'(REACH_MAX)) && head_q[0].valid && (head_q[0].bin == cell_q.bin) && (head_q[0].point == '0))

  `AZ_COVER(head_wrap_beaten, core_clk_i, core_rst_ni, head_pop && head_d[0].beaten)

  `AZ_COVER(tie_on_value, core_clk_i, core_rst_ni,
            candidate_q.valid && rank_q[0].valid && (candidate_q.value == rank_q[0].value))

endmodule
