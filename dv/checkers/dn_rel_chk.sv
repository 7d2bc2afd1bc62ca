// ----------------------------------------------------------------------------
// dn_rel_chk.sv
// Reliability handshakes, retirement order, write bursts
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_chk (
    input wire                     clk,
    input wire                     rst,
    input wire                     s_rxrsp_valid,
    input wire                     s_rxrsp_ready,
    input wire [  `DN_RXPKT_W-1:0] s_rxrsp_data,
    input wire                     s_wpsn_valid,
    input wire                     s_wpsn_ready,
    input wire [   `DN_WPSN_W-1:0] s_wpsn_data,
    input wire                     m_rcmd_valid,
    input wire                     m_rcmd_ready,
    input wire [   `DN_RCMD_W-1:0] m_rcmd_data,
    input wire                     m_scpl_valid,
    input wire                     m_scpl_ready,
    input wire [    `DN_CPL_W-1:0] m_scpl_data,
    input wire                     m_relerr_valid,
    input wire                     m_relerr_ready,
    input wire [    `DN_CPL_W-1:0] m_relerr_data,
    input wire                     m_lwrd_valid,
    input wire                     m_lwrd_ready,
    input wire [ `DN_WRDREQ_W-1:0] m_lwrd_data,
    input wire                     m_lkey_valid,
    input wire                     m_lkey_ready,
    input wire [   `DN_KREQ_W-1:0] m_lkey_data,
    input wire                     m_rxrd_rel_valid,
    input wire                     m_rxrd_rel_ready,
    input wire [   `DN_RXRD_W-1:0] m_rxrd_rel_data,
    input wire                     m_relwr_valid,
    input wire                     m_relwr_ready,
    input wire [ `DN_WRBEAT_W-1:0] m_relwr_data,
    input wire                     m_rxdone_rel_valid,
    input wire                     s_dynfill_valid,
    input wire [`DN_DYNFILL_W-1:0] s_dynfill_data,
    input wire                     s_dyngather_valid,
    input wire [`DN_QPC_DYN_W-1:0] m_gather_data,
    input wire                     s_qperr_valid
);

  // ==========================================================================
  // Handshakes hold until taken
  // ==========================================================================
  property hold(valid, ready, data);
    @(posedge clk) disable iff (rst) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_rxrsp_hold :
  assert property (hold(s_rxrsp_valid, s_rxrsp_ready, s_rxrsp_data));
  a_wpsn_hold :
  assert property (hold(s_wpsn_valid, s_wpsn_ready, s_wpsn_data));
  a_rcmd_hold :
  assert property (hold(m_rcmd_valid, m_rcmd_ready, m_rcmd_data));
  a_scpl_hold :
  assert property (hold(m_scpl_valid, m_scpl_ready, m_scpl_data));
  a_relerr_hold :
  assert property (hold(m_relerr_valid, m_relerr_ready, m_relerr_data));
  a_lwrd_hold :
  assert property (hold(m_lwrd_valid, m_lwrd_ready, m_lwrd_data));
  a_lkey_hold :
  assert property (hold(m_lkey_valid, m_lkey_ready, m_lkey_data));
  a_rxrd_hold :
  assert property (hold(m_rxrd_rel_valid, m_rxrd_rel_ready, m_rxrd_rel_data));
  a_relwr_hold :
  assert property (hold(m_relwr_valid, m_relwr_ready, m_relwr_data));

  // a write burst is one to four beats inside 512 bytes, LAST on its last
  int burst_left_reg = 0;
  wire relwr_take = m_relwr_valid && m_relwr_ready;
  wire [2:0] burst_beats = m_relwr_data[`DN_WRBEAT_BEATS];
  wire [63:0] burst_address = m_relwr_data[`DN_WRBEAT_ADDR];

  always @(posedge clk) begin
    if (rst) begin
      burst_left_reg <= 0;
    end else if (relwr_take) begin
      burst_left_reg <= (burst_left_reg == 0 ? int'(burst_beats) : burst_left_reg) - 1;
    end
  end

  a_burst_shape :
  assert property (@(posedge clk) disable iff (rst) relwr_take && burst_left_reg == 0 |->
      burst_beats >= 3'd1 && burst_beats <= 3'd4 && burst_address[6:0] == 7'd0 &&
      {1'b0, burst_address[8:7]} + burst_beats <= 4'd4);

  a_burst_last :
  assert property (@(posedge clk) disable iff (rst) relwr_take |->
      m_relwr_data[`DN_WRBEAT_LAST] == ((burst_left_reg == 0 ? int'(burst_beats) : burst_left_reg)
      == 1));

  bit reset_edge_reg = 1'b0;

  always @(posedge clk) reset_edge_reg <= rst;

  a_reset_quiet :
  assert property (@(posedge clk)
    rst && reset_edge_reg |-> !s_rxrsp_ready && !s_wpsn_ready && !m_rcmd_valid &&
      !m_scpl_valid && !m_relerr_valid && !m_lwrd_valid && !m_lkey_valid && !m_rxrd_rel_valid &&
      !m_relwr_valid && !m_rxdone_rel_valid);

  // the gather answer is zero outside its cycle
  a_gather_quiet :
  assert property (@(posedge clk) disable iff (rst) !$past(
      s_dyngather_valid, 3
  ) |-> m_gather_data == '0);

  // ==========================================================================
  // Retirement in post order, PSN ranges contiguous
  // ==========================================================================
  int order_reg[int][$];
  logic [23:0] next_psn_reg[int];

  wire range_take = s_wpsn_valid && s_wpsn_ready;
  wire [10:0] range_cslot = s_wpsn_data[`DN_WPSN_CSLOT];
  wire [23:0] range_first = s_wpsn_data[`DN_WPSN_FIRST_PSN];
  wire [23:0] range_last = s_wpsn_data[`DN_WPSN_LAST_PSN];
  wire [23:0] range_span = range_last - range_first;
  wire retire = m_rcmd_valid && m_rcmd_ready && m_rcmd_data[`DN_RCMD_KIND] == `DN_RCMDK_RETIRE;
  wire [10:0] retire_cslot = m_rcmd_data[`DN_RCMD_CSLOT];
  wire [8:0] retire_wslot = m_rcmd_data[`DN_RCMD_WSLOT];

  bit retire_in_order;
  bit range_contiguous;

  always @* begin
    retire_in_order = order_reg.exists(int'(retire_cslot)) && order_reg[int'(retire_cslot)].size()
        != 0 && order_reg[int'(retire_cslot)][0] == int'(retire_wslot);
    range_contiguous = !next_psn_reg.exists(int'(range_cslot)) ||
        next_psn_reg[int'(range_cslot)] == range_first;
  end

  always @(posedge clk) begin
    if (rst) begin
      order_reg.delete();
      next_psn_reg.delete();
    end else begin
      if (s_dynfill_valid) begin
        next_psn_reg.delete(int'(s_dynfill_data[`DN_DYNFILL_CSLOT]));
      end
      if (retire && retire_in_order) begin
        void'(order_reg[int'(retire_cslot)].pop_front());
      end
      if (range_take) begin
        order_reg[int'(range_cslot)].push_back(int'(s_wpsn_data[`DN_WPSN_WSLOT]));
        next_psn_reg[int'(range_cslot)] = range_last + 24'd1;
      end
    end
  end

  a_retire_order :
  assert property (@(posedge clk) disable iff (rst) retire |-> retire_in_order);

  a_range_contiguous :
  assert property (@(posedge clk) disable iff (rst) range_take |-> range_contiguous);

  // a range spans less than half the PSN space
  a_range_span :
  assert property (@(posedge clk) disable iff (rst) range_take |-> !range_span[23]);

endmodule

bind dn_rel dn_rel_chk chk (
    .clk               (clk),
    .rst               (rst),
    .s_rxrsp_valid     (s_rxrsp_valid),
    .s_rxrsp_ready     (s_rxrsp_ready),
    .s_rxrsp_data      (s_rxrsp_data),
    .s_wpsn_valid      (s_wpsn_valid),
    .s_wpsn_ready      (s_wpsn_ready),
    .s_wpsn_data       (s_wpsn_data),
    .m_rcmd_valid      (m_rcmd_valid),
    .m_rcmd_ready      (m_rcmd_ready),
    .m_rcmd_data       (m_rcmd_data),
    .m_scpl_valid      (m_scpl_valid),
    .m_scpl_ready      (m_scpl_ready),
    .m_scpl_data       (m_scpl_data),
    .m_relerr_valid    (m_relerr_valid),
    .m_relerr_ready    (m_relerr_ready),
    .m_relerr_data     (m_relerr_data),
    .m_lwrd_valid      (m_lwrd_valid),
    .m_lwrd_ready      (m_lwrd_ready),
    .m_lwrd_data       (m_lwrd_data),
    .m_lkey_valid      (m_lkey_valid),
    .m_lkey_ready      (m_lkey_ready),
    .m_lkey_data       (m_lkey_data),
    .m_rxrd_rel_valid  (m_rxrd_rel_valid),
    .m_rxrd_rel_ready  (m_rxrd_rel_ready),
    .m_rxrd_rel_data   (m_rxrd_rel_data),
    .m_relwr_valid     (m_relwr_valid),
    .m_relwr_ready     (m_relwr_ready),
    .m_relwr_data      (m_relwr_data),
    .m_rxdone_rel_valid(m_rxdone_rel_valid),
    .s_dynfill_valid   (s_dynfill_valid),
    .s_dynfill_data    (s_dynfill_data),
    .s_dyngather_valid (s_dyngather_valid),
    .m_gather_data     (m_gather_data),
    .s_qperr_valid     (s_qperr_valid)
);
