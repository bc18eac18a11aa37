// Time-shared loop engine

`include "az_assert.svh"

module az_loop
  import az_pkg::*;
  import az_loop_pkg::*;
(
    input logic core_clk_i,
    input logic core_rst_ni,

    input  logic      cmd_valid_i,
    input  loop_cmd_t cmd_i,
    output logic      cmd_ready_o,

    input  logic  dump_valid_i,
    // The loops use the early, prompt and late sums and the record's identity
    /* verilator lint_off UNUSEDSIGNAL */
    input  dump_t dump_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  dump_ready_o,

    output logic        rate_valid_o,
    output rate_write_t rate_o,
    input  logic        rate_ready_i,

    output logic [NUM_CHANNELS-1:0]            phase_lock_o,
    output logic [NUM_CHANNELS-1:0]            code_lock_o,
    output logic [NUM_CHANNELS-1:0][CN0_W-1:0] cn0_o,
    output logic                               input_lost_o,

    output logic   ev_valid_o,
    output event_t ev_o,
    input  logic   ev_ready_i
);

  localparam int unsigned SETTINGS_DEPTH = SETTINGS_BANKS * NUM_CHANNELS;
  localparam int unsigned SETTINGS_ADDR_W = $clog2(SETTINGS_DEPTH);
  localparam int unsigned CHANNEL_ADDR_W = $clog2(NUM_CHANNELS);
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned RATE_LEVEL_W = $clog2(RATE_DEPTH + 1);

  typedef enum logic [1:0] {
    OP_PROMPT = 2'd0,
    OP_EARLY  = 2'd1,
    OP_LATE   = 2'd2,
    OP_DIVIDE = 2'd3
  } cordic_op_e;

  function automatic logic [SETTINGS_ADDR_W-1:0] settings_address(logic [1:0] bank,
                                                                  logic [CHANNEL_W-1:0] channel);
    logic [SETTINGS_ADDR_W-1:0] base;
    case (bank)
      2'd1: base = SETTINGS_ADDR_W'(NUM_CHANNELS);
      2'd2: base = SETTINGS_ADDR_W'(2 * NUM_CHANNELS);
      default: base = '0;
    endcase
    return base + SETTINGS_ADDR_W'(channel);
  endfunction

  function automatic logic signed [CORDIC_W-1:0] cordic_input(logic signed [ACC_W-1:0] value);
    return CORDIC_W'(value) <<< 4;
  endfunction

  logic running_q;
  logic [SLOT-1:0] slot_phase;

  // Input queue
  loop_entry_t queue_in;
  loop_entry_t queue_out;
  logic queue_in_ready;
  logic queue_out_valid;
  logic queue_take;
  logic [QUEUE_LEVEL_W-1:0] queue_level;
  logic lost_q;

  // Issue
  logic cmd_take;
  logic issue;
  loop_token_t issue_token;
  logic [CREDIT_W-1:0] credits;
  logic credit_return;
  logic rate_pop;

  // Pipeline
  logic token_valid_q[1:AT_RATE];
  loop_token_t token_q[1:AT_RATE];
  loop_entry_t entry_q[1:3];
  logic cmd_loop_enable_q;
  logic cmd_settings_bind_q;
  logic cmd_carrier_set_q;
  logic cmd_code_set_q;
  loop_settings_t cmd_settings_q;
  logic [TAG_W-1:0] tag_q;
  logic [PHASE_W-1:0] start_carrier_q[1:AT_FILTER_READ];
  logic [PHASE_W-1:0] start_code_q[1:AT_FILTER_READ];
  logic [COUNT_W-1:0] count_q[1:AT_LOCK];
  logic [NUM_CHANNELS-1:0] active_q;
  loop_control_t control_read;
  loop_control_t control_next;
  loop_control_t control_q;
  loop_control_t control_write_q[AT_LOCK+1:AT_CONTROL_WRITE];
  logic promote;
  logic promote_q;
  logic [LENGTH_W-1:0] length_q;
  logic length_valid_q;
  logic [1:0] staged_bank;
  logic prompt_zero_q[1:AT_FILTER];
  logic enable_now;
  logic channel_active;
  logic [TAG_W-1:0] tag_distance;
  logic [TAG_W-1:0] reseed_distance;
  logic reseed_now;
  logic reseed_later;
  logic process_now;

  // Memories
  logic control_enable;
  logic control_write;
  logic [CHANNEL_ADDR_W-1:0] control_address;
  logic settings_enable;
  logic settings_write;
  logic [SETTINGS_ADDR_W-1:0] settings_address_now;
  loop_settings_t settings_read;
  loop_settings_t settings_wdata;
  logic filter_enable;
  logic filter_write;
  logic [CHANNEL_ADDR_W-1:0] filter_address;
  loop_filter_t filter_wdata;
  loop_filter_t filter_read;
  loop_filter_t filter_state_q[AT_FILTER_READ+2:AT_FILTER];
  loop_filter_t filter_seeded;
  logic seed_fetch_valid;
  logic seed_read_valid;
  logic seed_store_valid;
  logic last_computed;
  loop_rates_t command_rates;
  loop_rates_t computed_rates;

  // CORDIC
  logic cordic_valid;
  logic cordic_linear;
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  cordic_op_e cordic_op;
  logic cordic_out_valid;
  logic [1:0] cordic_out_tag;
  logic signed [CORDIC_W-1:0] cordic_out_x;
  logic signed [ANGLE_W-1:0] cordic_out_z;
  logic signed [CORDIC_W-1:0] early_magnitude_q;
  logic signed [CORDIC_W-1:0] divide_x_q;
  logic signed [CORDIC_W-1:0] divide_y_q;
  logic divide_zero_q[AT_DIVIDE:AT_CODE_ERROR];
  logic signed [CORDIC_W-1:0] late_half;
  logic signed [CORDIC_W-1:0] early_half;

  // Monitor
  logic monitor_valid;
  logic monitor_last;
  loop_control_t monitor_control;
  loop_control_t monitor_in;
  loop_lock_t monitor_lock;
  logic unused_event_ready;
  logic unused_levels;

  // Filter
  loop_filter_t filter_out;
  logic [PHASE_W-1:0] rate_carrier;
  logic [PHASE_W-1:0] rate_code;
  rate_write_t rate_in;
  logic rate_in_valid;
  logic rate_in_ready;
  logic [RATE_LEVEL_W-1:0] rate_level;

  // Accept dumps from the first cycle after reset
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign dump_ready_o            = running_q;

  // Queue every dump and count the ones that find it full
  assign queue_in.channel        = dump_i.channel;
  assign queue_in.gen            = dump_i.gen;
  assign queue_in.tag            = dump_i.tag;
  assign queue_in.short_dump     = dump_i.flags.short_dump;
  assign queue_in.boundary_count = dump_i.boundary_count;
  assign queue_in.early          = dump_i.sums[TAP_EARLY];
  assign queue_in.prompt         = dump_i.sums[TAP_PROMPT];
  assign queue_in.late           = dump_i.sums[TAP_LATE];

  az_fifo_ram #(
      .WIDTH($bits(loop_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (dump_valid_i && running_q),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_out_valid),
      .out_ready_i(queue_take),
      .out_data_o (queue_out),
      .level_o    (queue_level)
  );

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      lost_q <= 1'b0;
    end else begin
      lost_q <= dump_valid_i && running_q && !queue_in_ready;
    end
  end

  assign input_lost_o = lost_q;

  // Issue one job per slot, operations first
  assign rate_pop = rate_valid_o && rate_ready_i;
  assign credit_return = token_valid_q[AT_RATE] && token_q[AT_RATE].kind == JOB_DUMP &&
      !rate_in_valid;

  az_loop_issue u_issue (
      .clk_i          (core_clk_i),
      .rst_ni         (core_rst_ni),
      .running_i      (running_q),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_channel_i  (cmd_i.channel),
      .cmd_gen_i      (cmd_i.gen),
      .cmd_op_i       (cmd_i.op),
      .queue_valid_i  (queue_out_valid),
      .queue_channel_i(queue_out.channel),
      .queue_gen_i    (queue_out.gen),
      .rate_pop_i     (rate_pop),
      .credit_return_i(credit_return),
      .phase_o        (slot_phase),
      .cmd_take_o     (cmd_take),
      .queue_take_o   (queue_take),
      .issue_o        (issue),
      .token_o        (issue_token),
      .credits_o      (credits)
  );

  assign cmd_ready_o = cmd_take;

  // Carry the job down the pipeline
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      token_valid_q[1] <= 1'b0;
    end else begin
      token_valid_q[1] <= issue;
    end
  end

  always_ff @(posedge core_clk_i) begin
    token_q[1] <= issue_token;
    entry_q[1] <= queue_out;
    cmd_loop_enable_q <= cmd_i.loop_enable;
    cmd_settings_bind_q <= cmd_i.settings_bind;
    cmd_carrier_set_q <= cmd_i.carrier_set;
    cmd_code_set_q <= cmd_i.code_set;
    cmd_settings_q <= cmd_i.settings;
    tag_q <= cmd_take ? cmd_i.tag : queue_out.tag;
    start_carrier_q[1] <= cmd_i.carrier_rate;
    start_code_q[1] <= cmd_i.code_rate;
    count_q[1] <= queue_out.boundary_count;
    prompt_zero_q[1] <= queue_out.prompt.i == '0 && queue_out.prompt.q == '0;
  end

  for (genvar s = 2; s <= AT_RATE; s++) begin : gen_token
    always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
      if (!core_rst_ni) begin
        token_valid_q[s] <= 1'b0;
      end else begin
        token_valid_q[s] <= token_valid_q[s-1];
      end
    end

    if (s != AT_SETTINGS + 1 && s != AT_MONITOR + 1) begin : gen_plain
      always_ff @(posedge core_clk_i) begin
        token_q[s] <= token_q[s-1];
      end
    end
  end

  for (genvar s = 2; s <= 3; s++) begin : gen_entry
    always_ff @(posedge core_clk_i) begin
      entry_q[s] <= entry_q[s-1];
    end
  end

  for (genvar s = 2; s <= AT_FILTER_READ; s++) begin : gen_start_rates
    always_ff @(posedge core_clk_i) begin
      start_carrier_q[s] <= start_carrier_q[s-1];
      start_code_q[s]    <= start_code_q[s-1];
    end
  end

  for (genvar s = 2; s <= AT_LOCK; s++) begin : gen_count
    always_ff @(posedge core_clk_i) begin
      count_q[s] <= count_q[s-1];
    end
  end

  for (genvar s = 2; s <= AT_FILTER; s++) begin : gen_prompt_zero
    always_ff @(posedge core_clk_i) begin
      prompt_zero_q[s] <= prompt_zero_q[s-1];
    end
  end

  // Read the channel's control record at issue
  assign control_write   = token_valid_q[AT_CONTROL_WRITE] && token_q[AT_CONTROL_WRITE].match;
  assign control_enable  = issue || control_write;
  assign control_address = control_write ? token_q[AT_CONTROL_WRITE].channel : issue_token.channel;

  az_ram_1p #(
      .WIDTH($bits(loop_control_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_control (
      .clk_i  (core_clk_i),
      .en_i   (control_enable),
      .we_i   (control_write),
      .addr_i (control_address),
      .wdata_i(control_write_q[AT_CONTROL_WRITE]),
      .rdata_o(control_read)
  );

  // Apply the operation or the tag rule to the control record
  assign channel_active = token_q[1].channel < CHANNEL_W'(NUM_CHANNELS) &&
      active_q[token_q[1].channel];
  assign staged_bank = 2'd3 - control_read.active_bank - control_read.bound_bank;
  assign tag_distance = tag_q - control_read.bound_tag;
  assign promote = control_read.bound_valid && !tag_distance[TAG_W-1];
  assign reseed_distance = tag_q - control_read.reseed_tag;
  assign reseed_now = control_read.reseed_valid && !reseed_distance[TAG_W-1];
  assign reseed_later = control_read.reseed_valid && reseed_distance[TAG_W-1];

  always_comb begin
    control_next = control_read;
    case (token_q[1].kind)
      JOB_START: begin
        control_next = '0;
        control_next.gen = token_q[1].gen;
        control_next.loop_enable = cmd_loop_enable_q;
        control_next.bound_bank = 2'd1;
      end
      JOB_STAGE: begin
        control_next.staged_valid = 1'b1;
      end
      JOB_BIND: begin
        if (cmd_settings_bind_q && control_read.staged_valid) begin
          control_next.bound_bank = staged_bank;
          control_next.bound_valid = 1'b1;
          control_next.bound_tag = tag_q;
          control_next.staged_valid = 1'b0;
        end

        // Add the commanded rates to a waiting reseed
        if (cmd_carrier_set_q || cmd_code_set_q) begin
          control_next.reseed_valid = 1'b1;
          control_next.reseed_tag = tag_q;
          control_next.reseed_carrier = cmd_carrier_set_q ||
              (control_read.reseed_valid && control_read.reseed_carrier);
          control_next.reseed_code = cmd_code_set_q ||
              (control_read.reseed_valid && control_read.reseed_code);
        end
      end
      JOB_DUMP: begin
        if (promote) begin
          control_next.active_bank  = control_read.bound_bank;
          control_next.bound_bank   = control_read.active_bank;
          control_next.bound_valid  = 1'b0;
          control_next.has_settings = 1'b1;
        end
        if (reseed_now) begin
          control_next.reseed_valid = 1'b0;
        end
        control_next.previous_valid = 1'b1;
        control_next.previous_count = entry_q[1].boundary_count[LENGTH_W-1:0];
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge core_clk_i) begin
    token_q[2].kind <= token_q[1].kind;
    token_q[2].channel <= token_q[1].channel;
    token_q[2].gen <= token_q[1].gen;
    token_q[2].match       <= token_q[1].kind == JOB_START || (channel_active &&
        control_read.gen == token_q[1].gen);
    token_q[2].process <= 1'b0;
    token_q[2].pilot <= 1'b0;
    token_q[2].fll <= 1'b0;
    token_q[2].third_order <= 1'b0;
    token_q[2].bank <= control_next.active_bank;
    token_q[2].quiet <= token_q[1].kind == JOB_DUMP && reseed_later;
    if (token_q[1].kind == JOB_BIND) begin
      token_q[2].reseed <= cmd_carrier_set_q || cmd_code_set_q;
      token_q[2].reseed_carrier <= cmd_carrier_set_q;
      token_q[2].reseed_code <= cmd_code_set_q;
    end else begin
      token_q[2].reseed <= token_q[1].kind == JOB_DUMP && reseed_now;
      token_q[2].reseed_carrier <= control_read.reseed_carrier;
      token_q[2].reseed_code <= control_read.reseed_code;
    end
    control_q <= control_next;
    promote_q <= token_q[1].kind == JOB_DUMP && promote;
    length_q <= entry_q[1].boundary_count[LENGTH_W-1:0] - control_read.previous_count;
    length_valid_q <= control_read.previous_valid;
  end

  // Stage settings or read the active set
  always_comb begin
    settings_enable = 1'b0;
    settings_write = 1'b0;
    settings_address_now = settings_address(control_next.active_bank, token_q[1].channel);
    settings_wdata = cmd_settings_q;
    if (token_valid_q[AT_SETTINGS]) begin
      if (token_q[1].kind == JOB_STAGE) begin
        settings_enable = channel_active && control_read.gen == token_q[1].gen;
        settings_write = 1'b1;
        settings_address_now = settings_address(staged_bank, token_q[1].channel);
      end else if (token_q[1].kind == JOB_DUMP) begin
        settings_enable = 1'b1;
      end
    end
    if (token_valid_q[AT_SETTINGS_AGAIN] && token_q[AT_SETTINGS_AGAIN].process) begin
      settings_enable = 1'b1;
      settings_write = 1'b0;
      settings_address_now =
          settings_address(token_q[AT_SETTINGS_AGAIN].bank, token_q[AT_SETTINGS_AGAIN].channel);
    end
  end

  az_ram_1p #(
      .WIDTH($bits(loop_settings_t)),
      .DEPTH(SETTINGS_DEPTH)
  ) u_settings (
      .clk_i  (core_clk_i),
      .en_i   (settings_enable),
      .we_i   (settings_write),
      .addr_i (settings_address_now),
      .wdata_i(settings_wdata),
      .rdata_o(settings_read)
  );

  // Decide whether the dump runs the loop
  assign enable_now = promote_q ? settings_read.enable : control_q.loop_enable;
  assign process_now = token_q[AT_MONITOR].kind == JOB_DUMP && token_q[AT_MONITOR].match &&
      enable_now && control_q.has_settings && !entry_q[2].short_dump;

  always_ff @(posedge core_clk_i) begin
    token_q[3].kind           <= token_q[2].kind;
    token_q[3].channel        <= token_q[2].channel;
    token_q[3].gen            <= token_q[2].gen;
    token_q[3].match          <= token_q[2].match;
    token_q[3].process        <= process_now;
    token_q[3].pilot          <= settings_read.pilot;
    token_q[3].fll            <= settings_read.fll;
    token_q[3].third_order    <= settings_read.third_order;
    token_q[3].bank           <= token_q[2].bank;
    token_q[3].reseed         <= token_q[2].reseed;
    token_q[3].reseed_carrier <= token_q[2].reseed_carrier;
    token_q[3].reseed_code    <= token_q[2].reseed_code;
    token_q[3].quiet          <= token_q[2].quiet;
  end

  always_comb begin
    monitor_in = control_q;
    monitor_in.loop_enable = enable_now;
  end

  az_loop_monitor u_monitor (
      .clk_i               (core_clk_i),
      .rst_ni              (core_rst_ni),
      .in_valid_i          (token_valid_q[AT_MONITOR]),
      .in_process_i        (process_now),
      .in_control_i        (monitor_in),
      .in_pilot_i          (settings_read.pilot),
      .in_window_i         (settings_read.cn0_window),
      .in_phase_threshold_i(settings_read.phase_lock_threshold),
      .in_code_threshold_i (settings_read.code_lock_threshold),
      .in_i_i              (entry_q[2].prompt.i),
      .in_q_i              (entry_q[2].prompt.q),
      .in_length_i         (length_q),
      .in_length_valid_i   (length_valid_q),
      .out_valid_o         (monitor_valid),
      .out_last_o          (monitor_last),
      .out_control_o       (monitor_control),
      .out_lock_o          (monitor_lock)
  );

  // Publish lock and C/N0 at the end of a window
  az_loop_lock u_lock (
      .clk_i       (core_clk_i),
      .rst_ni      (core_rst_ni),
      .in_valid_i  (token_valid_q[AT_LOCK] && token_q[AT_LOCK].match),
      .in_clear_i  (token_q[AT_LOCK].kind == JOB_START || token_q[AT_LOCK].kind == JOB_STOP),
      .in_last_i   (monitor_last),
      .in_channel_i(token_q[AT_LOCK].channel),
      .in_gen_i    (token_q[AT_LOCK].gen),
      .in_count_i  (count_q[AT_LOCK]),
      .in_lock_i   (monitor_lock),
      .phase_lock_o(phase_lock_o),
      .code_lock_o (code_lock_o),
      .cn0_o       (cn0_o),
      .ev_valid_o  (ev_valid_o),
      .ev_o        (ev_o)
  );

  // Lock events never wait, and the event merge counts a refused one as lost
  assign unused_event_ready = ev_ready_i;
  assign unused_levels      = ^{queue_level, slot_phase[0]};

  // Write the control record back
  always_ff @(posedge core_clk_i) begin
    control_write_q[AT_LOCK+1] <= monitor_control;
    for (int unsigned s = AT_LOCK + 2; s <= AT_CONTROL_WRITE; s++) begin
      control_write_q[s] <= control_write_q[s-1];
    end
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      active_q <= '0;
    end else if (control_write) begin
      if (token_q[AT_CONTROL_WRITE].kind == JOB_START) begin
        active_q[token_q[AT_CONTROL_WRITE].channel] <= 1'b1;
      end else if (token_q[AT_CONTROL_WRITE].kind == JOB_STOP) begin
        active_q[token_q[AT_CONTROL_WRITE].channel] <= 1'b0;
      end
    end
  end

  // Read the filter state, or set it up at START
  always_comb begin
    filter_enable = 1'b0;
    filter_write = 1'b0;
    filter_address = token_q[AT_FILTER_READ].channel;
    filter_wdata = '0;
    filter_wdata.v = STATE_W'($signed(start_carrier_q[AT_FILTER_READ])) <<< 16;
    filter_wdata.carrier_start = start_carrier_q[AT_FILTER_READ];
    filter_wdata.code_start = start_code_q[AT_FILTER_READ];
    if (token_valid_q[AT_FILTER_READ] && token_q[AT_FILTER_READ].match) begin
      if (token_q[AT_FILTER_READ].kind == JOB_START) begin
        filter_enable = 1'b1;
        filter_write  = 1'b1;
      end else if (token_q[AT_FILTER_READ].kind == JOB_DUMP) begin
        filter_enable = 1'b1;
      end
    end
    if (token_valid_q[AT_FILTER_WRITE] && token_q[AT_FILTER_WRITE].match &&
        token_q[AT_FILTER_WRITE].kind == JOB_DUMP) begin
      filter_enable  = 1'b1;
      filter_write   = 1'b1;
      filter_address = token_q[AT_FILTER_WRITE].channel;
      filter_wdata   = filter_out;
    end
  end

  az_ram_1p #(
      .WIDTH($bits(loop_filter_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_filter_state (
      .clk_i  (core_clk_i),
      .en_i   (filter_enable),
      .we_i   (filter_write),
      .addr_i (filter_address),
      .wdata_i(filter_wdata),
      .rdata_o(filter_read)
  );

  // Reseed the filter from the commanded or last rates
  assign seed_fetch_valid = token_valid_q[AT_FILTER_READ-1] && token_q[AT_FILTER_READ-1].match;
  assign seed_read_valid = token_valid_q[AT_FILTER_READ] && token_q[AT_FILTER_READ].match;
  assign seed_store_valid = token_valid_q[AT_SEED_WRITE] && token_q[AT_SEED_WRITE].match;
  assign last_computed = token_valid_q[AT_RATE] && token_q[AT_RATE].process;
  assign command_rates.carrier = start_carrier_q[AT_FILTER_READ];
  assign command_rates.code = start_code_q[AT_FILTER_READ];
  assign computed_rates.carrier = rate_carrier;
  assign computed_rates.code = rate_code;

  az_loop_seed u_seed (
      .clk_i             (core_clk_i),
      .rst_ni            (core_rst_ni),
      .fetch_valid_i     (seed_fetch_valid),
      .fetch_token_i     (token_q[AT_FILTER_READ-1]),
      .read_valid_i      (seed_read_valid),
      .read_token_i      (token_q[AT_FILTER_READ]),
      .read_rates_i      (command_rates),
      .seed_token_i      (token_q[AT_SEED]),
      .state_i           (filter_read),
      .state_o           (filter_seeded),
      .store_valid_i     (seed_store_valid),
      .store_token_i     (token_q[AT_SEED_WRITE]),
      .store_state_i     (filter_state_q[AT_SEED_WRITE]),
      .computed_valid_i  (last_computed),
      .computed_channel_i(token_q[AT_RATE].channel),
      .computed_rates_i  (computed_rates)
  );

  always_ff @(posedge core_clk_i) begin
    filter_state_q[AT_FILTER_READ+2] <= filter_seeded;
    for (int unsigned s = AT_FILTER_READ + 3; s <= AT_FILTER; s++) begin
      filter_state_q[s] <= filter_state_q[s-1];
    end
  end

  // Feed the CORDIC: prompt, early and late, then the code error division
  assign early_half = early_magnitude_q >>> 1;
  assign late_half  = cordic_out_x >>> 1;

  always_comb begin
    cordic_valid  = 1'b0;
    cordic_linear = 1'b0;
    cordic_op     = OP_PROMPT;
    cordic_x      = cordic_input(entry_q[AT_PROMPT].prompt.i);
    cordic_y      = cordic_input(entry_q[AT_PROMPT].prompt.q);
    if (slot_phase[1]) begin
      cordic_valid = token_valid_q[AT_PROMPT] && token_q[AT_PROMPT].kind == JOB_DUMP;
    end else if (slot_phase[2]) begin
      cordic_valid = token_valid_q[AT_PROMPT+1] && token_q[AT_PROMPT+1].kind == JOB_DUMP;
      cordic_op    = OP_EARLY;
      cordic_x     = cordic_input(entry_q[AT_PROMPT+1].early.i);
      cordic_y     = cordic_input(entry_q[AT_PROMPT+1].early.q);
    end else if (slot_phase[3]) begin
      cordic_valid = token_valid_q[AT_PROMPT+2] && token_q[AT_PROMPT+2].kind == JOB_DUMP;
      cordic_op    = OP_LATE;
      cordic_x     = cordic_input(entry_q[AT_PROMPT+2].late.i);
      cordic_y     = cordic_input(entry_q[AT_PROMPT+2].late.q);
    end else begin
      cordic_valid  = token_valid_q[AT_DIVIDE] && token_q[AT_DIVIDE].kind == JOB_DUMP &&
          !divide_zero_q[AT_DIVIDE];
      cordic_linear = 1'b1;
      cordic_op = OP_DIVIDE;
      cordic_x = divide_x_q;
      cordic_y = divide_y_q;
    end
  end

  az_cordic #(
      .TAG_WIDTH(2)
  ) u_cordic (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (cordic_valid),
      .in_linear_i(cordic_linear),
      .in_x_i     (cordic_x),
      .in_y_i     (cordic_y),
      .in_tag_i   (cordic_op),
      .out_valid_o(cordic_out_valid),
      .out_tag_o  (cordic_out_tag),
      .out_x_o    (cordic_out_x),
      .out_z_o    (cordic_out_z)
  );

  // Form the code error's dividend and divisor from the two magnitudes
  always_ff @(posedge core_clk_i) begin
    if (cordic_out_tag == OP_EARLY) begin
      early_magnitude_q <= cordic_out_x;
    end
    divide_x_q <= early_half + late_half;
    divide_y_q <= early_half - late_half;
    divide_zero_q[AT_DIVIDE] <= early_half + late_half == '0;
  end

  for (genvar s = AT_DIVIDE + 1; s <= AT_CODE_ERROR; s++) begin : gen_divide_zero
    always_ff @(posedge core_clk_i) begin
      divide_zero_q[s] <= divide_zero_q[s-1];
    end
  end

  az_loop_filter u_filter (
      .clk_i         (core_clk_i),
      .rst_ni        (core_rst_ni),
      .process_i     (token_q[AT_FILTER].process),
      .pilot_i       (token_q[AT_FILTER].pilot),
      .fll_i         (token_q[AT_FILTER].fll),
      .third_order_i (token_q[AT_FILTER].third_order),
      .prompt_zero_i (prompt_zero_q[AT_FILTER]),
      .angle_i       (cordic_out_z),
      .state_i       (filter_state_q[AT_FILTER]),
      .settings_i    (settings_read),
      .quotient_i    (cordic_out_z),
      .divide_zero_i (divide_zero_q[AT_CODE_ERROR]),
      .state_o       (filter_out),
      .carrier_rate_o(rate_carrier),
      .code_rate_o   (rate_code)
  );

  // Queue the rate writes
  assign rate_in.channel = token_q[AT_RATE].channel;
  assign rate_in.gen = token_q[AT_RATE].gen;
  assign rate_in.carrier_rate = rate_carrier;
  assign rate_in.code_rate = rate_code;

  // Drop the rates of a dump that precedes a waiting reseed
  assign rate_in_valid = token_valid_q[AT_RATE] && token_q[AT_RATE].process &&
      !token_q[AT_RATE].quiet;

  az_fifo #(
      .WIDTH($bits(rate_write_t)),
      .DEPTH(RATE_DEPTH)
  ) u_rates (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (rate_in_valid),
      .in_ready_o (rate_in_ready),
      .in_data_i  (rate_in),
      .out_valid_o(rate_valid_o),
      .out_ready_i(rate_ready_i),
      .out_data_o (rate_o),
      .level_o    (rate_level)
  );

  // Handshakes and invariants
  `AZ_ASSERT(cmd_held, core_clk_i, core_rst_ni,
             cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(cmd_i))

  `AZ_ASSERT(rate_held, core_clk_i, core_rst_ni,
             rate_valid_o && !rate_ready_i |=> rate_valid_o && $stable(rate_o))

  `AZ_ASSERT(rate_has_room, core_clk_i, core_rst_ni, rate_in_valid |-> rate_in_ready)

  `AZ_ASSERT(credits_cover_rates, core_clk_i, core_rst_ni,
             32'(credits) + 32'(rate_level) <= RATE_DEPTH)

  `AZ_ASSERT(control_port_free, core_clk_i, core_rst_ni, !(issue && control_write))

  `AZ_ASSERT(
      settings_port_free, core_clk_i, core_rst_ni,
      !(token_valid_q[AT_SETTINGS] && token_valid_q[AT_SETTINGS_AGAIN] && token_q[AT_SETTINGS_AGAIN].process))

  `AZ_ASSERT(monitor_aligned, core_clk_i, core_rst_ni, monitor_valid == token_valid_q[AT_LOCK])

