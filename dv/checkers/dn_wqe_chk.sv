// ----------------------------------------------------------------------------
// dn_wqe_chk.sv
// Prefetcher handshake, budget and pin checks
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_wqe_chk (
    input wire                    clk,
    input wire                    rst,
    input wire                    s_act_valid,
    input wire                    s_act_ready,
    input wire [   `DN_ACT_W-1:0] s_act_data,
    input wire                    m_actreq_valid,
    input wire                    m_actreq_ready,
    input wire [`DN_ACTREQ_W-1:0] m_actreq_data,
    input wire                    m_wctx_valid,
    input wire                    m_wctx_ready,
    input wire [`DN_CTXREQ_W-1:0] m_wctx_data,
    input wire                    s_wctx_rsp_valid,
    input wire [`DN_CTXRSP_W-1:0] s_wctx_rsp_data,
    input wire                    m_wqev_valid,
    input wire                    m_wqev_ready,
    input wire [  `DN_WQEV_W-1:0] m_wqev_data,
    input wire                    s_wfree_valid,
    input wire                    s_wfree_ready,
    input wire [ `DN_WFREE_W-1:0] s_wfree_data,
    input wire                    m_wqerd_valid,
    input wire                    m_wqerd_ready,
    input wire [ `DN_RDREQ_W-1:0] m_wqerd_data,
    input wire                    s_wqerd_rsp_valid,
    input wire [ `DN_RDDAT_W-1:0] s_wqerd_rsp_data,
    input wire                    m_touch_valid,
    input wire [             7:0] visit_busy_reg,
    input wire [            15:0] fetch_valid,
    input wire                    spare_valid,
    input wire                    f_alone,
    input wire                    free_use_zero,
    input wire [            79:0] class_use,
    input wire [  `DN_CSLOTS-1:0] pinned_reg,
    input wire [  `DN_CSLOTS-1:0] parked_reg,
    input wire                    d_write,
    input wire                    d_in_range_reg,
    input wire [ `DN_CSLOT_W-1:0] d_cslot,
    input wire                    park_now,
    input wire [ `DN_CSLOT_W-1:0] f3_cslot_reg
);

  // ==========================================================================
  // Handshakes hold until taken
  // ==========================================================================
  property hold(valid, ready, data);
    @(posedge clk) disable iff (rst) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_act_hold :
  assert property (hold(s_act_valid, s_act_ready, s_act_data));
  a_actreq_hold :
  assert property (hold(m_actreq_valid, m_actreq_ready, m_actreq_data));
  a_wctx_hold :
  assert property (hold(m_wctx_valid, m_wctx_ready, m_wctx_data));
  a_wqev_hold :
  assert property (hold(m_wqev_valid, m_wqev_ready, m_wqev_data));
  a_wfree_hold :
  assert property (hold(s_wfree_valid, s_wfree_ready, s_wfree_data));
  a_wqerd_hold :
  assert property (hold(m_wqerd_valid, m_wqerd_ready, m_wqerd_data));

  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !s_act_ready && !s_wfree_ready &&
                                  !m_actreq_valid && !m_wctx_valid && !m_wqev_valid &&
                                  !m_wqerd_valid && !m_touch_valid);

  // a key touch follows a landing beat, one at most
  a_touch_landed :
  assert property (@(posedge clk) disable iff (rst) m_touch_valid |-> $past(s_wqerd_rsp_valid));

  // ==========================================================================
  // Responses only for outstanding requests
  // ==========================================================================
  a_ctx_open :
  assert property (@(posedge clk) disable iff (rst)
    s_wctx_rsp_valid |-> visit_busy_reg[s_wctx_rsp_data[18:16]]);
  a_read_open :
  assert property (@(posedge clk) disable iff (rst)
    s_wqerd_rsp_valid |-> fetch_valid[s_wqerd_rsp_data[1035:1032]]);
  // every landing beat finds a free WQE slot already searched out
  a_land_spare :
  assert property (@(posedge clk) disable iff (rst) s_wqerd_rsp_valid |-> spare_valid);

  // ==========================================================================
  // Slot counts
  // ==========================================================================
  a_use_positive :
  assert property (@(posedge clk) disable iff (rst) f_alone |-> !free_use_zero);

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_class
      a_class_share :
      assert property (@(posedge clk) disable iff (rst) 1'b1 |-> class_use[10*g+:10] <= 10'd384);
    end
  endgenerate

  // a WQE is announced only for a QP that holds its pin
  a_pin_held :
  assert property (@(posedge clk) disable iff (rst)
    m_wqev_valid |-> pinned_reg[m_wqev_data[`DN_WQEV_CSLOT]]);

  // ==========================================================================
  // Parked QPs
  // ==========================================================================
  // a parked QP fetches nothing
  a_parked_no_fetch :
  assert property (@(posedge clk) disable iff (rst)
    d_write && d_in_range_reg |-> !parked_reg[d_cslot]);

  // a QP is parked while it holds slots, so it holds its pin
  a_park_pinned :
  assert property (@(posedge clk) disable iff (rst)
    park_now && (f3_cslot_reg < `DN_CSLOTS) |-> pinned_reg[f3_cslot_reg]);

endmodule
