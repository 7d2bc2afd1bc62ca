// ----------------------------------------------------------------------------
// dn_sched_qp_lanes.v
// Next records of the three state lanes
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_qp_lanes (
    // engine lane
    input  wire                   e1_valid,
    input  wire [  `DN_SOP_W-1:0] e1_kind,
    input  wire [`DN_CSLOT_W-1:0] e1_cslot,
    input  wire [`DN_WSLOT_W-1:0] e1_wslot,
    input  wire [            7:0] e1_gen,
    input  wire [           31:0] e1_offset,
    input  wire [  `DN_PSN_W-1:0] e1_psn,
    input  wire                   e1_done,
    input  wire                   e1_packet,
    input  wire                   e1_release,
    input  wire                   e1_set_error,
    input  wire                   e1_rd_inc,
    input  wire [            7:0] e1_ack_count,
    input  wire                   e1_first_write,
    input  wire [  `DN_PSN_W-1:0] e1_last_psn,
    input  wire [`DN_SCONN_W-1:0] e1_conn,
    input  wire [           15:0] e_sq_index,
    input  wire [   `DN_SQ_W-1:0] e_qp,
    input  wire [   `DN_SP_W-1:0] e_first_rec,
    input  wire [   `DN_SN_W-1:0] e_next_rec,
    output wire [   `DN_SQ_W-1:0] e_qp_next,
    output wire                   e_qp_write,
    output wire                   e_push,
    output wire                   e_ok,
    output wire                   e_first_write,
    output wire [   `DN_SP_W-1:0] e_first_data,
    output wire                   e_use_inc,
    output wire                   e_use_dec,

    // command lane
    input  wire                   r1_valid,
    input  wire [  `DN_SOP_W-1:0] r1_kind,
    input  wire [`DN_CSLOT_W-1:0] r1_cslot,
    input  wire [`DN_WSLOT_W-1:0] r1_wslot,
    input  wire [  `DN_PSN_W-1:0] r1_psn,
    input  wire [          511:0] r1_fill,
    input  wire                   r1_drop,
    input  wire                   r1_purge,
    input  wire                   r1_refetch,
    input  wire                   r1_fail,
    input  wire                   r1_rgen,
    input  wire [           15:0] r1_index,
    input  wire [   `DN_SQ_W-1:0] r_qp,
    input  wire [   `DN_SP_W-1:0] r_first_rec,
    input  wire [   `DN_SN_W-1:0] r_next_rec,
    output wire [   `DN_SQ_W-1:0] r_qp_next,
    output wire                   r_qp_write,
    output wire                   r_push,
    output wire                   r_retire,
    output wire                   r_park,
    output wire                   r_unpark,
    output wire                   disc_valid,
    output wire [`DN_CSLOT_W-1:0] disc_cslot,
    output wire                   disc_kind,
    output wire [  `DN_PSN_W-1:0] disc_psn,
    output wire                   pause_valid,
    output wire [`DN_CSLOT_W-1:0] pause_cslot,
    output wire                   pause_set,

    // arrival lane
    input  wire                   w1_valid,
    input  wire [`DN_CSLOT_W-1:0] w1_cslot,
    input  wire [`DN_WSLOT_W-1:0] w1_wslot,
    input  wire [ `DN_WQEV_W-1:0] w1_wqev,
    input  wire [   `DN_SQ_W-1:0] w_qp,
    output wire [   `DN_SQ_W-1:0] w_qp_next,
    output wire                   w_qp_write,
    output wire                   w_push,
    output wire                   w_next_write,
    output wire [`DN_WSLOT_W-1:0] w_next_addr,
    output wire                   w_stale
);

  localparam WSLOT_W = `DN_WSLOT_W;
  localparam CSLOT_W = `DN_CSLOT_W;

  // Each lane's copy decides only the operations that lane takes, so the
  // outputs of other kinds stay unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 e_unused_next_write;
  wire [  WSLOT_W-1:0] e_unused_next_addr;
  wire                 e_unused_info_write;
  wire                 e_unused_retire;
  wire                 e_unused_park;
  wire                 e_unused_unpark;
  wire                 w_unused_park;
  wire                 w_unused_unpark;
  wire                 e_unused_disc_valid;
  wire [  CSLOT_W-1:0] e_unused_disc_cslot;
  wire                 e_unused_disc_kind;
  wire [`DN_PSN_W-1:0] e_unused_disc_psn;
  wire                 e_unused_pause_valid;
  wire [  CSLOT_W-1:0] e_unused_pause_cslot;
  wire                 e_unused_pause_set;
  wire                 r_unused_ok;
  wire                 r_unused_first_write;
  wire [ `DN_SP_W-1:0] r_unused_first_data;
  wire                 r_unused_next_write;
  wire [  WSLOT_W-1:0] r_unused_next_addr;
  wire                 r_unused_info_write;
  wire                 r_unused_use_inc;
  wire                 r_unused_use_dec;
  wire                 w_unused_ok;
  wire                 w_unused_first_write;
  wire [ `DN_SP_W-1:0] w_unused_first_data;
  wire                 w_unused_info_write;
  wire                 w_unused_use_inc;
  wire                 w_unused_use_dec;
  wire                 w_unused_disc_valid;
  wire [  CSLOT_W-1:0] w_unused_disc_cslot;
  wire                 w_unused_disc_kind;
  wire [`DN_PSN_W-1:0] w_unused_disc_psn;
  wire                 w_unused_pause_valid;
  wire [  CSLOT_W-1:0] w_unused_pause_cslot;
  wire                 w_unused_pause_set;
  /* verilator lint_on UNUSEDSIGNAL */

  dn_sched_qp_next u_e_next (
      .op_valid      (e1_valid),
      .op_kind       (e1_kind),
      .op_cslot      (e1_cslot),
      .op_wslot      (e1_wslot),
      .op_engine     (1'b1),
      .op_gen        (e1_gen),
      .op_offset     (e1_offset),
      .op_psn        (e1_psn),
      .op_done       (e1_done),
      .op_packet     (e1_packet),
      .op_release    (e1_release),
      .op_set_error  (e1_set_error),
      .op_rd_inc     (e1_rd_inc),
      .op_ack_count  (e1_ack_count),
      .op_first_write(e1_first_write),
      .op_last_psn   (e1_last_psn),
      .op_conn       (e1_conn),
      .op_sq_index   (e_sq_index),
      .op_wqev       ({`DN_WQEV_W{1'b0}}),
      .op_fill       (512'd0),
      .op_drop       (1'b0),
      .op_purge      (1'b0),
      .op_refetch    (1'b0),
      .op_fail       (1'b0),
      .op_rgen       (1'b0),
      .qp            (e_qp),
      .first_rec     (e_first_rec),
      .next_rec      (e_next_rec),
      .qp_next       (e_qp_next),
      .qp_write      (e_qp_write),
      .push          (e_push),
      .ok            (e_ok),
      .first_write   (e_first_write),
      .first_data    (e_first_data),
      .next_write    (e_unused_next_write),
      .next_addr     (e_unused_next_addr),
      .info_write    (e_unused_info_write),
      .use_inc       (e_use_inc),
      .use_dec       (e_use_dec),
      .retire_set    (e_unused_retire),
      .park          (e_unused_park),
      .unpark        (e_unused_unpark),
      .disc_valid    (e_unused_disc_valid),
      .disc_cslot    (e_unused_disc_cslot),
      .disc_kind     (e_unused_disc_kind),
      .disc_psn      (e_unused_disc_psn),
      .pause_valid   (e_unused_pause_valid),
      .pause_cslot   (e_unused_pause_cslot),
      .pause_set     (e_unused_pause_set)
  );

  dn_sched_qp_next u_r_next (
      .op_valid      (r1_valid),
      .op_kind       (r1_kind),
      .op_cslot      (r1_cslot),
      .op_wslot      (r1_wslot),
      .op_engine     (1'b0),
      .op_gen        (8'd0),
      .op_offset     (32'd0),
      .op_psn        (r1_psn),
      .op_done       (1'b0),
      .op_packet     (1'b0),
      .op_release    (1'b0),
      .op_set_error  (1'b0),
      .op_rd_inc     (1'b0),
      .op_ack_count  (8'd0),
      .op_first_write(1'b0),
      .op_last_psn   ({`DN_PSN_W{1'b0}}),
      .op_conn       ({`DN_SCONN_W{1'b0}}),
      .op_sq_index   (r1_index),
      .op_wqev       ({`DN_WQEV_W{1'b0}}),
      .op_fill       (r1_fill),
      .op_drop       (r1_drop),
      .op_purge      (r1_purge),
      .op_refetch    (r1_refetch),
      .op_fail       (r1_fail),
      .op_rgen       (r1_rgen),
      .qp            (r_qp),
      .first_rec     (r_first_rec),
      .next_rec      (r_next_rec),
      .qp_next       (r_qp_next),
      .qp_write      (r_qp_write),
      .push          (r_push),
      .ok            (r_unused_ok),
      .first_write   (r_unused_first_write),
      .first_data    (r_unused_first_data),
      .next_write    (r_unused_next_write),
      .next_addr     (r_unused_next_addr),
      .info_write    (r_unused_info_write),
      .use_inc       (r_unused_use_inc),
      .use_dec       (r_unused_use_dec),
      .retire_set    (r_retire),
      .park          (r_park),
      .unpark        (r_unpark),
      .disc_valid    (disc_valid),
      .disc_cslot    (disc_cslot),
      .disc_kind     (disc_kind),
      .disc_psn      (disc_psn),
      .pause_valid   (pause_valid),
      .pause_cslot   (pause_cslot),
      .pause_set     (pause_set)
  );

  dn_sched_qp_next u_w_next (
      .op_valid      (w1_valid),
      .op_kind       (`DN_SOP_WQEV),
      .op_cslot      (w1_cslot),
      .op_wslot      (w1_wslot),
      .op_engine     (1'b0),
      .op_gen        (8'd0),
      .op_offset     (32'd0),
      .op_psn        ({`DN_PSN_W{1'b0}}),
      .op_done       (1'b0),
      .op_packet     (1'b0),
      .op_release    (1'b0),
      .op_set_error  (1'b0),
      .op_rd_inc     (1'b0),
      .op_ack_count  (8'd0),
      .op_first_write(1'b0),
      .op_last_psn   ({`DN_PSN_W{1'b0}}),
      .op_conn       ({`DN_SCONN_W{1'b0}}),
      .op_sq_index   (16'd0),
      .op_wqev       (w1_wqev),
      .op_fill       (512'd0),
      .op_drop       (1'b0),
      .op_purge      (1'b0),
      .op_refetch    (1'b0),
      .op_fail       (1'b0),
      .op_rgen       (1'b0),
      .qp            (w_qp),
      .first_rec     ({`DN_SP_W{1'b0}}),
      .next_rec      ({`DN_SN_W{1'b0}}),
      .qp_next       (w_qp_next),
      .qp_write      (w_qp_write),
      .push          (w_push),
      .ok            (w_unused_ok),
      .first_write   (w_unused_first_write),
      .first_data    (w_unused_first_data),
      .next_write    (w_next_write),
      .next_addr     (w_next_addr),
      .info_write    (w_unused_info_write),
      .use_inc       (w_unused_use_inc),
      .use_dec       (w_unused_use_dec),
      .retire_set    (w_stale),
      .park          (w_unused_park),
      .unpark        (w_unused_unpark),
      .disc_valid    (w_unused_disc_valid),
      .disc_cslot    (w_unused_disc_cslot),
      .disc_kind     (w_unused_disc_kind),
      .disc_psn      (w_unused_disc_psn),
      .pause_valid   (w_unused_pause_valid),
      .pause_cslot   (w_unused_pause_cslot),
      .pause_set     (w_unused_pause_set)
  );

endmodule
