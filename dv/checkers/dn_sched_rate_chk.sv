// ----------------------------------------------------------------------------
// dn_sched_rate_chk.sv
// Notice, pop and flag checks of the rate limiters
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_sched_rate_chk #(
    parameter int CSLOTS = 1040
) (
    input logic                                 clk,
    input logic                                 rst,
    input logic [            `DN_NUM_CLASS-1:0] s_ring_valid,
    input logic [`DN_NUM_CLASS*`DN_CSLOT_W-1:0] s_ring_head,
    input logic [            `DN_NUM_CLASS-1:0] m_ring_valid,
    input logic                                 stage_pop,
    input logic [                          2:0] stage_pop_class,
    input logic                                 hold_pop,
    input logic                                 charge_push,
    input logic                                 charge_room,
    input logic                                 conn_push,
    input logic                                 conn_room,
    input logic                                 qperr_push,
    input logic                                 qperr_room,
    input logic                                 wake_push,
    input logic                                 wake_room,
    input logic                                 fill_in,
    input logic                                 fill_take,
    input logic [                          1:0] pend_valid,
    input logic                                 fill_write,
    input logic                                 event_write,
    input logic [                   CSLOTS-1:0] held
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

  // ==========================================================================
  // Notices
  // ==========================================================================
  // Charges, settings, errors and fills have no ready, so none may be lost.
  charge_not_lost :
  assert property (charge_push |-> charge_room)
  else $error("dn_sched_rate: charge lost on a full queue");

  conn_not_lost :
  assert property (conn_push |-> conn_room)
  else $error("dn_sched_rate: connection settings lost on a full queue");

  qperr_not_lost :
  assert property (qperr_push |-> qperr_room)
  else $error("dn_sched_rate: QP error lost on a full queue");

  wake_not_lost :
  assert property (wake_push |-> wake_room)
  else $error("dn_sched_rate: wake lost on a full queue");

  fill_not_lost :
  assert property (fill_in && !fill_take |-> pend_valid != 2'b11)
  else $error("dn_sched_rate: fill lost with two fills waiting");

  // The fill lane shares the record's write port with the events.
  fill_write_alone :
  assert property (!(fill_write && event_write))
  else $error("dn_sched_rate: a fill and an event wrote the record together");

  // ==========================================================================
  // Rings and flags
  // ==========================================================================
  stage_pops_visible_head :
  assert property (stage_pop |-> m_ring_valid[stage_pop_class] && !hold_pop)
  else $error("dn_sched_rate: staging took a head it was not shown");

  // A held QP is off its ring until its requeue, which comes after the
  // hold is cleared.
  for (genvar c = 0; c < `DN_NUM_CLASS; c++) begin : g_class
    wire [`DN_CSLOT_W-1:0] head = s_ring_head[c*`DN_CSLOT_W+:`DN_CSLOT_W];

    held_not_on_ring :
    assert property (s_ring_valid[c] && head < CSLOTS |-> !held[head])
    else $error("dn_sched_rate: a held QP is at the head of ring %0d", c);
  end

endmodule

bind dn_sched_rate dn_sched_rate_chk #(
    .CSLOTS(CSLOTS)
) dn_sched_rate_chk_inst (
    .clk            (clk),
    .rst            (rst),
    .s_ring_valid   (s_ring_valid),
    .s_ring_head    (s_ring_head),
    .m_ring_valid   (m_ring_valid),
    .stage_pop      (stage_pop),
    .stage_pop_class(stage_pop_class),
    .hold_pop       (hold_pop),
    .charge_push    (charge_limited),
    .charge_room    (u_charge_fifo.s_ready),
    .conn_push      (conn_in_valid),
    .conn_room      (u_conn_fifo.s_ready),
    .qperr_push     (s_qperr_valid),
    .qperr_room     (u_qperr_fifo.s_ready),
    .wake_push      (release_now && p2_held),
    .wake_room      (u_wake_fifo.s_ready),
    .fill_in        (s_dynfill_valid),
    .fill_take      (fill_take),
    .pend_valid     (pend_valid_reg),
    .fill_write     (fill2_valid_reg),
    .event_write    (write_now),
    .held           (held_reg)
);
