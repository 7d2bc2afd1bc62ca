// ----------------------------------------------------------------------------
// dn_resp_chk.sv
// Bound assertions of the responder
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_chk (
    input logic                    clk,
    input logic                    rst,
    input logic                    m_rxrd_resp_valid,
    input logic                    m_rxrd_resp_ready,
    input logic [  `DN_RXRD_W-1:0] m_rxrd_resp_data,
    input logic                    m_pkey_valid,
    input logic                    m_pkey_ready,
    input logic [  `DN_KREQ_W-1:0] m_pkey_data,
    input logic                    m_rspwr_valid,
    input logic                    m_rspwr_ready,
    input logic [`DN_WRBEAT_W-1:0] m_rspwr_data,
    input logic                    m_rjob_valid,
    input logic                    m_rjob_ready,
    input logic [  `DN_RJOB_W-1:0] m_rjob_data,
    input logic                    m_rcpl_valid,
    input logic                    m_rcpl_ready,
    input logic [   `DN_CPL_W-1:0] m_rcpl_data,
    input logic                    m_rsprd_valid,
    input logic                    m_rsprd_ready,
    input logic [ `DN_RDREQ_W-1:0] m_rsprd_data,
    input logic                    m_rsperr_valid,
    input logic                    m_rsperr_ready,
    input logic [   `DN_CPL_W-1:0] m_rsperr_data,
    input logic                    m_rconn_valid,
    input logic                    s_rconn_rsp_valid,
    input logic [ `DN_WRNUM_W-1:0] wr_done
);

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  property stream_holds(valid, ready, data);
    @(posedge clk) disable iff (rst) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  assert property (stream_holds(m_rxrd_resp_valid, m_rxrd_resp_ready, m_rxrd_resp_data))
  else $error("row read changed before it was taken");
  assert property (stream_holds(m_pkey_valid, m_pkey_ready, m_pkey_data))
  else $error("key request changed before it was taken");
  assert property (stream_holds(m_rspwr_valid, m_rspwr_ready, m_rspwr_data))
  else $error("write beat changed before it was taken");
  assert property (stream_holds(m_rjob_valid, m_rjob_ready, m_rjob_data))
  else $error("response job changed before it was taken");
  assert property (stream_holds(m_rcpl_valid, m_rcpl_ready, m_rcpl_data))
  else $error("receive completion changed before it was taken");
  assert property (stream_holds(m_rsprd_valid, m_rsprd_ready, m_rsprd_data))
  else $error("host read changed before it was taken");
  assert property (stream_holds(m_rsperr_valid, m_rsperr_ready, m_rsperr_data))
  else $error("error completion changed before it was taken");

  // nothing is offered while in reset
  assert property (@(posedge clk) rst |-> !m_rspwr_valid && !m_rjob_valid && !m_rcpl_valid &&
                                          !m_rsperr_valid && !m_rsprd_valid && !m_pkey_valid)
  else $error("a valid output is high in reset");

  assert property (@(posedge clk) disable iff (rst) m_rconn_valid |-> ##2 s_rconn_rsp_valid)
  else $error("connection read not answered two cycles later");

  // ==========================================================================
  // Ordering
  // ==========================================================================
  // An ACK event leaves only once every request committed before it is placed.
  logic event_early;
  assign event_early = dn_resp.event_lag[15];

  assert property (@(posedge clk) disable iff (rst) dn_resp.event_move |-> !event_early)
  else $error("event passed requests that were not placed");

  // a receive completion leaves only after the writes before it are done
  logic [`DN_WRNUM_W-1:0] cpl_margin;
  assign cpl_margin = wr_done - dn_resp.cpl_number;

  assert property (@(posedge clk) disable iff (rst)
                   m_rcpl_valid && m_rcpl_ready |-> !cpl_margin[`DN_WRNUM_W-1])
  else $error("receive completion ahead of its data writes");

  // no work of a QP in the drop set is placed
  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.u_place.step_reg == 4'd1 && s_rconn_rsp_valid && dn_resp.request_dropped
                   |=> dn_resp.u_place.dropped_reg)
  else $error("request of a dropped QP not marked");

  // a job of a READ leaves only after the writes recorded for it are done
  logic [`DN_WRNUM_W-1:0] job_margin;
  assign job_margin = wr_done - dn_resp.hold_number;

  assert property (@(posedge clk) disable iff (rst)
                   dn_resp.hold_pop && dn_resp.hold_is_job |-> !job_margin[`DN_WRNUM_W-1])
  else $error("READ job released before its write number");

endmodule
