// Known control outputs after reset

`include "az_assert.svh"

module az_known_check
  import az_pkg::*;
#(
    parameter int unsigned MIN_CYCLES = 300
) (
    input logic core_clk_i,
    input logic core_rst_ni,

    input logic       s_axil_awready_o,
    input logic       s_axil_wready_o,
    input logic [1:0] s_axil_bresp_o,
    input logic       s_axil_bvalid_o,
    input logic       s_axil_arready_o,
    input logic [1:0] s_axil_rresp_o,
    input logic       s_axil_rvalid_o,

    input logic [    AXI_ID_W-1:0] m_axi_awid_o,
    input logic [  AXI_ADDR_W-1:0] m_axi_awaddr_o,
    input logic [             7:0] m_axi_awlen_o,
    input logic [             2:0] m_axi_awsize_o,
    input logic [             1:0] m_axi_awburst_o,
    input logic                    m_axi_awlock_o,
    input logic [             3:0] m_axi_awcache_o,
    input logic [             2:0] m_axi_awprot_o,
    input logic [             3:0] m_axi_awqos_o,
    input logic                    m_axi_awvalid_o,
    input logic [  AXI_DATA_W-1:0] m_axi_wdata_o,
    input logic [AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    input logic                    m_axi_wlast_o,
    input logic                    m_axi_wvalid_o,
    input logic                    m_axi_bready_o,
    input logic [    AXI_ID_W-1:0] m_axi_arid_o,
    input logic [  AXI_ADDR_W-1:0] m_axi_araddr_o,
    input logic [             7:0] m_axi_arlen_o,
    input logic [             2:0] m_axi_arsize_o,
    input logic [             1:0] m_axi_arburst_o,
    input logic                    m_axi_arlock_o,
    input logic [             3:0] m_axi_arcache_o,
    input logic [             2:0] m_axi_arprot_o,
    input logic [             3:0] m_axi_arqos_o,
    input logic                    m_axi_arvalid_o,
    input logic                    m_axi_rready_o,

    input logic irq_o,
    input logic pps_o
);

  // Register port handshakes and responses
  `AZ_ASSERT_INIT(az_s_axil_awready_known, core_clk_i, core_rst_ni, !$isunknown(s_axil_awready_o))
  `AZ_ASSERT_INIT(az_s_axil_wready_known, core_clk_i, core_rst_ni, !$isunknown(s_axil_wready_o))
  `AZ_ASSERT_INIT(az_s_axil_bvalid_known, core_clk_i, core_rst_ni, !$isunknown(s_axil_bvalid_o))
  `AZ_ASSERT_INIT(az_s_axil_bresp_known, core_clk_i, core_rst_ni, !$isunknown(s_axil_bresp_o))
  `AZ_ASSERT_INIT(az_s_axil_arready_known, core_clk_i, core_rst_ni, !$isunknown(s_axil_arready_o))
  `AZ_ASSERT_INIT(az_s_axil_rvalid_known, core_clk_i, core_rst_ni, !$isunknown(s_axil_rvalid_o))
  `AZ_ASSERT_INIT(az_s_axil_rresp_known, core_clk_i, core_rst_ni, !$isunknown(s_axil_rresp_o))

  // Memory port handshakes
  `AZ_ASSERT_INIT(az_m_axi_awvalid_known, core_clk_i, core_rst_ni, !$isunknown(m_axi_awvalid_o))
  `AZ_ASSERT_INIT(az_m_axi_wvalid_known, core_clk_i, core_rst_ni, !$isunknown(m_axi_wvalid_o))
  `AZ_ASSERT_INIT(az_m_axi_wlast_known, core_clk_i, core_rst_ni, !$isunknown(m_axi_wlast_o))
  `AZ_ASSERT_INIT(az_m_axi_bready_known, core_clk_i, core_rst_ni, !$isunknown(m_axi_bready_o))
  `AZ_ASSERT_INIT(az_m_axi_arvalid_known, core_clk_i, core_rst_ni, !$isunknown(m_axi_arvalid_o))
  `AZ_ASSERT_INIT(az_m_axi_rready_known, core_clk_i, core_rst_ni, !$isunknown(m_axi_rready_o))

  // Interrupt and PPS
  `AZ_ASSERT_INIT(az_irq_known, core_clk_i, core_rst_ni, !$isunknown(irq_o))
  `AZ_ASSERT_INIT(az_pps_known, core_clk_i, core_rst_ni, !$isunknown(pps_o))

  // Request fields while their valid is asserted
  `AZ_ASSERT_INIT(az_m_axi_aw_known, core_clk_i, core_rst_ni,
                  m_axi_awvalid_o |-> !$isunknown
                  ({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o,
                    m_axi_awlock_o, m_axi_awcache_o, m_axi_awprot_o, m_axi_awqos_o}))
  `AZ_ASSERT_INIT(az_m_axi_w_known, core_clk_i, core_rst_ni,
                  m_axi_wvalid_o |-> !$isunknown({m_axi_wdata_o, m_axi_wstrb_o}))
  `AZ_ASSERT_INIT(az_m_axi_ar_known, core_clk_i, core_rst_ni,
                  m_axi_arvalid_o |-> !$isunknown
                  ({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o,
                    m_axi_arlock_o, m_axi_arcache_o, m_axi_arprot_o, m_axi_arqos_o}))

  // Count the checked cycles and report the first edge after each release
  longint unsigned checked_cycles;
  logic in_reset_q;

  initial begin
    checked_cycles = 0;
    in_reset_q = 1'b1;
  end

  always @(posedge core_clk_i) begin
    if (core_rst_ni) begin
      if (in_reset_q) begin
        $display("known check: reset released, control outputs checked from time %0t", $time);
      end
      checked_cycles <= checked_cycles + 1;
    end
    in_reset_q <= !core_rst_ni;
  end

  // Fail a run that ended before the check saw enough cycles
  final begin
    $display("known check: %0d core cycles checked out of reset", checked_cycles);
    if (checked_cycles < MIN_CYCLES) begin
      $error("known check saw only %0d core cycles out of reset, fewer than %0d", checked_cycles,
             MIN_CYCLES);
    end
  end

endmodule