`ifndef SYNTHESIS
  // The filter registers its settings word with the errors, from the read of the cycle before
  logic filter_settings_read;

  assign filter_settings_read = settings_enable && !settings_write &&
      settings_address_now == settings_address(
      token_q[AT_SETTINGS_AGAIN].bank, token_q[AT_SETTINGS_AGAIN].channel
  );

  `AZ_ASSERT(filter_settings_aligned, core_clk_i, core_rst_ni,
             token_valid_q[AT_FILTER_SETTINGS] && token_q[AT_FILTER_SETTINGS].process |-> $past
             (filter_settings_read))
`endif

  `AZ_ASSERT(
      cordic_prompt_aligned, core_clk_i, core_rst_ni,
      token_valid_q[AT_FILTER] && token_q[AT_FILTER].kind == JOB_DUMP |-> cordic_out_valid && cordic_out_tag == OP_PROMPT)

  `AZ_ASSERT(
      cordic_quotient_aligned, core_clk_i, core_rst_ni,
      token_valid_q[AT_CODE_ERROR] && token_q[AT_CODE_ERROR].kind == JOB_DUMP && !divide_zero_q[AT_CODE_ERROR] |-> cordic_out_valid && cordic_out_tag == OP_DIVIDE)

  `AZ_ASSERT(dump_accepted_out_of_reset, core_clk_i, core_rst_ni, running_q |-> dump_ready_o)

  `AZ_COVER(dump_lost, core_clk_i, core_rst_ni, input_lost_o)

  `AZ_COVER(
      reseed_applied, core_clk_i, core_rst_ni,
      token_valid_q[AT_SEED] && token_q[AT_SEED].match && token_q[AT_SEED].kind == JOB_DUMP && token_q[AT_SEED].reseed)

  `AZ_COVER(rate_write_dropped, core_clk_i, core_rst_ni,
            token_valid_q[AT_RATE] && token_q[AT_RATE].process && token_q[AT_RATE].quiet)

  // Check that the filter write-back never falls in a cycle of a filter read, which takes the port
  if ((AT_FILTER_WRITE - AT_FILTER_READ) % SLOT == 0) begin : gen_filter_port_check
    $error("az_loop: the filter write-back meets the filter read of a later job");
  end

endmodule
