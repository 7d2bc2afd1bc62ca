// ----------------------------------------------------------------------------
// dn_rel.v
// Requester reliability, retirement and go-back-N
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel (
    input  wire                   clk,
    input  wire                   rst,
    // only the timer tick is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   init_done,
    output wire [`DN_NUM_CNT-1:0] cnt_event,
    input  wire [`DN_WRNUM_W-1:0] wr_issued,
    input  wire [`DN_WRNUM_W-1:0] wr_done,

    // response packets
    input  wire                    s_rxrsp_valid,
    output wire                    s_rxrsp_ready,
    input  wire [ `DN_RXPKT_W-1:0] s_rxrsp_data,
    output wire                    m_rxrd_rel_valid,
    input  wire                    m_rxrd_rel_ready,
    output wire [  `DN_RXRD_W-1:0] m_rxrd_rel_data,
    input  wire                    s_rxrd_rel_rsp_valid,
    input  wire [  `DN_DATA_W-1:0] s_rxrd_rel_rsp_data,
    output reg                     m_rxdone_rel_valid,
    output reg  [`DN_RXDONE_W-1:0] m_rxdone_rel_data,

    // WQE PSN ranges and commands to the scheduler
    input  wire                  s_wpsn_valid,
    output wire                  s_wpsn_ready,
    input  wire [`DN_WPSN_W-1:0] s_wpsn_data,
    output wire                  m_rcmd_valid,
    input  wire                  m_rcmd_ready,
    output wire [`DN_RCMD_W-1:0] m_rcmd_data,
    input  wire                   s_rdfail_valid,
    input  wire [`DN_WSLOT_W-1:0] s_rdfail_data,

    // request frames sent
    input wire                  s_sent_valid,
    input wire [`DN_SENT_W-1:0] s_sent_data,

    // classes short of WQE slots, and slots whose QP has WQEs still to send
    input wire [`DN_NUM_CLASS-1:0] wqe_short,
    input wire [   `DN_CSLOTS-1:0] sched_sending,

    // READ response placement
    output wire                    m_lwrd_valid,
    input  wire                    m_lwrd_ready,
    output wire [`DN_WRDREQ_W-1:0] m_lwrd_data,
    input  wire                    s_lwrd_rsp_valid,
    input  wire [   `DN_WQE_W-1:0] s_lwrd_rsp_data,
    output wire                    m_lkey_valid,
    input  wire                    m_lkey_ready,
    output wire [  `DN_KREQ_W-1:0] m_lkey_data,
    input  wire                    s_lkey_rsp_valid,
    input  wire [  `DN_KRSP_W-1:0] s_lkey_rsp_data,
    output wire                    m_relwr_valid,
    input  wire                    m_relwr_ready,
    output wire [`DN_WRBEAT_W-1:0] m_relwr_data,
    input  wire                    s_relwr_rsp_valid,
    input  wire [`DN_WRDONE_W-1:0] s_relwr_rsp_data,

    // completions
    output wire                 m_scpl_valid,
    input  wire                 m_scpl_ready,
    output wire [`DN_CPL_W-1:0] m_scpl_data,
    output wire                 m_relerr_valid,
    input  wire                 m_relerr_ready,
    output wire [`DN_CPL_W-1:0] m_relerr_data,

    // dynamic context fields
    input  wire                     s_dynfill_valid,
    input  wire [`DN_DYNFILL_W-1:0] s_dynfill_data,
    input  wire                     s_dyngather_valid,
    input  wire [`DN_SLOTREQ_W-1:0] s_dyngather_data,
    output reg  [`DN_QPC_DYN_W-1:0] m_gather_data,

    // QP error notice
    input  wire                   s_qperr_valid,
    input  wire [`DN_QPERR_W-1:0] s_qperr_data,
    output wire                   qperr_room
);


  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam CSLOTS = `DN_CSLOTS;
  localparam CW = `DN_CSLOT_W;
  localparam WW = `DN_WSLOT_W;
  localparam TICK_W = `DN_REL_TICK_W;
  // Every held retirement is a WQE whose slot the scheduler frees only on
  // its RETIRE, and at most HOLD_NOTICES refetch notices wait beside them,
  // so a queue of one entry per WQE slot and one per notice never fills.
  localparam HOLD_NOTICES = 16;
  localparam HOLD_DEPTH = `DN_WSLOTS + HOLD_NOTICES;
  localparam REQ_DEPTH = 8;

  assign init_done = ~rst;

  // ==========================================================================
  // Timer tick
  // ==========================================================================
  reg  [      15:0] tick_count_reg;
  reg  [TICK_W-1:0] now_reg;
  reg  [      15:0] tick_period_reg;
  wire              tick = (tick_count_reg + 16'd1 >= tick_period_reg);

  // the period changes only by register write, so it is taken a cycle late
  always @(posedge clk) begin
    tick_period_reg <= cfg[`DN_CFG_TIMER_TICK];
  end

  always @(posedge clk) begin
    if (rst) begin
      tick_count_reg <= 16'd0;
      now_reg        <= {TICK_W{1'b0}};
    end else if (tick) begin
      tick_count_reg <= 16'd0;
      now_reg        <= now_reg + {{(TICK_W - 1) {1'b0}}, 1'b1};
    end else begin
      tick_count_reg <= tick_count_reg + 16'd1;
    end
  end

  // ==========================================================================
  // Wheels: retransmit deadlines, RNR delays
  // ==========================================================================
  wire          retx_fire_valid;
  wire          retx_fire_ready;
  wire [CW-1:0] retx_fire_slot;
  wire          retx_insert;
  wire [TICK_W-1:0] retx_delay;
  wire          wake_fire_valid;
  wire          wake_fire_ready;
  wire [CW-1:0] wake_fire_slot;
  wire          wake_insert;
  wire [TICK_W-1:0] wake_delay;
  wire [CW-1:0] insert_slot;

  dn_rel_wheel #(
      .SLOTS  (CSLOTS),
      .BUCKETS(256),
      .DELAY_W(TICK_W)
  ) u_retx_wheel (
      .clk          (clk),
      .rst          (rst),
      .tick         (tick),
      .insert_valid (retx_insert),
      .insert_slot  (insert_slot),
      .insert_delay (retx_delay),
      .m_fire_valid (retx_fire_valid),
      .m_fire_ready (retx_fire_ready),
      .m_fire_slot  (retx_fire_slot)
  );

  dn_rel_wheel #(
      .SLOTS  (CSLOTS),
      .BUCKETS(256),
      .DELAY_W(TICK_W)
  ) u_wake_wheel (
      .clk          (clk),
      .rst          (rst),
      .tick         (tick),
      .insert_valid (wake_insert),
      .insert_slot  (insert_slot),
      .insert_delay (wake_delay),
      .m_fire_valid (wake_fire_valid),
      .m_fire_ready (wake_fire_ready),
      .m_fire_slot  (wake_fire_slot)
  );

  // ==========================================================================
  // QP error notices
  // ==========================================================================
  wire                   qperr_valid;
  wire                   qperr_take;
  // the slot names the QP
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_QPERR_W-1:0] qperr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  dn_fifo #(
      .WIDTH(`DN_QPERR_W),
      .DEPTH(4)
  ) u_qperr_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_qperr_valid),
      .s_ready(qperr_room),
      .s_data (s_qperr_data),
      .m_valid(qperr_valid),
      .m_ready(qperr_take),
      .m_data (qperr_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Event stage
  // ==========================================================================
  // The scheduler's WQE range does not carry the QP's protection domain, so
  // lkey requests name domain 0 until the range grows a PD field.
`ifdef DN_WPSN_PD
  wire [`DN_PD_W-1:0] wpsn_pd = s_wpsn_data[`DN_WPSN_PD];
`else
  wire [`DN_PD_W-1:0] wpsn_pd = {`DN_PD_W{1'b0}};
`endif

  wire                     stop_valid;
  wire                     stop_take;
  wire [           CW-1:0] stop_cslot;
  wire                     engine_rxdone_valid;
  wire                     engine_rxdone_room;
  wire [ `DN_RXDONE_W-1:0] engine_rxdone_data;
  wire                     req_valid;
  wire                     req_room;
  wire [ `DN_RELREQ_W-1:0] req_data;
  wire                     event_job_valid;
  wire [  `DN_CSLOT_W-1:0] crowd_cslot;
  wire                     job_room;
  wire                     job_atomic;
  wire                     job_last;
  wire [ `DN_RX_PID_W-1:0] job_pid;
  wire [           CW-1:0] job_cslot;
  wire [           WW-1:0] job_wslot;
  wire [             31:0] job_offset;
  wire [             11:0] job_source;
  wire [             12:0] job_length;
  wire [     `DN_PD_W-1:0] job_pd;
  wire [             63:0] job_value;
  wire [`DN_QPC_DYN_W-1:0] event_gather;
  wire [`DN_QPC_DYN_W-1:0] retire_gather;

  dn_rel_event u_event (
      .clk              (clk),
      .rst              (rst),
      .cnt_event        (cnt_event),
      .now              (now_reg),
      .retx_fire_valid  (retx_fire_valid),
      .retx_fire_ready  (retx_fire_ready),
      .retx_fire_slot   (retx_fire_slot),
      .retx_insert      (retx_insert),
      .retx_delay       (retx_delay),
      .wake_fire_valid  (wake_fire_valid),
      .wake_fire_ready  (wake_fire_ready),
      .wake_fire_slot   (wake_fire_slot),
      .wake_insert      (wake_insert),
      .wake_delay       (wake_delay),
      .insert_slot      (insert_slot),
      .slots_short      (|wqe_short),
      .sched_sending    (sched_sending),
      .qperr_valid      (qperr_valid),
      .qperr_take       (qperr_take),
      .qperr_cslot      (qperr_data[`DN_QPERR_CSLOT]),
      .stop_valid       (stop_valid),
      .stop_take        (stop_take),
      .stop_cslot       (stop_cslot),
      .s_wpsn_valid     (s_wpsn_valid),
      .s_wpsn_ready     (s_wpsn_ready),
      .s_wpsn_data      (s_wpsn_data),
      .sent_valid       (s_sent_valid),
      .sent_cslot       (s_sent_data),
      .wpsn_pd          (wpsn_pd),
      .s_rxrsp_valid    (s_rxrsp_valid),
      .s_rxrsp_ready    (s_rxrsp_ready),
      .s_rxrsp_data     (s_rxrsp_data),
      .rxdone_valid     (engine_rxdone_valid),
      .rxdone_room      (engine_rxdone_room),
      .rxdone_data      (engine_rxdone_data),
      .req_valid        (req_valid),
      .req_room         (req_room),
      .req_data         (req_data),
      .job_valid        (event_job_valid),
      .job_room         (job_room),
      .job_atomic       (job_atomic),
      .job_last         (job_last),
      .job_pid          (job_pid),
      .job_cslot        (job_cslot),
      .job_wslot        (job_wslot),
      .job_offset       (job_offset),
      .job_source       (job_source),
      .job_length       (job_length),
      .job_pd           (job_pd),
      .job_value        (job_value),
      .crowd_cslot      (crowd_cslot),
      .s_dynfill_valid  (s_dynfill_valid),
      .s_dynfill_data   (s_dynfill_data),
      .s_dyngather_valid(s_dyngather_valid),
      .s_dyngather_data (s_dyngather_data),
      .gather_part      (event_gather)
  );

  // ==========================================================================
  // Retire stage
  // ==========================================================================
  wire                    queued_req_valid;
  wire                    queued_req_ready;
  wire [`DN_RELREQ_W-1:0] queued_req;

  dn_fifo #(
      .WIDTH(`DN_RELREQ_W),
      .DEPTH(REQ_DEPTH)
  ) u_req_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(req_valid),
      .s_ready(req_room),
      .s_data (req_data),
      .m_valid(queued_req_valid),
      .m_ready(queued_req_ready),
      .m_data (queued_req),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire          retire_stop_valid;
  wire          stop_room;
  wire [CW-1:0] retire_stop_cslot;

  dn_fifo #(
      .WIDTH(CW),
      .DEPTH(4)
  ) u_stop_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(retire_stop_valid),
      .s_ready(stop_room),
      .s_data (retire_stop_cslot),
      .m_valid(stop_valid),
      .m_ready(stop_take),
      .m_data (stop_cslot),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire                    hold_valid;
  wire                    hold_room;
  wire [  `DN_RCMD_W-1:0] hold_rcmd;
  wire [   `DN_CPL_W-1:0] hold_cpl;
  wire                    hold_cpl_valid;
  wire                    hold_error;
  wire                    hold_wait;
  wire                    hold_credit;
  wire                    notice_room;
  wire                    marker_valid;
  wire                    marker_room;
  wire                    cmd_valid;
  wire                    cmd_room;
  wire [  `DN_RCMD_W-1:0] cmd_data;

  dn_rel_retire u_retire (
      .clk              (clk),
      .rst              (rst),
      .s_req_valid      (queued_req_valid),
      .s_req_ready      (queued_req_ready),
      .s_req_data       (queued_req),
      .stop_valid       (retire_stop_valid),
      .stop_room        (stop_room),
      .stop_cslot       (retire_stop_cslot),
      .hold_valid       (hold_valid),
      .hold_room        (hold_room),
      .hold_rcmd        (hold_rcmd),
      .hold_cpl         (hold_cpl),
      .hold_cpl_valid   (hold_cpl_valid),
      .hold_error       (hold_error),
      .hold_wait        (hold_wait),
      .hold_credit      (hold_credit),
      .notice_room      (notice_room),
      .marker_valid     (marker_valid),
      .marker_room      (marker_room),
      .m_cmd_valid      (cmd_valid),
      .m_cmd_ready      (cmd_room),
      .m_cmd_data       (cmd_data),
      .s_dynfill_valid  (s_dynfill_valid),
      .s_dynfill_data   (s_dynfill_data),
      .s_dyngather_valid(s_dyngather_valid),
      .s_dyngather_data (s_dyngather_data),
      .gather_part      (retire_gather),
      .s_rdfail_valid   (s_rdfail_valid),
      .s_rdfail_data    (s_rdfail_data)
  );

  // ==========================================================================
  // Gather, three cycles after the request
  // ==========================================================================
  reg gather_1_reg;
  reg gather_2_reg;

  always @(posedge clk) begin
    if (rst) begin
      gather_1_reg  <= 1'b0;
      gather_2_reg  <= 1'b0;
      m_gather_data <= {`DN_QPC_DYN_W{1'b0}};
    end else begin
      gather_1_reg  <= s_dyngather_valid;
      gather_2_reg  <= gather_1_reg;
      m_gather_data <= gather_2_reg ? (event_gather | retire_gather) : {`DN_QPC_DYN_W{1'b0}};
    end
  end

  // ==========================================================================
  // Placement
  // ==========================================================================
  wire                    place_rxdone_valid;
  wire [`DN_RX_PID_W-1:0] place_rxdone_pid;
  wire                    done_valid;
  wire [ `DN_WRNUM_W-1:0] done_number;
  wire                    fail_valid;
  wire [          CW-1:0] fail_cslot;
  wire [          WW-1:0] fail_wslot;
  wire [             7:0] fail_status;

  // placement's own body reads and lkey checks, shared with the touches
  wire                    place_lwrd_valid;
  wire                    place_lwrd_ready;
  wire [`DN_WRDREQ_W-1:0] place_lwrd_data;
  wire                    place_lwrd_rsp_valid;
  wire [   `DN_WQE_W-1:0] place_lwrd_rsp_data;
  wire                    place_lkey_valid;
  wire                    place_lkey_ready;
  wire [  `DN_KREQ_W-1:0] place_lkey_data;
  wire                    place_lkey_rsp_valid;
  wire [  `DN_KRSP_W-1:0] place_lkey_rsp_data;

  dn_rel_place u_place (
      .clk                 (clk),
      .rst                 (rst),
      .s_job_valid         (event_job_valid),
      .s_job_ready         (job_room),
      .s_job_atomic        (job_atomic),
      .s_job_last          (job_last),
      .s_job_pid           (job_pid),
      .s_job_cslot         (job_cslot),
      .s_job_wslot         (job_wslot),
      .s_job_offset        (job_offset),
      .s_job_source        (job_source),
      .s_job_length        (job_length),
      .s_job_pd            (job_pd),
      .s_job_value         (job_value),
      .crowd_cslot         (crowd_cslot),
      .s_marker_valid      (marker_valid),
      .s_marker_ready      (marker_room),
      .m_lwrd_valid        (place_lwrd_valid),
      .m_lwrd_ready        (place_lwrd_ready),
      .m_lwrd_data         (place_lwrd_data),
      .s_lwrd_rsp_valid    (place_lwrd_rsp_valid),
      .s_lwrd_rsp_data     (place_lwrd_rsp_data),
      .m_lkey_valid        (place_lkey_valid),
      .m_lkey_ready        (place_lkey_ready),
      .m_lkey_data         (place_lkey_data),
      .s_lkey_rsp_valid    (place_lkey_rsp_valid),
      .s_lkey_rsp_data     (place_lkey_rsp_data),
      .m_rxrd_rel_valid    (m_rxrd_rel_valid),
      .m_rxrd_rel_ready    (m_rxrd_rel_ready),
      .m_rxrd_rel_data     (m_rxrd_rel_data),
      .s_rxrd_rel_rsp_valid(s_rxrd_rel_rsp_valid),
      .s_rxrd_rel_rsp_data (s_rxrd_rel_rsp_data),
      .m_relwr_valid       (m_relwr_valid),
      .m_relwr_ready       (m_relwr_ready),
      .m_relwr_data        (m_relwr_data),
      .s_relwr_rsp_valid   (s_relwr_rsp_valid),
      .s_relwr_rsp_data    (s_relwr_rsp_data),
      .wr_issued           (wr_issued),
      .rxdone_valid        (place_rxdone_valid),
      .rxdone_pid          (place_rxdone_pid),
      .done_valid          (done_valid),
      .done_number         (done_number),
      .fail_valid          (fail_valid),
      .fail_cslot          (fail_cslot),
      .fail_wslot          (fail_wslot),
      .fail_status         (fail_status)
  );

  // ==========================================================================
  // lkey warm-up
  // ==========================================================================
  // A READ's or atomic's lkey is checked once as its PSN range arrives, so
  // the key cache has loaded it before the first response needs it.
  wire [`DN_WOP_W-1:0] touch_op = s_wpsn_data[`DN_WPSN_OP];
  wire touch_valid = s_wpsn_valid & s_wpsn_ready & ~s_wpsn_data[`DN_WPSN_FLUSHED] &
                     (s_wpsn_data[`DN_WPSN_ERROR] == 8'd0) &
                     ((touch_op == `DN_WOP_READ) | (touch_op == `DN_WOP_CMP_SWAP) |
                      (touch_op == `DN_WOP_FETCH_ADD));

  dn_rel_touch u_touch (
      .clk             (clk),
      .rst             (rst),
      .s_touch_valid   (touch_valid),
      .s_touch_wslot   (s_wpsn_data[`DN_WPSN_WSLOT]),
      .s_touch_pd      (wpsn_pd),
      .s_lwrd_valid    (place_lwrd_valid),
      .s_lwrd_ready    (place_lwrd_ready),
      .s_lwrd_data     (place_lwrd_data),
      .m_lwrd_rsp_valid(place_lwrd_rsp_valid),
      .m_lwrd_rsp_data (place_lwrd_rsp_data),
      .s_lkey_valid    (place_lkey_valid),
      .s_lkey_ready    (place_lkey_ready),
      .s_lkey_data     (place_lkey_data),
      .m_lkey_rsp_valid(place_lkey_rsp_valid),
      .m_lkey_rsp_data (place_lkey_rsp_data),
      .m_lwrd_valid    (m_lwrd_valid),
      .m_lwrd_ready    (m_lwrd_ready),
      .m_lwrd_data     (m_lwrd_data),
      .s_lwrd_rsp_valid(s_lwrd_rsp_valid),
      .s_lwrd_rsp_data (s_lwrd_rsp_data),
      .m_lkey_valid    (m_lkey_valid),
      .m_lkey_ready    (m_lkey_ready),
      .m_lkey_data     (m_lkey_data),
      .s_lkey_rsp_valid(s_lkey_rsp_valid),
      .s_lkey_rsp_data (s_lkey_rsp_data)
  );

  // ==========================================================================
  // Retirement hold and outputs
  // ==========================================================================
  dn_rel_hold #(
      .DEPTH  (HOLD_DEPTH),
      .NOTICES(HOLD_NOTICES)
  ) u_hold (
      .clk             (clk),
      .rst             (rst),
      .s_hold_valid    (hold_valid),
      .s_hold_ready    (hold_room),
      .s_hold_rcmd     (hold_rcmd),
      .s_hold_cpl      (hold_cpl),
      .s_hold_cpl_valid(hold_cpl_valid),
      .s_hold_error    (hold_error),
      .s_hold_wait     (hold_wait),
      .s_hold_credit   (hold_credit),
      .notice_room     (notice_room),
      .s_rcmd_valid    (cmd_valid),
      .s_rcmd_ready    (cmd_room),
      .s_rcmd_data     (cmd_data),
      .done_valid      (done_valid),
      .done_number     (done_number),
      .wr_done         (wr_done),
      .fail_valid      (fail_valid),
      .fail_cslot      (fail_cslot),
      .fail_wslot      (fail_wslot),
      .fail_status     (fail_status),
      .fill_valid      (s_dynfill_valid),
      .fill_cslot      (s_dynfill_data[`DN_DYNFILL_CSLOT]),
      .m_rcmd_valid    (m_rcmd_valid),
      .m_rcmd_ready    (m_rcmd_ready),
      .m_rcmd_data     (m_rcmd_data),
      .m_scpl_valid    (m_scpl_valid),
      .m_scpl_ready    (m_scpl_ready),
      .m_scpl_data     (m_scpl_data),
      .m_relerr_valid  (m_relerr_valid),
      .m_relerr_ready  (m_relerr_ready),
      .m_relerr_data   (m_relerr_data)
  );

  // ==========================================================================
  // RX packet release
  // ==========================================================================
  // Placed packets are released by the placement path and the rest by the
  // event stage, whose notices wait in a short queue on a collision.
  wire                    late_valid;
  wire [`DN_RXDONE_W-1:0] late_data;

  dn_fifo #(
      .WIDTH(`DN_RXDONE_W),
      .DEPTH(4)
  ) u_rxdone_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(engine_rxdone_valid),
      .s_ready(engine_rxdone_room),
      .s_data (engine_rxdone_data),
      .m_valid(late_valid),
      .m_ready(~place_rxdone_valid),
      .m_data (late_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always @(posedge clk) begin
    if (rst) begin
      m_rxdone_rel_valid <= 1'b0;
    end else begin
      m_rxdone_rel_valid <= place_rxdone_valid | late_valid;
    end
  end

  always @(posedge clk) begin
    m_rxdone_rel_data <= place_rxdone_valid ? place_rxdone_pid : late_data;
  end

endmodule
