// Secondary-code RAM and fetch port

`include "az_assert.svh"

module az_codeng_secondary
  import az_pkg::*;
  import az_codeng_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          req_valid_i,
    input  sec_req_t                      req_i,
    output logic                          req_ready_o,
    output logic                          rsp_valid_o,
    output sec_rsp_t                      rsp_o,
    input  logic                          wr_valid_i,
    input  logic     [               1:0] wr_slot_i,
    input  logic     [    SEC_WORD_W-1:0] wr_word_i,
    input  logic     [SEC_WORD_CHIPS-1:0] wr_data_i
);

  localparam int unsigned RAM_DEPTH = SEC_SLOTS * SEC_WORDS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  sec_req_t                      fetch;
  logic                          fetch_valid;
  logic                          fetch_take;
  logic                          read_valid_q;
  logic     [     CHANNEL_W-1:0] read_channel_q;
  logic     [   SEC_INDEX_W-1:0] read_index_q;
  logic                          ram_enable;
  logic     [    RAM_ADDR_W-1:0] ram_addr;
  logic     [SEC_WORD_CHIPS-1:0] ram_rdata;
  logic                          rsp_valid_q;
  sec_rsp_t                      rsp_q;

  // Hold fetches while a load writes, with a registered ready
  az_skid #(
      .WIDTH($bits(sec_req_t))
  ) u_fetch_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_valid_i),
      .in_ready_o (req_ready_o),
      .in_data_i  (req_i),
      .out_valid_o(fetch_valid),
      .out_ready_i(!wr_valid_i),
      .out_data_o (fetch)
  );

  assign fetch_take = fetch_valid && !wr_valid_i;

  // Share the port, writes first
  assign ram_enable = wr_valid_i || fetch_take;
  assign ram_addr = wr_valid_i ? {wr_slot_i, wr_word_i} : {fetch.slot, fetch.index[SEC_INDEX_W-1:SEC_BIT_W]};

  az_ram_1p #(
      .WIDTH(SEC_WORD_CHIPS),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_enable),
      .we_i   (wr_valid_i),
      .addr_i (ram_addr),
      .wdata_i(wr_data_i),
      .rdata_o(ram_rdata)
  );

  // Track the fetch being read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      rsp_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= fetch_take;
      rsp_valid_q  <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_take) begin
      read_channel_q <= fetch.channel;
      read_index_q   <= fetch.index;
    end
  end

  // Pick the chip from the word
  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      rsp_q.channel <= read_channel_q;
      rsp_q.index   <= read_index_q;
      rsp_q.chip    <= ram_rdata[read_index_q[SEC_BIT_W-1:0]];
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  `AZ_ASSERT(request_held, clk_i, rst_ni, req_valid_i && !req_ready_o |=> req_valid_i && $stable
                                          (req_i))

  `AZ_ASSERT(write_known, clk_i, rst_ni, !$isunknown(wr_valid_i))

  `AZ_COVER(fetch_held_by_write, clk_i, rst_ni, fetch_valid && wr_valid_i)

endmodule
