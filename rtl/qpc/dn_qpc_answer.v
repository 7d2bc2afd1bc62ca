// ----------------------------------------------------------------------------
// dn_qpc_answer.v
// Lookup answers and connection segment reads
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_answer (
    input  wire                      clk,
    input  wire                      rst,
    // transmit side answers
    input  wire                      tx_valid,
    input  wire [               2:0] tx_source,
    input  wire [               1:0] tx_status,
    input  wire [   `DN_CSLOT_W-1:0] tx_slot,
    input  wire [     `DN_QPS_W-1:0] tx_state,
    input  wire [               7:0] tx_tag,
    input  wire [     `DN_QPN_W-1:0] tx_qpn,
    output wire                      tx_rsp_valid,
    output wire [               2:0] tx_rsp_source,
    output wire [  `DN_CTXRSP_W-1:0] tx_rsp_data,
    // receive side answers
    input  wire                      rx_valid,
    input  wire [               1:0] rx_status,
    input  wire [   `DN_CSLOT_W-1:0] rx_slot,
    input  wire [     `DN_QPS_W-1:0] rx_state,
    input  wire [               7:0] rx_tag,
    input  wire [     `DN_QPN_W-1:0] rx_qpn,
    output wire                      rx_rsp_valid,
    output wire [  `DN_CTXRSP_W-1:0] rx_rsp_data,
    // connection segments
    input  wire                      fill_write,
    input  wire [   `DN_CSLOT_W-1:0] fill_slot,
    input  wire [`DN_QPC_CONN_W-1:0] fill_conn,
    input  wire                      s_bconn_valid,
    output wire                      s_bconn_ready,
    input  wire [   `DN_CSLOT_W-1:0] s_bconn_data,
    output wire                      m_bconn_rsp_valid,
    output wire [`DN_QPC_CONN_W-1:0] m_bconn_rsp_data,
    input  wire                      s_rconn_valid,
    output wire                      s_rconn_ready,
    input  wire [   `DN_CSLOT_W-1:0] s_rconn_data,
    output wire                      m_rconn_rsp_valid,
    output wire [`DN_QPC_CONN_W-1:0] m_rconn_rsp_data
);

  localparam SLOT_W = `DN_CSLOT_W;

  wire                      tx_conn_rd;
  wire [        SLOT_W-1:0] tx_conn_slot;
  wire [`DN_QPC_CONN_W-1:0] tx_conn;
  wire                      rx_conn_rd;
  wire [        SLOT_W-1:0] rx_conn_slot;
  wire [`DN_QPC_CONN_W-1:0] rx_conn;
  // the receive side answers one client only
  // slang lint_off unused-but-set-net
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               2:0] rx_rsp_source;
  /* verilator lint_on UNUSEDSIGNAL */
  // slang lint_on unused-but-set-net

  // ==========================================================================
  // Answer stages
  // ==========================================================================
  dn_qpc_rsp u_tx_rsp (
      .clk         (clk),
      .rst         (rst),
      .s_valid     (tx_valid),
      .s_source    (tx_source),
      .s_status    (tx_status),
      .s_slot      (tx_slot),
      .s_state     (tx_state),
      .s_tag       (tx_tag),
      .s_qpn       (tx_qpn),
      .conn_rd_en  (tx_conn_rd),
      .conn_rd_slot(tx_conn_slot),
      .conn_rd_data(tx_conn),
      .m_valid     (tx_rsp_valid),
      .m_source    (tx_rsp_source),
      .m_data      (tx_rsp_data)
  );

  dn_qpc_rsp u_rx_rsp (
      .clk         (clk),
      .rst         (rst),
      .s_valid     (rx_valid),
      .s_source    (`DN_QPCSRC_RCTX),
      .s_status    (rx_status),
      .s_slot      (rx_slot),
      .s_state     (rx_state),
      .s_tag       (rx_tag),
      .s_qpn       (rx_qpn),
      .conn_rd_en  (rx_conn_rd),
      .conn_rd_slot(rx_conn_slot),
      .conn_rd_data(rx_conn),
      .m_valid     (rx_rsp_valid),
      .m_source    (rx_rsp_source),
      .m_data      (rx_rsp_data)
  );

  // ==========================================================================
  // Connection segments
  // ==========================================================================
  dn_qpc_conn u_conn (
      .clk              (clk),
      .rst              (rst),
      .wr_en            (fill_write),
      .wr_slot          (fill_slot),
      .wr_data          (fill_conn),
      .tx_rd_en         (tx_conn_rd),
      .tx_rd_slot       (tx_conn_slot),
      .tx_rd_data       (tx_conn),
      .rx_rd_en         (rx_conn_rd),
      .rx_rd_slot       (rx_conn_slot),
      .rx_rd_data       (rx_conn),
      .s_bconn_valid    (s_bconn_valid),
      .s_bconn_ready    (s_bconn_ready),
      .s_bconn_data     (s_bconn_data),
      .m_bconn_rsp_valid(m_bconn_rsp_valid),
      .m_bconn_rsp_data (m_bconn_rsp_data),
      .s_rconn_valid    (s_rconn_valid),
      .s_rconn_ready    (s_rconn_ready),
      .s_rconn_data     (s_rconn_data),
      .m_rconn_rsp_valid(m_rconn_rsp_valid),
      .m_rconn_rsp_data (m_rconn_rsp_data)
  );

endmodule
