// ----------------------------------------------------------------------------
// dn_db_chk.sv
// Bound assertions of the doorbell manager
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_db_chk (
    input logic                    clk,
    input logic                    rst,
    input logic                    init_done,
    input logic                    s_dbell_valid,
    input logic                    s_dbell_ready,
    input logic [ `DN_DBELL_W-1:0] s_dbell_data,
    input logic                    m_act_valid,
    input logic                    m_act_ready,
    input logic [   `DN_ACT_W-1:0] m_act_data,
    input logic                    s_actreq_valid,
    input logic                    s_actreq_ready,
    input logic [`DN_ACTREQ_W-1:0] s_actreq_data,
    input logic                    s_rqpi_valid,
    input logic                    s_rqpi_ready,
    input logic                    m_rqpi_rsp_valid,
    input logic                    m_rqflush_valid,
    input logic                    m_rqflush_ready,
    input logic [  `DN_RQFL_W-1:0] m_rqflush_data,
    input logic                    flush_push,
    input logic                    flush_queue_ready,
    input logic                    s_qperr_valid,
    input logic                    err_set_ready,
    input logic                    set_queue_push,
    input logic                    set_queue_ready,
    input logic                    cmd_done,
    input logic                    modify_start,
    input logic                    mode_pending
);

  // The antecedents name rst as well, because disable iff reads its current
  // value and misses a reset that ends at the sampling edge.

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  act_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_act_valid && !m_act_ready |=> m_act_valid && $stable(
      m_act_data
  ))
  else $error("dn_db: act dropped or changed before it was taken");

  dbell_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_dbell_valid && !s_dbell_ready |=> s_dbell_valid && $stable(
      s_dbell_data
  ))
  else $error("dn_db: doorbell source broke the handshake");

  // a state change must reach the fetch bits before the next modify
  mode_taken_in_time :
  assert property (@(posedge clk) disable iff (rst) !rst && modify_start |-> !mode_pending)
  else $error("dn_db: QP_MODIFY arrived while the last state change still waits");

  actreq_held :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_actreq_valid && !s_actreq_ready |=> s_actreq_valid && $stable(
      s_actreq_data
  ))
  else $error("dn_db: actreq source broke the handshake");

  // ==========================================================================
  // Fixed latency lookup
  // ==========================================================================
  rqpi_always_ready :
  assert property (@(posedge clk) disable iff (rst) init_done |-> s_rqpi_ready)
  else $error("dn_db: rqpi refused after initialization");

  rqpi_latency :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_rqpi_valid && s_rqpi_ready |=> ##1 m_rqpi_rsp_valid)
  else $error("dn_db: rqpi answer not two cycles after the request");

  rqpi_no_extra :
  assert property (@(posedge clk) disable iff (rst) !rst && m_rqpi_rsp_valid |-> $past(
      s_rqpi_valid && s_rqpi_ready, 2
  ))
  else $error("dn_db: rqpi answer without a request");

  // ==========================================================================
  // Queues that cannot push back
  // ==========================================================================
  err_set_room :
  assert property (@(posedge clk) disable iff (rst)
      !rst && init_done && s_qperr_valid |-> err_set_ready)
  else $error("dn_db: fetch and active set of an error notice lost, queue full");

  set_room :
  assert property (@(posedge clk) disable iff (rst) set_queue_push |-> set_queue_ready)
  else $error("dn_db: doorbell set lost, queue full");

  flush_room :
  assert property (@(posedge clk) disable iff (rst) flush_push |-> flush_queue_ready)
  else $error("dn_db: receive flush range lost, queue full");

  flush_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_rqflush_valid && !m_rqflush_ready |=> m_rqflush_valid && $stable(m_rqflush_data))
  else $error("dn_db: rqflush dropped before it was taken");

  // ==========================================================================
  // Reset and initialization
  // ==========================================================================
  // Registered outputs are defined only from the first reset edge on.
  // The flag starts from an initial block even when the design starts from a
  // random state, and is set on the falling edge because disable iff reads
  // current values, not sampled ones.
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(negedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  closed_before_init :
  assert property (@(posedge clk) disable iff (!reset_seen)
      !init_done |-> !s_dbell_ready && !s_actreq_ready && !s_rqpi_ready && !m_act_valid)
  else $error("dn_db: port open before initialization");

  quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen)
      rst |-> !s_dbell_ready && !s_actreq_ready && !s_rqpi_ready)
  else $error("dn_db: ready high in reset");

  outputs_low_after_reset :
  assert property (@(posedge clk)
      rst |=> !m_act_valid && !m_rqpi_rsp_valid && !m_rqflush_valid && !cmd_done)
  else $error("dn_db: output valid after reset");

  known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {
        s_dbell_ready,
        s_actreq_ready,
        s_rqpi_ready,
        m_act_valid,
        m_rqpi_rsp_valid,
        m_rqflush_valid,
        cmd_done,
        init_done
      }
  ))
  else $error("dn_db: unknown control output");

endmodule

bind dn_db dn_db_chk dn_db_chk_inst (
    .clk              (clk),
    .rst              (rst),
    .init_done        (init_done),
    .s_dbell_valid    (s_dbell_valid),
    .s_dbell_ready    (s_dbell_ready),
    .s_dbell_data     (s_dbell_data),
    .m_act_valid      (m_act_valid),
    .m_act_ready      (m_act_ready),
    .m_act_data       (m_act_data),
    .s_actreq_valid   (s_actreq_valid),
    .s_actreq_ready   (s_actreq_ready),
    .s_actreq_data    (s_actreq_data),
    .s_rqpi_valid     (s_rqpi_valid),
    .s_rqpi_ready     (s_rqpi_ready),
    .m_rqpi_rsp_valid (m_rqpi_rsp_valid),
    .m_rqflush_valid  (m_rqflush_valid),
    .m_rqflush_ready  (m_rqflush_ready),
    .m_rqflush_data   (m_rqflush_data),
    .flush_push       (u_rq.r1_valid_reg & u_rq.flush),
    .flush_queue_ready(u_rq.u_flush_queue.s_ready),
    .s_qperr_valid    (s_qperr_valid),
    .err_set_ready    (u_err_set_queue.s_ready),
    .set_queue_push   (u_sq.s2_valid_reg & u_sq.s2_set_reg),
    .set_queue_ready  (u_sq.u_set_queue.s_ready),
    .cmd_done         (cmd_done),
    .modify_start     (cmd_qp_modify),
    .mode_pending     (mode_pending_reg)
);
