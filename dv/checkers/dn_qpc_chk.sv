// ----------------------------------------------------------------------------
// dn_qpc_chk.sv
// Context cache handshake and pin checks
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_chk (
    input wire                    clk,
    input wire                    rst,
    input wire                    s_wctx_valid,
    input wire                    s_wctx_ready,
    input wire [`DN_CTXREQ_W-1:0] s_wctx_data,
    input wire                    m_wctx_rsp_valid,
    input wire [`DN_CTXRSP_W-1:0] m_wctx_rsp_data,
    input wire                    s_sctx_valid,
    input wire                    s_sctx_ready,
    input wire [`DN_CTXREQ_W-1:0] s_sctx_data,
    input wire                    m_sctx_rsp_valid,
    input wire [`DN_CTXRSP_W-1:0] m_sctx_rsp_data,
    input wire                    s_cctx_valid,
    input wire                    s_cctx_ready,
    input wire [`DN_CTXREQ_W-1:0] s_cctx_data,
    input wire                    m_cctx_rsp_valid,
    input wire [`DN_CTXRSP_W-1:0] m_cctx_rsp_data,
    input wire                    s_rctx_valid,
    input wire                    s_rctx_ready,
    input wire [`DN_CTXREQ_W-1:0] s_rctx_data,
    input wire                    m_rctx_rsp_valid,
    input wire [`DN_CTXRSP_W-1:0] m_rctx_rsp_data,
    input wire                    s_qpst_valid,
    input wire                    s_qpst_ready,
    input wire [  `DN_QPST_W-1:0] s_qpst_data,
    input wire                    m_ctxrd_valid,
    input wire                    m_ctxrd_ready,
    input wire [ `DN_RDREQ_W-1:0] m_ctxrd_data,
    input wire                    m_ctxwr_valid,
    input wire                    m_ctxwr_ready,
    input wire [`DN_WRBEAT_W-1:0] m_ctxwr_data,
    input wire                    s_wunpin_valid,
    input wire [ `DN_UNPIN_W-1:0] s_wunpin_data,
    input wire                    s_bunpin_valid,
    input wire [ `DN_UNPIN_W-1:0] s_bunpin_data,
    input wire                    s_xunpin_valid,
    input wire [ `DN_UNPIN_W-1:0] s_xunpin_data,
    input wire                    s_punpin_valid,
    input wire [ `DN_UNPIN_W-1:0] s_punpin_data,
    input wire                    s_cunpin_valid,
    input wire [ `DN_UNPIN_W-1:0] s_cunpin_data,
    input wire [  `DN_CSLOTS-1:0] long_vec,
    input wire [  `DN_CSLOTS-1:0] pinned_vec,
    input wire [  `DN_CSLOTS-1:0] slot_valid,
    input wire [  `DN_CSLOTS-1:0] slot_reserved,
    input wire [  `DN_CSLOTS-1:0] slot_kept,
    input wire                    fill_done,
    input wire [ `DN_CSLOT_W-1:0] fill_slot
);

  // ==========================================================================
  // Handshakes hold until taken
  // ==========================================================================
  property hold(valid, ready, data);
    @(posedge clk) disable iff (rst) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_wctx_hold :
  assert property (hold(s_wctx_valid, s_wctx_ready, s_wctx_data));
  a_sctx_hold :
  assert property (hold(s_sctx_valid, s_sctx_ready, s_sctx_data));
  a_cctx_hold :
  assert property (hold(s_cctx_valid, s_cctx_ready, s_cctx_data));
  a_rctx_hold :
  assert property (hold(s_rctx_valid, s_rctx_ready, s_rctx_data));
  a_qpst_hold :
  assert property (hold(s_qpst_valid, s_qpst_ready, s_qpst_data));
  a_ctxrd_hold :
  assert property (hold(m_ctxrd_valid, m_ctxrd_ready, m_ctxrd_data));
  a_ctxwr_hold :
  assert property (hold(m_ctxwr_valid, m_ctxwr_ready, m_ctxwr_data));

  // no transfer is taken in reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !s_wctx_ready && !s_sctx_ready &&
                                  !s_cctx_ready && !s_rctx_ready && !s_qpst_ready &&
                                  !m_ctxrd_valid && !m_ctxwr_valid && !m_wctx_rsp_valid &&
                                  !m_rctx_rsp_valid);

  // ==========================================================================
  // Pins and ways
  // ==========================================================================
  genvar g;
  generate
    for (g = 0; g < `DN_QPC_SETS; g = g + 1) begin : g_set
      wire [3:0] long_ways = long_vec[4*g+:4] & slot_valid[4*g+:4];
      a_long_quota :
      assert property (@(posedge clk) disable iff (rst) 1'b1 |-> !(&long_ways));
    end
    for (g = 0; g < `DN_CSLOTS; g = g + 1) begin : g_slot
      a_pinned_valid :
      assert property (@(posedge clk) disable iff (rst)
        pinned_vec[g] |-> slot_valid[g] && !slot_reserved[g]);
    end
  endgenerate

  // a long unpin only where a long pin is held
  a_long_unpin :
  assert property (@(posedge clk) disable iff (rst)
    s_wunpin_valid && s_wunpin_data[`DN_UNPIN_PIN] == `DN_PIN_LONG |->
      long_vec[s_wunpin_data[`DN_UNPIN_CSLOT]]);

  // a short unpin only where a pin is held
  property short_unpin(logic valid, logic [`DN_UNPIN_W-1:0] data);
    @(posedge clk) disable iff (rst) valid && data[`DN_UNPIN_PIN] == `DN_PIN_SHORT |->
      pinned_vec[data[`DN_UNPIN_CSLOT]];
  endproperty

  a_bunpin :
  assert property (short_unpin(s_bunpin_valid, s_bunpin_data));
  a_xunpin :
  assert property (short_unpin(s_xunpin_valid, s_xunpin_data));
  a_punpin :
  assert property (short_unpin(s_punpin_valid, s_punpin_data));
  a_cunpin :
  assert property (short_unpin(s_cunpin_valid, s_cunpin_data));

  // ==========================================================================
  // Kept slots lapse
  // ==========================================================================
  // Kept slots are sampled every 1,024 cycles. A keep lasts at most 2,048
  // cycles, so no keep is seen at three samples in a row, and a new fill of
  // the slot starts a new keep.
  reg  [           9:0] sample_count_reg;
  reg  [`DN_CSLOTS-1:0] kept_once_reg;
  reg  [`DN_CSLOTS-1:0] kept_twice_reg;
  wire                  sample = sample_count_reg == 10'd1023;

  always @(posedge clk) begin
    if (rst) begin
      sample_count_reg <= 10'd0;
      kept_once_reg    <= '0;
      kept_twice_reg   <= '0;
    end else begin
      sample_count_reg <= sample_count_reg + 10'd1;
      if (sample) begin
        kept_once_reg  <= slot_kept;
        kept_twice_reg <= slot_kept & kept_once_reg;
      end
      if (fill_done) begin
        kept_once_reg[fill_slot]  <= 1'b0;
        kept_twice_reg[fill_slot] <= 1'b0;
      end
    end
  end

  a_keep_lapses :
  assert property (@(posedge clk) disable iff (rst) sample |-> !(|(slot_kept & kept_twice_reg)));

  // ==========================================================================
  // Responses only for outstanding requests
  // ==========================================================================
  reg  [255:0] open_reg  [0:3];
  wire         take      [0:3];
  wire [  7:0] take_tag  [0:3];
  wire         answer    [0:3];
  wire [  7:0] answer_tag[0:3];

  assign take[0]       = s_wctx_valid && s_wctx_ready;
  assign take[1]       = s_sctx_valid && s_sctx_ready;
  assign take[2]       = s_cctx_valid && s_cctx_ready;
  assign take[3]       = s_rctx_valid && s_rctx_ready;
  assign take_tag[0]   = s_wctx_data[`DN_CTXREQ_TAG];
  assign take_tag[1]   = s_sctx_data[`DN_CTXREQ_TAG];
  assign take_tag[2]   = s_cctx_data[`DN_CTXREQ_TAG];
  assign take_tag[3]   = s_rctx_data[`DN_CTXREQ_TAG];
  assign answer[0]     = m_wctx_rsp_valid;
  assign answer[1]     = m_sctx_rsp_valid;
  assign answer[2]     = m_cctx_rsp_valid;
  assign answer[3]     = m_rctx_rsp_valid;
  assign answer_tag[0] = m_wctx_rsp_data[`DN_CTXRSP_TAG];
  assign answer_tag[1] = m_sctx_rsp_data[`DN_CTXRSP_TAG];
  assign answer_tag[2] = m_cctx_rsp_data[`DN_CTXRSP_TAG];
  assign answer_tag[3] = m_rctx_rsp_data[`DN_CTXRSP_TAG];

  always @(posedge clk) begin
    for (int c = 0; c < 4; c++) begin
      if (rst) begin
        open_reg[c] <= '0;
      end else begin
        if (answer[c]) open_reg[c][answer_tag[c]] <= 1'b0;
        if (take[c]) open_reg[c][take_tag[c]] <= 1'b1;
      end
    end
  end

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_client
      a_answer_open :
      assert property (@(posedge clk) disable iff (rst) answer[g] |-> open_reg[g][answer_tag[g]]);
      a_take_new :
      assert property (@(posedge clk) disable iff (rst) take[g] |-> !open_reg[g][take_tag[g]]);
    end
  endgenerate


endmodule
