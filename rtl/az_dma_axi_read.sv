// AXI4 read engine for code and secondary loads

`include "az_assert.svh"

module az_dma_axi_read
  import az_pkg::*;
#(
    parameter int unsigned MAX_READS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  rd_cmd_valid_i,
    input  logic [AXI_ADDR_W-1:0] rd_cmd_addr_i,
    input  logic [          15:0] rd_cmd_words_i,
    output logic                  rd_cmd_ready_o,

    output logic                  rd_data_valid_o,
    input  logic                  rd_data_ready_i,
    output logic [AXI_DATA_W-1:0] rd_data_o,
    output logic                  rd_data_last_o,
    output logic                  rd_data_error_o,

    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arlock_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic [           3:0] m_axi_arqos_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o
);

  localparam int unsigned WORDS_W = 16;
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned PAGE_BEATS = 512;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS + 1);
  localparam int unsigned BURST_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_READS + 1);
  localparam int unsigned PAGE_LOW_W = 26;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] address;
    logic [BURST_W-2:0]    last_beat;
  } read_address_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  error;
  } read_beat_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] address;
    logic [WORDS_W-1:0]    words;
  } command_t;

  logic busy_q;
  logic [1:0] settle_q;
  logic command_has_words;
  logic command_ready;
  logic accept;
  command_t command_in;
  command_t command;
  logic command_valid;
  logic [AXI_ADDR_W-13:0] page_q;
  logic [AXI_ADDR_W-13:0] page_next_q;
  logic [PAGE_LOW_W:0] page_low_next_q;
  logic [AXI_ADDR_W-13-PAGE_LOW_W:0] page_high_next_q;
  logic [8:0] beat_q;
  logic [WORDS_W-1:0] request_left_q;
  logic [WORDS_W-1:0] deliver_left_q;
  logic [PAGE_W-1:0] page_left_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic error_q;

  logic [BURST_W-1:0] burst_beats;
  logic [PAGE_W-1:0] page_after;
  logic issue;
  logic address_ready;
  read_address_t address_in;
  read_address_t address_out;
  logic burst_done;

  logic beat_ready;
  read_beat_t beat_in;
  read_beat_t beat_out;
  logic beat_valid;
  logic deliver;
  logic unused_okay_kind;

  // Register the command, refusing one of no words because nothing would ever end it
  assign command_in.address = rd_cmd_addr_i;
  assign command_in.words   = rd_cmd_words_i;
  assign command_has_words  = rd_cmd_words_i != '0;

  az_skid #(
      .WIDTH($bits(command_t))
  ) u_command (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_cmd_valid_i && command_has_words),
      .in_ready_o (command_ready),
      .in_data_i  (command_in),
      .out_valid_o(command_valid),
      .out_ready_i(!busy_q),
      .out_data_o (command)
  );

  assign rd_cmd_ready_o = command_ready && command_has_words;
  assign accept = command_valid && !busy_q;

  // Size the next burst by the words left, the page end and the burst limit
  always_comb begin
    burst_beats = BURST_W'(BURST_BEATS);
    if (request_left_q < WORDS_W'(burst_beats)) begin
      burst_beats = BURST_W'(request_left_q);
    end
    if (page_left_q < PAGE_W'(burst_beats)) begin
      burst_beats = BURST_W'(page_left_q);
    end
  end

  assign page_after = page_left_q - PAGE_W'(burst_beats);
  assign issue = settle_q[1] && request_left_q != '0 && address_ready &&
      outstanding_q != OUTSTANDING_W'(MAX_READS);
  assign burst_done = m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i;

  // Walk the command through its bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      settle_q <= '0;
      page_low_next_q <= '0;
      page_high_next_q <= '0;
      page_q <= '0;
      page_next_q <= '0;
      beat_q <= '0;
      request_left_q <= '0;
      deliver_left_q <= '0;
      page_left_q <= '0;
      outstanding_q <= '0;
      error_q <= 1'b0;
    end else begin
      if (accept) begin
        busy_q <= 1'b1;
        page_q <= command.address[AXI_ADDR_W-1:12];
        beat_q <= command.address[11:3];
        request_left_q <= command.words;
        deliver_left_q <= command.words;
        page_left_q <= PAGE_W'(PAGE_BEATS) - PAGE_W'(command.address[11:3]);
        error_q <= 1'b0;
      end else begin
        if (issue) begin
          beat_q <= beat_q + 9'(burst_beats);
          if (page_after == '0) begin
            page_q <= page_next_q;
          end
          request_left_q <= request_left_q - WORDS_W'(burst_beats);
          page_left_q <= (page_after == '0) ? PAGE_W'(PAGE_BEATS) : page_after;
        end
        if (deliver) begin
          deliver_left_q <= deliver_left_q - 1'b1;
          error_q <= error_q || beat_out.error;
          if (rd_data_last_o) begin
            busy_q <= 1'b0;
          end
        end
      end
      page_low_next_q <= {1'b0, page_q[PAGE_LOW_W-1:0]} + 1'b1;
      page_high_next_q <= page_q[AXI_ADDR_W-13:PAGE_LOW_W] + 1'b1;
      page_next_q <= {
        page_low_next_q[PAGE_LOW_W] ? page_high_next_q : page_q[AXI_ADDR_W-13:PAGE_LOW_W],
        page_low_next_q[PAGE_LOW_W-1:0]
      };

      // Issue three cycles after the command loads, once the next page number is ready
      if (busy_q && !accept && !(deliver && rd_data_last_o)) begin
        settle_q <= {settle_q[0], 1'b1};
      end else begin
        settle_q <= '0;
      end
      if (issue && !burst_done) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (burst_done && !issue) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  // Issue the read address
  assign address_in.address   = {page_q, beat_q, 3'b000};
  assign address_in.last_beat = (BURST_W - 1)'(burst_beats - 1'b1);

  az_skid #(
      .WIDTH($bits(read_address_t)),
      .RESET_DATA(1'b1)
  ) u_address (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (address_ready),
      .in_data_i  (address_in),
      .out_valid_o(m_axi_arvalid_o),
      .out_ready_i(m_axi_arready_i),
      .out_data_o (address_out)
  );

  assign m_axi_arid_o = '0;
  assign m_axi_araddr_o = address_out.address;
  assign m_axi_arlen_o = 8'(address_out.last_beat);
  assign m_axi_arsize_o = 3'd3;
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arlock_o = 1'b0;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o = 3'b000;
  assign m_axi_arqos_o = 4'b0000;

  // Buffer the read data
  assign beat_in.data = m_axi_rdata_i;
  assign beat_in.error = m_axi_rresp_i[1];
  assign unused_okay_kind = m_axi_rresp_i[0];

  az_skid #(
      .WIDTH($bits(read_beat_t))
  ) u_beat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_rvalid_i),
      .in_ready_o (beat_ready),
      .in_data_i  (beat_in),
      .out_valid_o(beat_valid),
      .out_ready_i(rd_data_ready_i),
      .out_data_o (beat_out)
  );

  assign m_axi_rready_o = beat_ready;

  // Deliver the words in order
  assign deliver = beat_valid && rd_data_ready_i;
  assign rd_data_valid_o = beat_valid;
  assign rd_data_o = beat_out.data;
  assign rd_data_last_o = deliver_left_q == WORDS_W'(1);
  assign rd_data_error_o = rd_data_last_o && (error_q || beat_out.error);

  `AZ_ASSERT(command_not_empty, clk_i, rst_ni, rd_cmd_valid_i |-> rd_cmd_words_i != '0)

  `AZ_ASSERT(command_held, clk_i, rst_ni,
             rd_cmd_valid_i && !rd_cmd_ready_o |=> rd_cmd_valid_i && $stable
             ({rd_cmd_addr_i, rd_cmd_words_i}))

  `AZ_ASSERT(data_held, clk_i, rst_ni,
             rd_data_valid_o && !rd_data_ready_i |=> rd_data_valid_o && $stable
             ({rd_data_o, rd_data_last_o, rd_data_error_o}))

  `AZ_ASSERT(data_expected, clk_i, rst_ni, m_axi_rvalid_i |-> busy_q && outstanding_q != '0)

  `AZ_ASSERT(read_id_zero, clk_i, rst_ni, m_axi_rvalid_i |-> m_axi_rid_i == '0)

  `AZ_ASSERT(
      burst_in_one_page, clk_i, rst_ni,
      m_axi_arvalid_o |-> 32'(m_axi_araddr_o[11:0]) + ({24'h00_0000, m_axi_arlen_o} + 32'd1) * 32'd8 <= 4096)

  `AZ_ASSERT(ar_held, clk_i, rst_ni,
             m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(m_axi_araddr_o)
             && $stable(m_axi_arlen_o))

  `AZ_ASSERT(data_only_when_busy, clk_i, rst_ni, rd_data_valid_o |-> busy_q)

  `AZ_COVER(burst_cut_at_page, clk_i, rst_ni,
            issue && burst_beats == BURST_W'(page_left_q) && page_left_q < PAGE_W'(BURST_BEATS))

  `AZ_COVER(read_error, clk_i, rst_ni, rd_data_valid_o && rd_data_error_o)

endmodule
