// ----------------------------------------------------------------------------
// dn_resp_cut.v
// Flush CQE of an SRQ WQE cut by a QP error
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_cut (
    input wire clk,
    input wire rst,

    // SRQ WQE of a message cut by its QP's error
    input  wire                   s_cut_valid,
    output wire                   s_cut_ready,
    input  wire [`DN_RXCUT_W-1:0] s_cut_data,

    // flush CQE to the release stage, with the PSNs of the message's packets
    // committed before the cut, as the first and the distance to the last
    output reg                  m_cpl_valid,
    input  wire                 m_cpl_ready,
    output reg  [`DN_CPL_W-1:0] m_cpl_data,
    output reg  [`DN_PSN_W-1:0] m_cpl_first,
    output reg  [`DN_PSN_W-1:0] m_cpl_span
);

  // ==========================================================================
  // One cut at a time
  // ==========================================================================
  wire cut_take = s_cut_valid & s_cut_ready;

  assign s_cut_ready = ~m_cpl_valid;

  always @(posedge clk) begin
    if (rst) begin
      m_cpl_valid <= 1'b0;
    end else if (cut_take) begin
      m_cpl_valid <= 1'b1;
    end else if (m_cpl_ready) begin
      m_cpl_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Flush CQE
  // ==========================================================================
  // Every packet before the last carries one PMTU, so the offset counts the
  // packets committed, and at least the first one was.
  wire [`DN_PSN_W-1:0] cut_epsn = s_cut_data[`DN_RXCUT_EPSN];
  wire [         31:0] cut_offset = s_cut_data[`DN_RXCUT_OFFSET];
  wire [          3:0] mtu_shift = {1'b0, s_cut_data[`DN_RXCUT_PMTU]} + 4'd7;
  // a message of at most 2^31 bytes has fewer than 2^24 packets
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         31:0] cut_packets = cut_offset >> mtu_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (cut_take) begin
      m_cpl_first <= cut_epsn - cut_packets[`DN_PSN_W-1:0];
      m_cpl_span  <= cut_packets[`DN_PSN_W-1:0] - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (cut_take) begin
      m_cpl_data                  <= {`DN_CPL_W{1'b0}};
      m_cpl_data[`DN_CPL_QPN]     <= s_cut_data[`DN_RXCUT_QPN];
      m_cpl_data[`DN_CPL_CQN]     <= s_cut_data[`DN_RXCUT_RCQN];
      m_cpl_data[`DN_CPL_OPCODE]  <= `DN_CQE_OP_RECV;
      m_cpl_data[`DN_CPL_STATUS]  <= `DN_CQS_WR_FLUSH_ERR;
      m_cpl_data[`DN_CPL_INDEX]   <= s_cut_data[`DN_RXCUT_INDEX];
      m_cpl_data[`DN_CPL_FLAGS]   <= 8'd1 << `DN_CQEF_SRQ;
      m_cpl_data[`DN_CPL_SRQN]    <= s_cut_data[`DN_RXCUT_SRQN];
    end
  end

endmodule
