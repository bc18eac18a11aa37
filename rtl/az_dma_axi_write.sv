// AXI4 write engine for ring records

`include "az_assert.svh"

module az_dma_axi_write
  import az_pkg::*;
#(
    parameter int unsigned RESPONSE_TAG_W = 4,
    parameter int unsigned MAX_BEATS = 8,
    parameter int unsigned OUTSTANDING = AXI_MAX_WRITES,
    localparam int unsigned BEAT_W = $clog2(MAX_BEATS),
    localparam int unsigned STROBE_W = AXI_DATA_W / 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                      req_valid_i,
    output logic                                      req_ready_o,
    input  logic [    AXI_ADDR_W-1:0]                 req_address_i,
    input  logic [        BEAT_W-1:0]                 req_last_beat_i,
    input  logic [      STROBE_W-1:0]                 req_strobe_i,
    input  logic [     MAX_BEATS-1:0][AXI_DATA_W-1:0] req_data_i,
    input  logic [RESPONSE_TAG_W-1:0]                 req_tag_i,

    output logic                      rsp_valid_o,
    output logic [RESPONSE_TAG_W-1:0] rsp_tag_o,
    output logic [               1:0] rsp_resp_o,

    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awlock_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic [           3:0] m_axi_awqos_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [  STROBE_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o
);

  localparam int unsigned PAGE_BYTES = 4096;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] address;
    logic [BEAT_W-1:0]     last_beat;
  } address_entry_t;

  typedef struct packed {
    logic [MAX_BEATS-1:0][AXI_DATA_W-1:0] data;
    logic [STROBE_W-1:0]                  strobe;
    logic [BEAT_W-1:0]                    last_beat;
  } data_entry_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [STROBE_W-1:0]   strobe;
    logic                  last;
  } beat_t;

  logic accept;
  logic address_ready;
  logic data_ready;
  logic tag_ready;
  address_entry_t address_in;
  address_entry_t address_out;
  data_entry_t data_in;
  data_entry_t data_out;
  logic data_valid;
  logic data_pop;
  logic [BEAT_W-1:0] beat_q;
  logic beat_ready;
  logic beat_push;
  beat_t beat_in;
  beat_t beat_out;
  logic tag_valid;
  logic [1:0] unused_data_level;
  logic [$clog2(OUTSTANDING+1)-1:0] unused_tag_level;

  logic bready_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;

  // Take a burst when every queue has room
  assign req_ready_o = address_ready && data_ready && tag_ready;
  assign accept = req_valid_i && req_ready_o;

  // Queue the address
  assign address_in.address = req_address_i;
  assign address_in.last_beat = req_last_beat_i;

  az_skid #(
      .WIDTH($bits(address_entry_t)),
      .RESET_DATA(1'b1)
  ) u_address (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (accept),
      .in_ready_o (address_ready),
      .in_data_i  (address_in),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_data_o (address_out)
  );

  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = address_out.address;
  assign m_axi_awlen_o = 8'(address_out.last_beat);
  assign m_axi_awsize_o = 3'd3;
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_awqos_o = 4'b0000;

  // Queue the record data
  assign data_in.data = req_data_i;
  assign data_in.strobe = req_strobe_i;
  assign data_in.last_beat = req_last_beat_i;

  az_fifo #(
      .WIDTH($bits(data_entry_t)),
      .DEPTH(2)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (accept),
      .in_ready_o (data_ready),
      .in_data_i  (data_in),
      .out_valid_o(data_valid),
      .out_ready_i(data_pop),
      .out_data_o (data_out),
      .level_o    (unused_data_level)
  );

  // Queue the response tags, which bounds the bursts in flight
  az_fifo #(
      .WIDTH(RESPONSE_TAG_W),
      .DEPTH(OUTSTANDING)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (accept),
      .in_ready_o (tag_ready),
      .in_data_i  (req_tag_i),
      .out_valid_o(tag_valid),
      .out_ready_i(b_valid_q),
      .out_data_o (rsp_tag_o),
      .level_o    (unused_tag_level)
  );

  // Split the record into beats
  assign beat_push = data_valid && beat_ready;
  assign data_pop = beat_push && (beat_q == data_out.last_beat);
  assign beat_in.data = data_out.data[beat_q];
  assign beat_in.strobe = data_out.strobe;
  assign beat_in.last = beat_q == data_out.last_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (data_pop) begin
      beat_q <= '0;
    end else if (beat_push) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  az_skid #(
      .WIDTH($bits(beat_t))
  ) u_beat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_push),
      .in_ready_o (beat_ready),
      .in_data_i  (beat_in),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_data_o (beat_out)
  );

  assign m_axi_wdata_o = beat_out.data;
  assign m_axi_wstrb_o = beat_out.strobe;
  // Gate the last flag with valid, because the beat register has no reset and wlast must be known
  // from reset on
  assign m_axi_wlast_o = m_axi_wvalid_o && beat_out.last;

  // Register the write responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= AXI_RESP_OKAY;
    end else begin
      bready_q  <= 1'b1;
      b_valid_q <= m_axi_bvalid_i && bready_q;
      b_resp_q  <= m_axi_bresp_i;
    end
  end

  assign m_axi_bready_o = bready_q;
  assign rsp_valid_o = b_valid_q;
  assign rsp_resp_o = b_resp_q;

  `AZ_ASSERT(response_expected, clk_i, rst_ni, b_valid_q |-> tag_valid)

  `AZ_ASSERT(response_id_zero, clk_i, rst_ni, m_axi_bvalid_i |-> m_axi_bid_i == '0)

  `AZ_ASSERT(
      burst_in_one_page, clk_i, rst_ni,
      m_axi_awvalid_o |-> 32'(m_axi_awaddr_o[11:0]) + ({24'h00_0000, m_axi_awlen_o} + 32'd1) * 32'd8 <= PAGE_BYTES)

  `AZ_ASSERT(address_aligned, clk_i, rst_ni, m_axi_awvalid_o |-> m_axi_awaddr_o[2:0] == '0)

  `AZ_ASSERT(aw_held, clk_i, rst_ni,
             m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(m_axi_awaddr_o)
             && $stable(m_axi_awlen_o))

  `AZ_ASSERT(w_held, clk_i, rst_ni, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                                    (m_axi_wdata_o) && $stable(m_axi_wlast_o))

  `AZ_COVER(all_writes_outstanding, clk_i, rst_ni, !tag_ready)

  `AZ_COVER(error_response, clk_i, rst_ni, b_valid_q && b_resp_q[1])

endmodule
