// Top-level testbench harness

module az_tb
  import az_pkg::*;
#(
  parameter int unsigned NUM_BANDS = 3,
  parameter bit          HAS_WEIL = 1'b1,
  parameter bit          HAS_LOOP = 1'b1,
  parameter int unsigned PLAYER_ADDR_W = 20
) (
  // Clocks and resets driven by the cocotb environment
  input  logic                      core_clk,
  input  logic                      core_rst_n,
  input  logic                      fe_clk,
  input  logic                      fe_rst_n,

  // Sample player control
  input  logic                      player_load,
  input  logic                      player_enable,
  input  logic [PLAYER_ADDR_W-1:0]  player_start,
  input  logic [PLAYER_ADDR_W:0]    player_length,

  // Time-mark stimulus and block outputs
  input  logic                      time_mark,
  output logic                      irq,
  output logic                      pps,

  // Build parameters as seen by the tests
  output logic [1:0]                cfg_num_bands,
  output logic                      cfg_has_weil,
  output logic                      cfg_has_loop,

  // Testbench counters
  output logic [63:0]               core_cycles,
  output logic [63:0]               fe_edges,
  output logic [63:0]               fe_edge_cycle,
  output logic [63:0]               play_first_edge,
  output logic [63:0]               pps_rise_cycle,
  output logic [31:0]               pps_rises,
  output logic [63:0]               pps_fall_cycle,
  output logic [63:0]               time_mark_cycle,
  output logic [63:0]               core_release_cycle,
  output logic [63:0]               fe_release_cycle,
  output logic [63:0]               axil_first_accept_cycle,
  output logic [63:0]               axil_first_valid_cycle,
  output logic [63:0]               axi_first_issue_cycle,
  output logic [31:0]               axi_issues_in_reset,
  output logic [31:0]               axi_w_open_beats,
  output logic [31:0]               axi_aw_at_reset,
  output logic [31:0]               axi_wlast_at_reset,
  output logic [31:0]               axi_open_beats_at_reset,
  output logic [31:0]               player_loads,

  // AXI4-Lite slave port of the block
  input  logic [AXIL_ADDR_W-1:0]    s_axil_awaddr,
  input  logic [2:0]                s_axil_awprot,
  input  logic                      s_axil_awvalid,
  output logic                      s_axil_awready,
  input  logic [AXIL_DATA_W-1:0]    s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0]  s_axil_wstrb,
  input  logic                      s_axil_wvalid,
  output logic                      s_axil_wready,
  output logic [1:0]                s_axil_bresp,
  output logic                      s_axil_bvalid,
  input  logic                      s_axil_bready,
  input  logic [AXIL_ADDR_W-1:0]    s_axil_araddr,
  input  logic [2:0]                s_axil_arprot,
  input  logic                      s_axil_arvalid,
  output logic                      s_axil_arready,
  output logic [AXIL_DATA_W-1:0]    s_axil_rdata,
  output logic [1:0]                s_axil_rresp,
  output logic                      s_axil_rvalid,
  input  logic                      s_axil_rready,

  // AXI4 master port of the block
  output logic [AXI_ID_W-1:0]       m_axi_awid,
  output logic [AXI_ADDR_W-1:0]     m_axi_awaddr,
  output logic [7:0]                m_axi_awlen,
  output logic [2:0]                m_axi_awsize,
  output logic [1:0]                m_axi_awburst,
  output logic                      m_axi_awlock,
  output logic [3:0]                m_axi_awcache,
  output logic [2:0]                m_axi_awprot,
  output logic [3:0]                m_axi_awqos,
  output logic                      m_axi_awvalid,
  input  logic                      m_axi_awready,
  output logic [AXI_DATA_W-1:0]     m_axi_wdata,
  output logic [AXI_DATA_W/8-1:0]   m_axi_wstrb,
  output logic                      m_axi_wlast,
  output logic                      m_axi_wvalid,
  input  logic                      m_axi_wready,
  input  logic [AXI_ID_W-1:0]       m_axi_bid,
  input  logic [1:0]                m_axi_bresp,
  input  logic                      m_axi_bvalid,
  output logic                      m_axi_bready,
  output logic [AXI_ID_W-1:0]       m_axi_arid,
  output logic [AXI_ADDR_W-1:0]     m_axi_araddr,
  output logic [7:0]                m_axi_arlen,
  output logic [2:0]                m_axi_arsize,
  output logic [1:0]                m_axi_arburst,
  output logic                      m_axi_arlock,
  output logic [3:0]                m_axi_arcache,
  output logic [2:0]                m_axi_arprot,
  output logic [3:0]                m_axi_arqos,
  output logic                      m_axi_arvalid,
  input  logic                      m_axi_arready,
  input  logic [AXI_ID_W-1:0]       m_axi_rid,
  input  logic [AXI_DATA_W-1:0]     m_axi_rdata,
  input  logic [1:0]                m_axi_rresp,
  input  logic                      m_axi_rlast,
  input  logic                      m_axi_rvalid,
  output logic                      m_axi_rready
);

  localparam int unsigned PLAYER_DEPTH = 2 ** PLAYER_ADDR_W;
  localparam int unsigned PLAYER_BANDS = 3;
  localparam int unsigned WORD_W = 1 + PLAYER_BANDS * 8;
  localparam int unsigned VALID_BIT = 16;

  // Player word: {band 2 Q, band 2 I, valid, band 1 Q, band 1 I, band 0 Q, band 0 I}. Band 2 sits
  // above the valid bit, so that the low 17 bits keep the two-band layout.
  logic [WORD_W-1:0] player_memory[PLAYER_DEPTH];
  logic [WORD_W-1:0] player_word;
  logic [PLAYER_BANDS*8-1:0] player_samples;
  logic [PLAYER_ADDR_W:0] player_offset;
  logic player_running;
  string player_file;

  logic fe_valid;
  logic [NUM_BANDS*8-1:0] fe_sample;

  logic pps_seen;
  logic axil_accepted;
  logic axil_requested;
  logic axi_issued;
  logic axi_quiet;
  logic [31:0] axi_aw_accepts;
  logic [31:0] axi_wlast_accepts;

  initial begin
    if (!$value$plusargs("PLAYER_FILE=%s", player_file)) begin
      player_file = "player.hex";
    end
    core_cycles = '0;
    fe_edges = '0;
    fe_edge_cycle = '0;
    play_first_edge = '0;
    pps_rise_cycle = '0;
    pps_rises = '0;
    pps_fall_cycle = '0;
    time_mark_cycle = '0;
    core_release_cycle = '0;
    fe_release_cycle = '0;
    axil_first_accept_cycle = '0;
    axil_first_valid_cycle = '0;
    axi_first_issue_cycle = '0;
    axi_issues_in_reset = '0;
    axi_w_open_beats = '0;
    axi_aw_at_reset = '0;
    axi_wlast_at_reset = '0;
    axi_open_beats_at_reset = '0;
    axi_aw_accepts = '0;
    axi_wlast_accepts = '0;
    player_loads = '0;
    player_word = '0;
    player_offset = '0;
    player_running = 1'b0;
    pps_seen = 1'b0;
    axil_accepted = 1'b0;
    axi_issued = 1'b0;
  end

  // Reload the player memory from the model's file
  always @(posedge player_load) begin
    $readmemh(player_file, player_memory);
    player_loads = player_loads + 1;
  end

  // Count core cycles
  always @(posedge core_clk) begin
    core_cycles <= core_cycles + 1;
  end

  // Play one word per front-end clock
  always @(posedge fe_clk) begin
    fe_edges <= fe_edges + 1;
    fe_edge_cycle <= core_cycles;
    if (!player_enable) begin
      player_running <= 1'b0;
      player_offset <= '0;
      player_word <= '0;
    end else begin
      if (!player_running) begin
        play_first_edge <= fe_edges + 2;
      end
      player_running <= 1'b1;
      player_word <= player_memory[PLAYER_ADDR_W'(player_start + player_offset)];
      if (player_offset + 1 >= player_length) begin
        player_offset <= '0;
      end else begin
        player_offset <= player_offset + 1;
      end
    end
  end

  assign cfg_num_bands = 2'(NUM_BANDS);
  assign cfg_has_weil = HAS_WEIL;
  assign cfg_has_loop = HAS_LOOP;

  assign player_samples = {player_word[WORD_W-1:VALID_BIT+1], player_word[VALID_BIT-1:0]};
  assign fe_valid = player_running && player_word[VALID_BIT];
  assign fe_sample = player_running ? player_samples[NUM_BANDS*8-1:0] : '0;

  // Record PPS rising edges
  always @(posedge core_clk) begin
    pps_seen <= pps;
    if (pps && !pps_seen) begin
      pps_rise_cycle <= core_cycles;
      pps_rises <= pps_rises + 1;
    end
    if (!pps && pps_seen) begin
      pps_fall_cycle <= core_cycles;
    end
  end

  // Record time-mark and reset-release instants
  always @(posedge time_mark) begin
    time_mark_cycle = core_cycles;
  end

  always @(posedge core_rst_n) begin
    core_release_cycle = core_cycles;
  end

  always @(posedge fe_rst_n) begin
    fe_release_cycle = fe_edges;
  end

  // Record the first accepted AXI4-Lite transfer after core reset
  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      axil_accepted <= 1'b0;
    end else if (!axil_accepted &&
                 ((s_axil_awvalid && s_axil_awready) ||
                  (s_axil_wvalid && s_axil_wready) ||
                  (s_axil_arvalid && s_axil_arready))) begin
      axil_accepted <= 1'b1;
      axil_first_accept_cycle <= core_cycles + 1;
    end
  end

  // Record the first cycle with an AXI4-Lite request after core reset
  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      axil_requested <= 1'b0;
    end else if (!axil_requested && (s_axil_awvalid || s_axil_wvalid || s_axil_arvalid)) begin
      axil_requested <= 1'b1;
      axil_first_valid_cycle <= core_cycles + 1;
    end
  end

  // Check that read data is known, naming the register
  logic [AXIL_ADDR_W-1:0] axil_read_address;

  always @(posedge core_clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      axil_read_address <= s_axil_araddr;
    end
    if (core_rst_n && s_axil_rvalid && $isunknown(s_axil_rdata)) begin
      $error("AXI4-Lite read of 0x%03x returned unknown data %h", axil_read_address, s_axil_rdata);
    end
  end

  // Record the first AXI4 request after core reset and any request inside reset
  assign axi_quiet = !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid);

  always @(posedge core_clk) begin
    if (!core_rst_n) begin
      axi_issued <= 1'b0;
      if (!axi_quiet) begin
        axi_issues_in_reset <= axi_issues_in_reset + 1;
      end
    end else if (!axi_issued && !axi_quiet) begin
      axi_issued <= 1'b1;
      axi_first_issue_cycle <= core_cycles + 1;
    end
  end

  // Count AXI4 write bursts and the beats accepted in the open one
  always @(posedge core_clk) begin
    if (m_axi_awvalid && m_axi_awready) begin
      axi_aw_accepts <= axi_aw_accepts + 1;
    end
    if (m_axi_wvalid && m_axi_wready) begin
      if (m_axi_wlast) begin
        axi_wlast_accepts <= axi_wlast_accepts + 1;
        axi_w_open_beats <= '0;
      end else begin
        axi_w_open_beats <= axi_w_open_beats + 1;
      end
    end
  end

  // Record the write bursts open when the core reset asserts
  always @(negedge core_rst_n) begin
    axi_aw_at_reset = axi_aw_accepts;
    axi_wlast_at_reset = axi_wlast_accepts;
    axi_open_beats_at_reset = axi_w_open_beats;
  end

  az_top #(
    .NUM_BANDS(NUM_BANDS),
    .HAS_WEIL (HAS_WEIL),
    .HAS_LOOP (HAS_LOOP)
  ) u_dut (
    .core_clk_i      (core_clk),
    .core_rst_ni     (core_rst_n),
    .fe_clk_i        (fe_clk),
    .fe_rst_ni       (fe_rst_n),
    .fe_valid_i      (fe_valid),
    .fe_sample_i     (fe_sample),
    .s_axil_awaddr_i (s_axil_awaddr),
    .s_axil_awprot_i (s_axil_awprot),
    .s_axil_awvalid_i(s_axil_awvalid),
    .s_axil_awready_o(s_axil_awready),
    .s_axil_wdata_i  (s_axil_wdata),
    .s_axil_wstrb_i  (s_axil_wstrb),
    .s_axil_wvalid_i (s_axil_wvalid),
    .s_axil_wready_o (s_axil_wready),
    .s_axil_bresp_o  (s_axil_bresp),
    .s_axil_bvalid_o (s_axil_bvalid),
    .s_axil_bready_i (s_axil_bready),
    .s_axil_araddr_i (s_axil_araddr),
    .s_axil_arprot_i (s_axil_arprot),
    .s_axil_arvalid_i(s_axil_arvalid),
    .s_axil_arready_o(s_axil_arready),
    .s_axil_rdata_o  (s_axil_rdata),
    .s_axil_rresp_o  (s_axil_rresp),
    .s_axil_rvalid_o (s_axil_rvalid),
    .s_axil_rready_i (s_axil_rready),
    .m_axi_awid_o    (m_axi_awid),
    .m_axi_awaddr_o  (m_axi_awaddr),
    .m_axi_awlen_o   (m_axi_awlen),
    .m_axi_awsize_o  (m_axi_awsize),
    .m_axi_awburst_o (m_axi_awburst),
    .m_axi_awlock_o  (m_axi_awlock),
    .m_axi_awcache_o (m_axi_awcache),
    .m_axi_awprot_o  (m_axi_awprot),
    .m_axi_awqos_o   (m_axi_awqos),
    .m_axi_awvalid_o (m_axi_awvalid),
    .m_axi_awready_i (m_axi_awready),
    .m_axi_wdata_o   (m_axi_wdata),
    .m_axi_wstrb_o   (m_axi_wstrb),
    .m_axi_wlast_o   (m_axi_wlast),
    .m_axi_wvalid_o  (m_axi_wvalid),
    .m_axi_wready_i  (m_axi_wready),
    .m_axi_bid_i     (m_axi_bid),
    .m_axi_bresp_i   (m_axi_bresp),
    .m_axi_bvalid_i  (m_axi_bvalid),
    .m_axi_bready_o  (m_axi_bready),
    .m_axi_arid_o    (m_axi_arid),
    .m_axi_araddr_o  (m_axi_araddr),
    .m_axi_arlen_o   (m_axi_arlen),
    .m_axi_arsize_o  (m_axi_arsize),
    .m_axi_arburst_o (m_axi_arburst),
    .m_axi_arlock_o  (m_axi_arlock),
    .m_axi_arcache_o (m_axi_arcache),
    .m_axi_arprot_o  (m_axi_arprot),
    .m_axi_arqos_o   (m_axi_arqos),
    .m_axi_arvalid_o (m_axi_arvalid),
    .m_axi_arready_i (m_axi_arready),
    .m_axi_rid_i     (m_axi_rid),
    .m_axi_rdata_i   (m_axi_rdata),
    .m_axi_rresp_i   (m_axi_rresp),
    .m_axi_rlast_i   (m_axi_rlast),
    .m_axi_rvalid_i  (m_axi_rvalid),
    .m_axi_rready_o  (m_axi_rready),
    .irq_o           (irq),
    .pps_o           (pps),
    .time_mark_i     (time_mark)
  );

endmodule
