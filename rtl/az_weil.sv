// Code RAM with Legendre tables, code loads and code windows

`include "az_assert.svh"

module az_weil
  import az_pkg::*;
  import az_codeng_pkg::*;
  import az_weil_pkg::*;
(
    input  logic                       core_clk_i,
    input  logic                       core_rst_ni,
    input  logic                       cmd_valid_i,
    input  weil_cmd_t                  cmd_i,
    output logic                       cmd_ready_o,
    input  logic                       load_valid_i,
    input  logic      [AXI_DATA_W-1:0] load_data_i,
    input  logic                       load_last_i,
    input  logic                       load_error_i,
    output logic                       load_ready_o,
    output logic                       done_o,
    output logic                       done_error_o,
    output logic                       code_ram_writing_o,
    input  logic                       window_req_valid_i,
    input  weil_req_t                  window_req_i,
    output logic                       window_req_ready_o,
    output logic                       window_rsp_valid_o,
    output weil_rsp_t                  window_rsp_o,
    input  logic                       window_rsp_ready_i
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    RAM_IDLE,
    RAM_LOAD,
    RAM_BUILD,
    RAM_DRAIN
  } ram_state_e;

  logic                            running_q;
  ram_state_e                      state_q;
  ram_state_e                      state_d;
  logic        [  CODE_ADDR_W-1:0] load_addr_q;
  logic                            load_failed_q;
  logic                            load_take;
  logic                            load_write;
  logic                            cmd_accept;
  logic                            done_q;
  logic                            done_error_q;
  logic                            writing_q;

  // Builder
  logic                            build_start;
  logic                            build_busy;
  logic                            build_valid;
  code_write_t                     build_write;
  logic                            build_ready;

  // Write queue
  logic                            queue_in_valid;
  code_write_t                     queue_in;
  logic                            queue_in_ready;
  logic                            queue_valid;
  code_write_t                     queue_out;
  logic                            queue_pop;
  logic        [QUEUE_LEVEL_W-1:0] queue_level;

  // Banks
  logic                            rd_valid;
  logic        [  CODE_ADDR_W-1:0] rd_addr;
  logic        [  CODE_WORD_W-1:0] rd_data;
  logic        [  CODE_BANK_W-1:0] rd_bank;
  logic        [  CODE_BANK_W-1:0] rd_bank_q;
  logic        [  CODE_BANK_W-1:0] write_bank;
  logic        [   CODE_BANKS-1:0] bank_enable;
  logic        [   CODE_BANKS-1:0] bank_write;
  logic        [  BANK_ADDR_W-1:0] bank_addr      [CODE_BANKS];
  logic        [  CODE_WORD_W-1:0] bank_rdata     [CODE_BANKS];

  // Open the ports one cycle after reset
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign cmd_ready_o = running_q && state_q == RAM_IDLE;
  assign cmd_accept  = cmd_valid_i && cmd_ready_o;
  assign build_start = cmd_accept && cmd_i.op == WEIL_OP_BUILD;

  // Sequence a load or a build, then wait until its last word is in the RAM
  always_comb begin
    state_d = state_q;
    case (state_q)
      RAM_IDLE: begin
        if (cmd_accept) begin
          state_d = (cmd_i.op == WEIL_OP_BUILD) ? RAM_BUILD : RAM_LOAD;
        end
      end
      RAM_LOAD: begin
        if (load_take && load_last_i) begin
          state_d = RAM_DRAIN;
        end
      end
      RAM_BUILD: begin
        if (!build_busy) begin
          state_d = RAM_DRAIN;
        end
      end
      RAM_DRAIN: begin
        if (queue_level == '0) begin
          state_d = RAM_IDLE;
        end
      end
      default: state_d = RAM_IDLE;
    endcase
  end

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      state_q       <= RAM_IDLE;
      load_addr_q   <= '0;
      load_failed_q <= 1'b0;
      done_q        <= 1'b0;
      done_error_q  <= 1'b0;
      writing_q     <= 1'b0;
    end else begin
      state_q   <= state_d;
      writing_q <= state_d != RAM_IDLE;
      done_q    <= state_q == RAM_DRAIN && state_d == RAM_IDLE;
      done_error_q <= state_q == RAM_DRAIN && state_d == RAM_IDLE && load_failed_q;
      if (cmd_accept) begin
        load_addr_q   <= {cmd_i.slot, {SLOT_WORD_W{1'b0}}};
        load_failed_q <= 1'b0;
      end else if (load_take) begin
        load_addr_q <= load_addr_q + CODE_ADDR_W'(1);
        if (load_error_i) begin
          load_failed_q <= 1'b1;
        end
      end
    end
  end

  assign done_o = done_q;
  assign done_error_o = done_error_q;
  // Flag the code RAM as written from the cycle after the command until the cycle after its last
  // word, so that the acquisition drops a spectrum whose pass overlaps any part of the command.
  assign code_ram_writing_o = writing_q;

  // Take load words while the queue has room. A word that reports a read error is not written,
  // and after it the rest of the load is taken and dropped.
  assign load_ready_o = state_q == RAM_LOAD && (load_failed_q || queue_in_ready);
  assign load_take = load_valid_i && load_ready_o;
  assign load_write = load_take && !load_failed_q && !load_error_i;

  // Build Legendre tables
  az_weil_builder u_builder (
      .clk_i     (core_clk_i),
      .rst_ni    (core_rst_ni),
      .start_i   (build_start),
      .slot_i    (cmd_i.slot),
      .prime_i   (cmd_i.prime),
      .busy_o    (build_busy),
      .wr_valid_o(build_valid),
      .wr_o      (build_write),
      .wr_ready_i(build_ready)
  );

  assign build_ready = state_q == RAM_BUILD && queue_in_ready;

  // Queue the writes of the load or the build
  assign queue_in_valid = load_write || (state_q == RAM_BUILD && build_valid);
  assign queue_in.addr = (state_q == RAM_LOAD) ? load_addr_q : build_write.addr;
  assign queue_in.data = (state_q == RAM_LOAD) ? load_data_i : build_write.data;

  az_fifo #(
      .WIDTH($bits(code_write_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_writes (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .in_valid_i (queue_in_valid),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_out),
      .level_o    (queue_level)
  );

  // Answer window requests
  logic window_ready;

  assign window_req_ready_o = window_ready && running_q;

  az_weil_window u_window (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .req_valid_i(window_req_valid_i && running_q),
      .req_i      (window_req_i),
      .req_ready_o(window_ready),
      .rsp_valid_o(window_rsp_valid_o),
      .rsp_o      (window_rsp_o),
      .rsp_ready_i(window_rsp_ready_i),
      .rd_valid_o (rd_valid),
      .rd_addr_o  (rd_addr),
      .rd_data_i  (rd_data)
  );

  // Give the window read its bank every cycle, and write into any other bank
  assign rd_bank = rd_addr[CODE_BANK_W-1:0];
  assign write_bank = queue_out.addr[CODE_BANK_W-1:0];
  assign queue_pop = queue_valid && !(rd_valid && rd_bank == write_bank);

  always_comb begin
    for (int b = 0; b < CODE_BANKS; b++) begin
      logic read_here;
      read_here = rd_valid && 32'(rd_bank) == b;
      bank_write[b] = queue_pop && 32'(write_bank) == b;
      bank_enable[b] = read_here || bank_write[b];
      bank_addr[b] = read_here ? rd_addr[CODE_ADDR_W-1:CODE_BANK_W] :
          queue_out.addr[CODE_ADDR_W-1:CODE_BANK_W];
    end
  end

  for (genvar b = 0; b < CODE_BANKS; b++) begin : gen_bank
    az_ram_1p #(
        .WIDTH(CODE_WORD_W),
        .DEPTH(BANK_WORDS)
    ) u_bank (
        .clk_i  (core_clk_i),
        .en_i   (bank_enable[b]),
        .we_i   (bank_write[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(queue_out.data),
        .rdata_o(bank_rdata[b])
    );
  end

  // Return the word of the bank read last cycle
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      rd_bank_q <= '0;
    end else if (rd_valid) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign rd_data = bank_rdata[rd_bank_q];

`ifndef SYNTHESIS
  // Count the words of a load against its chip count
  logic [CODE_ADDR_W:0] load_words_q;
  logic [CODE_ADDR_W:0] load_limit_q;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      load_words_q <= '0;
      load_limit_q <= '0;
    end else if (cmd_accept) begin
      load_words_q <= '0;
      load_limit_q <= (CODE_ADDR_W + 1)'((cmd_i.chips + 20'(CODE_WORD_W - 1)) >> BIT_W);
    end else if (load_take) begin
      load_words_q <= load_words_q + 1'b1;
    end
  end

  `AZ_ASSERT(load_within_count, core_clk_i, core_rst_ni, load_take |-> load_words_q < load_limit_q)

  `AZ_ASSERT(load_ends_at_count, core_clk_i, core_rst_ni,
             load_take && load_last_i |-> load_words_q + 1'b1 == load_limit_q)
`endif

  `AZ_ASSERT(
      load_in_ram, core_clk_i, core_rst_ni,
      cmd_accept && cmd_i.op == WEIL_OP_LOAD |-> 32'(cmd_i.slot) * SLOT_WORDS + ((32'(cmd_i.chips) + CODE_WORD_W - 1) / CODE_WORD_W) <= CODE_WORDS && cmd_i.chips != '0)

  `AZ_ASSERT(command_held, core_clk_i, core_rst_ni,
             cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(cmd_i))

  `AZ_ASSERT(load_held, core_clk_i, core_rst_ni,
             load_valid_i && !load_ready_o |=> load_valid_i && $stable
             ({load_data_i, load_last_i, load_error_i}))

  `AZ_ASSERT(load_only_when_loading, core_clk_i, core_rst_ni, load_valid_i |-> state_q == RAM_LOAD)

  `AZ_ASSERT(load_word_not_lost, core_clk_i, core_rst_ni, load_write |-> queue_in_ready)

  `AZ_ASSERT(request_only_when_running, core_clk_i, core_rst_ni,
             window_req_valid_i && window_req_ready_o |-> running_q)

  `AZ_ASSERT(writing_covers_writes, core_clk_i, core_rst_ni, $past(queue_pop) |-> writing_q)

  `AZ_ASSERT(window_response_held, core_clk_i, core_rst_ni,
             window_rsp_valid_o && !window_rsp_ready_i |=> window_rsp_valid_o && $stable
             (window_rsp_o))

  `AZ_COVER(read_beside_write, core_clk_i, core_rst_ni, rd_valid && queue_pop)

  `AZ_COVER(write_held_by_read, core_clk_i, core_rst_ni, queue_valid && !queue_pop)

  `AZ_COVER(load_error_seen, core_clk_i, core_rst_ni, done_o && done_error_o)

endmodule
