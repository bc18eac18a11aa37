// Weil and memory code windows

`include "az_assert.svh"

module az_weil_window
  import az_pkg::*;
  import az_codeng_pkg::*;
  import az_weil_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        req_valid_i,
    input  weil_req_t                   req_i,
    output logic                        req_ready_o,
    output logic                        rsp_valid_o,
    output weil_rsp_t                   rsp_o,
    input  logic                        rsp_ready_i,
    output logic                        rd_valid_o,
    output logic      [CODE_ADDR_W-1:0] rd_addr_o,
    input  logic      [CODE_WORD_W-1:0] rd_data_i
);

  localparam int unsigned SPAN_W = HALF_CHIPS;
  localparam int unsigned SPAN_COUNT_W = $clog2(SPAN_W + 1);
  localparam logic [SPAN_COUNT_W-1:0] FULL = SPAN_COUNT_W'(SPAN_W);
  localparam int unsigned LEVEL_W = $clog2(WEIL_CREDITS + 1);

  // Window geometry, worked out in four planning steps
  typedef struct packed {
    weil_ticket_t           ticket;
    logic                   weil;
    logic [CHIP_W-1:0]      length;
    logic [PRIME_W-1:0]     prime;
    logic [PRIME_W-1:0]     shift;
    logic [CODE_SLOT_W-1:0] slot;
    logic [6:0]             inserted;
    logic [CHIP_W-1:0]      start_a;
    logic [CHIP_W-1:0]      offset;
  } plan1_t;

  typedef struct packed {
    weil_ticket_t           ticket;
    logic                   weil;
    logic [CHIP_W-1:0]      length;
    logic [PRIME_W-1:0]     prime;
    logic [CODE_SLOT_W-1:0] slot;
    logic [6:0]             inserted;
    logic [CHIP_W-1:0]      start_a;
    logic [PRIME_W-1:0]     start_b;
    logic [CHIP_W-1:0]      tail_a;
    logic [CHIP_W-1:0]      run1;
    logic [2:0]             head_run;
    logic [2:0]             skip;
  } plan2_t;

  typedef struct packed {
    weil_ticket_t           ticket;
    logic                   weil;
    logic [CHIP_W-1:0]      period;
    logic [6:0]             inserted;
    logic [BIT_W-1:0]       offset_a;
    logic [BIT_W-1:0]       offset_b;
    logic [CHIP_W-1:0]      tail_a;
    logic [PRIME_W-1:0]     tail_b;
    logic [CHIP_W+1:0]      run1;
    logic [CHIP_W+1:0]      run2;
    logic [CHIP_W+1:0]      run3;
    logic [2:0]             head_run;
    logic [2:0]             skip;
    logic [CODE_ADDR_W-1:0] word_a;
    logic [CODE_ADDR_W-1:0] word_b;
    logic [CODE_ADDR_W-1:0] word_head;
  } plan3_t;

  // What the assembly needs, all counts clipped to the 32-chip span
  typedef struct packed {
    weil_ticket_t            ticket;
    logic                    weil;
    logic [BIT_W-1:0]        offset_a;
    logic [BIT_W-1:0]        offset_b;
    logic [SPAN_COUNT_W-1:0] tail_a;
    logic [SPAN_COUNT_W-1:0] tail_b;
    logic [SPAN_COUNT_W-1:0] period;
    logic [2:0]              head_run;
    logic [2:0]              skip;
    logic [SPAN_COUNT_W-1:0] run1;
    logic [SPAN_COUNT_W-1:0] run2;
    logic [SPAN_COUNT_W-1:0] run3;
    logic [6:0]              inserted;
  } shape_t;

  // Chips of a 32-bit span below a count, and shifts that empty at 32
  function automatic logic [SPAN_W-1:0] ones(logic [SPAN_COUNT_W-1:0] count);
    return (count >= FULL) ? '1 : ~({SPAN_W{1'b1}} << count);
  endfunction

  function automatic logic [SPAN_W-1:0] shl(logic [SPAN_W-1:0] value,
                                            logic [SPAN_COUNT_W:0] amount);
    return (amount >= (SPAN_COUNT_W + 1)'(SPAN_W)) ? '0 : value << amount;
  endfunction

  function automatic logic [SPAN_COUNT_W-1:0] clip(logic [CHIP_W+1:0] value);
    return (value >= (CHIP_W + 2)'(SPAN_W)) ? FULL : SPAN_COUNT_W'(value);
  endfunction

  // Request queue
  logic                           queue_valid;
  weil_req_t                      queue_req;
  logic                           queue_pop;
  // The queue levels are not needed, since the credits bound them
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [    LEVEL_W-1:0] unused_queue_level;
  logic         [    LEVEL_W-1:0] unused_response_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Planning pipeline
  logic                           p1_valid_q;
  plan1_t                         p1_q;
  logic                           p2_valid_q;
  plan2_t                         p2_q;
  logic                           p3_valid_q;
  plan3_t                         p3_q;
  logic                           p4_valid_q;
  shape_t                         p4_q;
  logic         [ READ_ROLES-1:0] p4_reads_q;
  logic         [CODE_ADDR_W-1:0] p4_addr_q             [READ_ROLES];
  logic                           p1_ready;
  logic                           p2_ready;
  logic                           p3_ready;
  logic                           p4_ready;

  // Read sequencer
  logic         [ READ_ROLES-1:0] seq_reads_q;
  logic         [CODE_ADDR_W-1:0] seq_addr_q            [READ_ROLES];
  shape_t                         seq_shape_q;
  logic         [ READ_ROLES-1:0] seq_pick;
  logic                           seq_last;
  logic                           seq_free;
  logic                           seq_load;
  read_role_e                     role;
  logic                           rd_valid_q;
  read_role_e                     role_q;
  logic         [CODE_WORD_W-1:0] words_q               [READ_ROLES];
  logic         [CODE_WORD_W-1:0] words                 [READ_ROLES];
  logic                           collect_valid_q;
  shape_t                         collect_q;

  // Assembly
  logic                           s1_valid_q;
  shape_t                         s1_shape_q;
  logic         [     SPAN_W-1:0] s1_tail_a_q;
  logic         [     SPAN_W-1:0] s1_tail_b_q;
  logic         [     SPAN_W-1:0] s1_head_q;
  logic                           s2_valid_q;
  // Synthesis drops the fields that the last steps no longer read
  /* verilator lint_off UNUSEDSIGNAL */
  shape_t                         s2_shape_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [     SPAN_W-1:0] s2_tail_a_q;
  logic         [     SPAN_W-1:0] s2_tail_b_q;
  logic         [     SPAN_W-1:0] s2_repeat_q;
  logic         [     SPAN_W-1:0] s2_inserted_q;
  logic         [     SPAN_W-1:0] s2_values_q;
  logic         [     SPAN_W-1:0] s2_segment_q          [         4];
  logic                           s3_valid_q;
  weil_ticket_t                   s3_ticket_q;
  logic         [            2:0] s3_head_run_q;
  logic         [     SPAN_W-1:0] s3_chips_q;
  logic         [     SPAN_W-1:0] s3_inserted_q;
  logic         [     SPAN_W-1:0] s3_values_q;
  logic         [     SPAN_W-1:0] s3_segment_q          [         4];
  logic                           s4_valid_q;
  weil_rsp_t                      s4_q;
  logic                           out_ready;

  // Queue the requests; the code engine's credits keep it from overflowing
  az_fifo #(
      .WIDTH($bits(weil_req_t)),
      .DEPTH(WEIL_CREDITS)
  ) u_requests (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_valid_i),
      .in_ready_o (req_ready_o),
      .in_data_i  (req_i),
      .out_valid_o(queue_valid),
      .out_ready_i(p1_ready),
      .out_data_o (queue_req),
      .level_o    (unused_queue_level)
  );

  assign queue_pop = queue_valid && p1_ready;

  // Move the planning steps together, each when the next one is free
  assign p4_ready  = !p4_valid_q || seq_load;
  assign p3_ready  = !p3_valid_q || p4_ready;
  assign p2_ready  = !p2_valid_q || p3_ready;
  assign p1_ready  = !p1_valid_q || p2_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else begin
      if (p1_ready) begin
        p1_valid_q <= queue_valid;
      end
      if (p2_ready) begin
        p2_valid_q <= p1_valid_q;
      end
      if (p3_ready) begin
        p3_valid_q <= p2_valid_q;
      end
      if (p4_ready) begin
        p4_valid_q <= p3_valid_q;
      end
    end
  end

  // Find the first Weil index of the window and the window's offset from the insertion
  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      logic [CHIP_W:0] from_insert;
      logic ahead;
      from_insert = {1'b0, queue_req.first_chip} - (CHIP_W + 1)'(queue_req.insert_index);
      ahead = from_insert[CHIP_W];
      p1_q.ticket <= queue_req.ticket;
      p1_q.weil <= queue_req.code_type == CODE_WEIL;
      p1_q.length <= queue_req.length;
      p1_q.prime <= queue_req.prime;
      p1_q.shift <= queue_req.shift;
      p1_q.slot <= queue_req.slot;
      p1_q.inserted <= queue_req.inserted;
      p1_q.offset <= ahead ? CHIP_W'(from_insert) + queue_req.length : CHIP_W'(from_insert);
      if (queue_req.code_type != CODE_WEIL || ahead) begin
        p1_q.start_a <= queue_req.first_chip;
      end else if (from_insert < (CHIP_W + 1)'(INSERT_CHIPS)) begin
        p1_q.start_a <= CHIP_W'(queue_req.insert_index);
      end else begin
        p1_q.start_a <= queue_req.first_chip - CHIP_W'(INSERT_CHIPS);
      end
    end
  end

  // Place the shifted term and the runs of inserted chips
  always_ff @(posedge clk_i) begin
    if (p1_valid_q && p2_ready) begin
      logic [PRIME_W:0] sum;
      logic short_offset;
      sum = (PRIME_W + 1)'(p1_q.start_a) + (PRIME_W + 1)'(p1_q.shift);
      short_offset = p1_q.weil && p1_q.offset < CHIP_W'(INSERT_CHIPS);
      p2_q.ticket <= p1_q.ticket;
      p2_q.weil <= p1_q.weil;
      p2_q.length <= p1_q.length;
      p2_q.prime <= p1_q.prime;
      p2_q.slot <= p1_q.slot;
      p2_q.inserted <= p1_q.inserted;
      p2_q.start_a <= p1_q.start_a;
      p2_q.start_b <= (sum >= (PRIME_W + 1)'(p1_q.prime)) ? PRIME_W'(sum - (PRIME_W + 1)'(p1_q.prime))
          : PRIME_W'(sum);
      p2_q.tail_a <= (p1_q.weil ? CHIP_W'(p1_q.prime) : p1_q.length) - p1_q.start_a;
      p2_q.run1 <= p1_q.length - p1_q.offset;
      p2_q.head_run <= short_offset ? 3'(CHIP_W'(INSERT_CHIPS) - p1_q.offset) : 3'd0;
      p2_q.skip <= short_offset ? 3'(p1_q.offset) : 3'd0;
    end
  end

  // Address the first word of each span and the table's first word
  always_ff @(posedge clk_i) begin
    if (p2_valid_q && p3_ready) begin
      logic [CODE_ADDR_W-1:0] base;
      base = {p2_q.slot, {SLOT_WORD_W{1'b0}}};
      p3_q.ticket <= p2_q.ticket;
      p3_q.weil <= p2_q.weil;
      p3_q.period <= p2_q.weil ? CHIP_W'(p2_q.prime) : p2_q.length;
      p3_q.inserted <= p2_q.inserted;
      p3_q.offset_a <= p2_q.start_a[BIT_W-1:0];
      p3_q.offset_b <= p2_q.start_b[BIT_W-1:0];
      p3_q.tail_a <= p2_q.tail_a;
      p3_q.tail_b <= p2_q.prime - p2_q.start_b;
      p3_q.run1 <= (CHIP_W + 2)'(p2_q.run1);
      p3_q.run2 <= (CHIP_W + 2)'(p2_q.run1) + (CHIP_W + 2)'(p2_q.length);
      p3_q.run3 <= (CHIP_W + 2)'(p2_q.run1) + (CHIP_W + 2)'({p2_q.length, 1'b0});
      p3_q.head_run <= p2_q.head_run;
      p3_q.skip <= p2_q.skip;
      p3_q.word_a <= base + CODE_ADDR_W'(p2_q.start_a >> BIT_W);
      p3_q.word_b <= base + CODE_ADDR_W'(p2_q.start_b >> BIT_W);
      p3_q.word_head <= base;
    end
  end

  // Choose the words to read: a span's second word only when its tail crosses into it, and the
  // table's first word only when a tail ends ahead 32 chips
  always_ff @(posedge clk_i) begin
    if (p3_valid_q && p4_ready) begin
      logic [SPAN_COUNT_W-1:0] tail_a;
      logic [SPAN_COUNT_W-1:0] tail_b;
      logic cross_a;
      logic cross_b;
      tail_a  = clip((CHIP_W + 2)'(p3_q.tail_a));
      tail_b  = clip((CHIP_W + 2)'(p3_q.tail_b));
      cross_a = 32'(p3_q.offset_a) + 32'(tail_a) > CODE_WORD_W;
      cross_b = 32'(p3_q.offset_b) + 32'(tail_b) > CODE_WORD_W;
      p4_q.ticket <= p3_q.ticket;
      p4_q.weil <= p3_q.weil;
      p4_q.offset_a <= p3_q.offset_a;
      p4_q.offset_b <= p3_q.offset_b;
      p4_q.tail_a <= tail_a;
      p4_q.tail_b <= tail_b;
      p4_q.period <= clip((CHIP_W + 2)'(p3_q.period));
      p4_q.head_run <= p3_q.weil ? p3_q.head_run : 3'd0;
      p4_q.skip <= p3_q.skip;
      p4_q.run1 <= p3_q.weil ? clip(p3_q.run1) : FULL;
      p4_q.run2 <= p3_q.weil ? clip(p3_q.run2) : FULL;
      p4_q.run3 <= p3_q.weil ? clip(p3_q.run3) : FULL;
      p4_q.inserted <= p3_q.inserted;
      p4_reads_q[ROLE_A0] <= 1'b1;
      p4_reads_q[ROLE_A1] <= cross_a;
      p4_reads_q[ROLE_B0] <= p3_q.weil;
      p4_reads_q[ROLE_B1] <= p3_q.weil && cross_b;
      p4_reads_q[ROLE_HEAD] <= tail_a != FULL || (p3_q.weil && tail_b != FULL);
      p4_addr_q[ROLE_A0] <= p3_q.word_a;
      p4_addr_q[ROLE_A1] <= p3_q.word_a + CODE_ADDR_W'(1);
      p4_addr_q[ROLE_B0] <= p3_q.word_b;
      p4_addr_q[ROLE_B1] <= p3_q.word_b + CODE_ADDR_W'(1);
      p4_addr_q[ROLE_HEAD] <= p3_q.word_head;
    end
  end

  // Read one word a cycle, lowest role first, and take the next window with the last read
  always_comb begin
    seq_pick = '0;
    role = ROLE_A0;
    for (int r = READ_ROLES - 1; r >= 0; r--) begin
      if (seq_reads_q[r]) begin
        seq_pick = READ_ROLES'(1) << r;
        role = read_role_e'(r);
      end
    end
  end

  assign seq_last   = seq_reads_q != '0 && (seq_reads_q & ~seq_pick) == '0;
  assign seq_free   = seq_reads_q == '0 || seq_last;
  assign seq_load   = p4_valid_q && seq_free;
  assign rd_valid_o = seq_reads_q != '0;

  // Select the address by the one-hot pick, so that no read can pass the end of the array
  always_comb begin
    rd_addr_o = '0;
    for (int r = 0; r < READ_ROLES; r++) begin
      if (seq_pick[r]) begin
        rd_addr_o = seq_addr_q[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_reads_q     <= '0;
      rd_valid_q      <= 1'b0;
      collect_valid_q <= 1'b0;
    end else begin
      seq_reads_q     <= seq_load ? p4_reads_q : seq_reads_q & ~seq_pick;
      rd_valid_q      <= rd_valid_o;
      collect_valid_q <= seq_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_load) begin
      seq_shape_q <= p4_q;
      seq_addr_q  <= p4_addr_q;
    end
    if (seq_last) begin
      collect_q <= seq_shape_q;
    end
    role_q <= role;
    if (rd_valid_q) begin
      words_q[role_q] <= rd_data_i;
    end
  end

  // Take each word as it returns, the last one straight from the RAM
  always_comb begin
    for (int r = 0; r < READ_ROLES; r++) begin
      words[r] = (rd_valid_q && 32'(role_q) == r) ? rd_data_i : words_q[r];
    end
  end

  // Shift each span's first chip down to bit 0 and cut the table's first word to one period
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= collect_valid_q;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (collect_valid_q) begin
      s1_shape_q  <= collect_q;
      s1_tail_a_q <= SPAN_W'({words[ROLE_A1], words[ROLE_A0]} >> collect_q.offset_a);
      s1_tail_b_q <= SPAN_W'({words[ROLE_B1], words[ROLE_B0]} >> collect_q.offset_b);
      s1_head_q   <= words[ROLE_HEAD][SPAN_W-1:0] & ones(collect_q.period);
    end
  end

  // Repeat a period shorter than the span by doubling, and lay out the inserted chips: a run
  // cut by the window start, then whole runs every code length
  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      logic [SPAN_W-1:0] repeated;
      logic [SPAN_COUNT_W:0] step;
      logic [SPAN_W-1:0] pattern;
      logic [SPAN_W-1:0] values;
      logic [SPAN_W-1:0] first_values;
      logic [SPAN_W-1:0] below_run1;
      logic [SPAN_W-1:0] below_run2;
      logic [SPAN_W-1:0] below_run3;
      repeated = s1_head_q;
      step = (SPAN_COUNT_W + 1)'(s1_shape_q.period);
      for (int d = 0; d < 4; d++) begin
        repeated = repeated | shl(repeated, step);
        step = (step >= (SPAN_COUNT_W + 1)'(SPAN_W)) ? (SPAN_COUNT_W + 1)'(SPAN_W) : step << 1;
      end
      for (int j = 0; j < INSERT_CHIPS; j++) begin
        values[j] = s1_shape_q.inserted[INSERT_CHIPS-1-j];
      end
      values[SPAN_W-1:INSERT_CHIPS] = '0;
      pattern = SPAN_W'(7'h7F);
      first_values = (values >> s1_shape_q.skip) & ones(SPAN_COUNT_W'(s1_shape_q.head_run));
      below_run1 = ones(s1_shape_q.run1);
      below_run2 = ones(s1_shape_q.run2);
      below_run3 = ones(s1_shape_q.run3);
      s2_shape_q <= s1_shape_q;
      s2_tail_a_q <= s1_tail_a_q;
      s2_tail_b_q <= s1_tail_b_q;
      s2_repeat_q <= repeated;
      s2_inserted_q <= ones(
          SPAN_COUNT_W'(s1_shape_q.head_run)
      ) | shl(
          pattern, (SPAN_COUNT_W + 1)'(s1_shape_q.run1)
      ) | shl(
          pattern, (SPAN_COUNT_W + 1)'(s1_shape_q.run2)
      ) | shl(
          pattern, (SPAN_COUNT_W + 1)'(s1_shape_q.run3)
      );
      s2_values_q <= first_values | shl(
          values, (SPAN_COUNT_W + 1)'(s1_shape_q.run1)
      ) | shl(
          values, (SPAN_COUNT_W + 1)'(s1_shape_q.run2)
      ) | shl(
          values, (SPAN_COUNT_W + 1)'(s1_shape_q.run3)
      );
      s2_segment_q[0] <= below_run1;
      s2_segment_q[1] <= below_run2 & ~below_run1;
      s2_segment_q[2] <= below_run3 & ~below_run2;
      s2_segment_q[3] <= ~below_run3;
    end
  end

  // Join each tail with the repeated table start, and XOR the two terms of a Weil code
  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      logic [SPAN_W-1:0] span_a;
      logic [SPAN_W-1:0] span_b;
      span_a = (s2_tail_a_q & ones(s2_shape_q.tail_a)) |
          shl(s2_repeat_q, (SPAN_COUNT_W + 1)'(s2_shape_q.tail_a));
      span_b = (s2_tail_b_q & ones(s2_shape_q.tail_b)) |
          shl(s2_repeat_q, (SPAN_COUNT_W + 1)'(s2_shape_q.tail_b));
      s3_ticket_q <= s2_shape_q.ticket;
      s3_head_run_q <= s2_shape_q.head_run;
      s3_chips_q <= s2_shape_q.weil ? span_a ^ span_b : span_a;
      s3_inserted_q <= s2_inserted_q;
      s3_values_q <= s2_values_q;
      s3_segment_q <= s2_segment_q;
    end
  end

  // Spread the code chips around the inserted runs, each segment moved up by the runs ahead it
  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      logic [SPAN_W-1:0] spread;
      logic [SPAN_COUNT_W:0] moved;
      spread = '0;
      moved  = (SPAN_COUNT_W + 1)'(s3_head_run_q);
      for (int g = 0; g < 4; g++) begin
        spread = spread | (shl(s3_chips_q, moved) & s3_segment_q[g]);
        moved  = moved + (SPAN_COUNT_W + 1)'(INSERT_CHIPS);
      end
      s4_q.ticket <= s3_ticket_q;
      s4_q.chips  <= (spread & ~s3_inserted_q) | (s3_values_q & s3_inserted_q);
    end
  end

  // Hold finished windows until the code engine takes them
  az_fifo #(
      .WIDTH($bits(weil_rsp_t)),
      .DEPTH(WEIL_CREDITS)
  ) u_responses (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s4_valid_q),
      .in_ready_o (out_ready),
      .in_data_i  (s4_q),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (rsp_o),
      .level_o    (unused_response_level)
  );

  `AZ_ASSERT(response_room, clk_i, rst_ni, s4_valid_q |-> out_ready)

  `AZ_ASSERT(request_room, clk_i, rst_ni, req_valid_i |-> req_ready_o)

  `AZ_ASSERT(chip_in_code, clk_i, rst_ni,
             req_valid_i |-> req_i.first_chip < req_i.length && req_i.length >= 2)

  `AZ_ASSERT(
      weil_fields_in_range, clk_i, rst_ni,
      req_valid_i && req_i.code_type == CODE_WEIL |-> req_i.prime >= PRIME_W'(7) && req_i.shift < req_i.prime && req_i.insert_index < req_i.prime && req_i.length == CHIP_W'(req_i.prime) + CHIP_W'(INSERT_CHIPS))

  `AZ_ASSERT(at_most_five_reads, clk_i, rst_ni, seq_load |-> $countones(p4_reads_q) <= 5)

  `AZ_COVER(legendre_wrap, clk_i, rst_ni, seq_load && p4_q.weil && p4_q.tail_a != FULL)

  `AZ_COVER(shifted_wrap, clk_i, rst_ni, seq_load && p4_q.weil && p4_q.tail_b != FULL)

  `AZ_COVER(insertion_in_window, clk_i, rst_ni, seq_load && p4_q.weil && p4_q.run1 != FULL)

  `AZ_COVER(window_from_insertion, clk_i, rst_ni, seq_load && p4_q.head_run != '0)

  `AZ_COVER(five_reads, clk_i, rst_ni, seq_load && $countones(p4_reads_q) == 5)

endmodule
