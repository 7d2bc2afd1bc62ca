// ----------------------------------------------------------------------------
// dn_rnic_chk.sv
// Bound assertions on the top-level ports
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rnic_chk (
    input logic clk,
    input logic rst,
    input logic engine_init_done,
    input logic fatal,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_rready,
    input logic m_axis_tx_tvalid,
    input logic s_axis_rx_tready
);

  // ==========================================================================
  // Reset and initialization
  // ==========================================================================
  ports_quiet_in_reset :
  assert property (@(posedge clk)
      rst |-> !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready &&
      !s_axil_rvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m_axi_arvalid &&
      !m_axi_rready && !m_axis_tx_tvalid && !s_axis_rx_tready)
  else $error("dn_rnic: a valid or ready output is high during reset");

  ports_closed_before_init :
  assert property (@(posedge clk)
      !engine_init_done |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m_axi_arvalid && !m_axi_rready &&
      !m_axis_tx_tvalid && !s_axis_rx_tready)
  else $error("dn_rnic: a port takes or offers a transfer before initialization ends");

  // ==========================================================================
  // Fatal stop
  // ==========================================================================
  rx_closed_after_fatal :
  assert property (@(posedge clk) disable iff (rst) fatal |-> !s_axis_rx_tready)
  else $error("dn_rnic: receive stream open after a fatal error");

endmodule

bind dn_rnic dn_rnic_chk dn_rnic_chk_inst (
    .clk             (clk),
    .rst             (rst),
    .engine_init_done(engine_init_done),
    .fatal           (fatal),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wready   (s_axil_wready),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_rvalid   (s_axil_rvalid),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_bready    (m_axi_bready),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_rready    (m_axi_rready),
    .m_axis_tx_tvalid(m_axis_tx_tvalid),
    .s_axis_rx_tready(s_axis_rx_tready)
);
