// ----------------------------------------------------------------------------
// dn_resp.v
// Responder placement, resource ring and response jobs
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp #(
    parameter ATOMIC_EN = `DN_ATOMIC_EN,
    parameter SRQ_EN    = `DN_SRQ_EN
) (
    input  wire                 clk,
    input  wire                 rst,
    // only the resource ring base is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                 init_done,

    // commands
    input  wire                 s_cmd_valid,
    // the SRQ commands use the first four arguments
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_CMD_W-1:0] s_cmd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                  cmd_done,
    output reg  [          7:0] cmd_status,

    // committed requests and response events
    input  wire                    s_rxreq_valid,
    output wire                    s_rxreq_ready,
    input  wire [ `DN_RXPKT_W-1:0] s_rxreq_data,
    input  wire                    s_rahead_valid,
    input  wire [`DN_RAHEAD_W-1:0] s_rahead_data,
    input  wire                    s_cut_valid,
    output wire                    s_cut_ready,
    input  wire [ `DN_RXCUT_W-1:0] s_cut_data,
    input  wire                    s_rspev_valid,
    output wire                    s_rspev_ready,
    input  wire [ `DN_RSPEV_W-1:0] s_rspev_data,

    // RX buffer rows and release
    output wire                    m_rxrd_resp_valid,
    input  wire                    m_rxrd_resp_ready,
    output wire [  `DN_RXRD_W-1:0] m_rxrd_resp_data,
    input  wire                    s_rxrd_resp_rsp_valid,
    input  wire [  `DN_DATA_W-1:0] s_rxrd_resp_rsp_data,
    output wire                    m_rxdone_resp_valid,
    output reg  [`DN_RXDONE_W-1:0] m_rxdone_resp_data,

    // connection segment, fixed latency 2
    output wire                      m_rconn_valid,
    input  wire                      m_rconn_ready,
    output wire [ `DN_SLOTREQ_W-1:0] m_rconn_data,
    input  wire                      s_rconn_rsp_valid,
    input  wire [`DN_QPC_CONN_W-1:0] s_rconn_rsp_data,

    // key checks
    output wire                  m_pkey_valid,
    input  wire                  m_pkey_ready,
    output wire [`DN_KREQ_W-1:0] m_pkey_data,
    input  wire                  s_pkey_rsp_valid,
    input  wire [`DN_KRSP_W-1:0] s_pkey_rsp_data,

    // host reads
    output wire                   m_rsprd_valid,
    input  wire                   m_rsprd_ready,
    output wire [`DN_RDREQ_W-1:0] m_rsprd_data,
    input  wire                   s_rsprd_rsp_valid,
    // every read is one beat, so the beat number and last flag carry nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_RDDAT_W-1:0] s_rsprd_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // host writes, tracked by the write numbers, and their responses
    output wire                    m_rspwr_valid,
    input  wire                    m_rspwr_ready,
    output wire [`DN_WRBEAT_W-1:0] m_rspwr_data,
    input  wire                    s_rspwr_rsp_valid,
    input  wire [`DN_WRDONE_W-1:0] s_rspwr_rsp_data,
    input  wire [ `DN_WRNUM_W-1:0] wr_issued,
    input  wire [ `DN_WRNUM_W-1:0] wr_done,

    // pin release
    output wire                   m_punpin_valid,
    output reg  [`DN_UNPIN_W-1:0] m_punpin_data,

    // QP error notice, and errors sent for a QP already in ERROR
    input wire                   s_qperr_valid,
    input wire [`DN_QPERR_W-1:0] s_qperr_data,
    output wire                  qperr_room,
    input wire                   s_rspknown_valid,
    input wire [  `DN_QPN_W-1:0] s_rspknown_data,

    // response jobs
    output wire                    m_rjob_valid,
    input  wire                    m_rjob_ready,
    output wire [  `DN_RJOB_W-1:0] m_rjob_data,
    input  wire                    s_rjdone_valid,
    input  wire [`DN_RJDONE_W-1:0] s_rjdone_data,

    // READs refused by their key at response staging
    input  wire                    s_rrefuse_valid,
    output wire                    s_rrefuse_ready,
    input  wire [   `DN_QPN_W-1:0] s_rrefuse_data,

    // completions and errors
    output wire                 m_rcpl_valid,
    input  wire                 m_rcpl_ready,
    output wire [`DN_CPL_W-1:0] m_rcpl_data,
    output wire                 m_rsperr_valid,
    input  wire                 m_rsperr_ready,
    output wire [`DN_CPL_W-1:0] m_rsperr_data,

    // receive WQEs with a CQE and QP errors, to the doorbell manager
    output wire                    m_rqnote_valid,
    input  wire                    m_rqnote_ready,
    output wire [`DN_RQNOTE_W-1:0] m_rqnote_data,

    // duplicate READ or atomic dropped, counted in RX_PARK_DROP
    output wire m_dupdrop_valid
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam LANES = 16;
  localparam LANE_W = 4;
  localparam DROPS = 8;
  localparam SOURCES = LANES + 2;
  localparam SOURCE_W = 5;
  localparam CONNS = LANES + 1;
  localparam CONN_W = 5;
  localparam SRQ_ADDR_W = `DN_HADDR_W - 6;
  localparam SRQ_ENTRY_W = SRQ_ADDR_W + 4;
  localparam ADDR8_W = `DN_HADDR_W - 3;
  localparam [SOURCE_W-1:0] RING_SOURCE = LANES;
  localparam [SOURCE_W-1:0] AHEAD_SOURCE = LANES + 1;

  // ==========================================================================
  // Outputs held low in reset
  // ==========================================================================
  wire rxrd_resp_valid_out;
  wire rconn_valid_out;
  wire pkey_valid_out;
  wire rsprd_valid_out;
  wire rspwr_valid_out;
  wire host_go;
  wire rjob_valid_out;
  wire rcpl_valid_out;
  wire rsperr_valid_out;
  wire rqnote_valid_out;
  wire rxdone_valid_out;
  wire punpin_valid_out;
  wire rxreq_ready_out;
  wire atomic_window_full;
  wire rxreq_valid_in = s_rxreq_valid & ~atomic_window_full;
  wire rspev_ready_out;
  wire rrefuse_ready_out;
  wire [`DN_RXDONE_W-1:0] rxdone_data_out;
  wire [`DN_UNPIN_W-1:0] punpin_data_out;

  assign m_rxrd_resp_valid   = rxrd_resp_valid_out & ~rst;
  assign m_rconn_valid       = rconn_valid_out & ~rst;
  assign m_pkey_valid        = pkey_valid_out & ~rst;
  assign m_rsprd_valid       = rsprd_valid_out & ~rst;
  assign m_rspwr_valid       = rspwr_valid_out & host_go & ~rst;
  assign m_rjob_valid        = rjob_valid_out & ~rst;
  assign m_rcpl_valid        = rcpl_valid_out & ~rst;
  assign m_rsperr_valid      = rsperr_valid_out & ~rst;
  assign m_rqnote_valid      = rqnote_valid_out & ~rst;
  assign m_rxdone_resp_valid = rxdone_valid_out & ~rst;
  assign m_punpin_valid      = punpin_valid_out & ~rst;
  assign s_rxreq_ready       = rxreq_ready_out & ~atomic_window_full & ~rst;
  assign s_rspev_ready       = rspev_ready_out & ~rst;
  assign s_rrefuse_ready     = rrefuse_ready_out & ~rst;

  always @* begin
    m_rxdone_resp_data = rxdone_data_out;
    m_punpin_data      = punpin_data_out;
  end

  wire [`DN_HADDR_W-1:0] ring_base = cfg[`DN_CFG_RRE_BASE];
  wire                   intake_init;
  wire                   state_init;

  assign init_done = intake_init & state_init;

  // ==========================================================================
  // Intake and park list
  // ==========================================================================
  wire [            LANES-1:0] packet_valid;
  wire [      `DN_RXPKT_W-1:0] packet_data;
  wire                         packet_event_only;
  wire                         packet_event_valid;
  wire [      `DN_RSPEV_W-1:0] packet_event;
  wire [       `DN_RSEQ_W-1:0] packet_seq;
  wire                         pop_valid;
  wire [           LANE_W-1:0] pop_lane;
  wire [            LANES-1:0] behind;
  wire [            DROPS-1:0] drop_valid;
  wire [  DROPS*`DN_QPN_W-1:0] drop_qpn;
  wire [DROPS*`DN_CSLOT_W-1:0] drop_cslot;
  wire [            DROPS-1:0] drop_active;
  wire                         dup_valid;
  wire [        `DN_QPN_W-1:0] dup_qpn;
  wire                         dup_room;
  wire                         oldest_valid;
  wire [       `DN_RSEQ_W-1:0] oldest_seq;

  dn_resp_intake #(
      .LANES (LANES),
      .LANE_W(LANE_W),
      .DROPS (DROPS)
  ) u_intake (
      .clk                 (clk),
      .rst                 (rst),
      .init_done           (intake_init),
      .run                 (init_done),
      .s_rxreq_valid       (rxreq_valid_in),
      .s_rxreq_ready       (rxreq_ready_out),
      .s_rxreq_data        (s_rxreq_data),
      .s_rspev_valid       (s_rspev_valid),
      .s_rspev_ready       (rspev_ready_out),
      .s_rspev_data        (s_rspev_data),
      .m_packet_valid      (packet_valid),
      .m_packet_data       (packet_data),
      .m_packet_event_only (packet_event_only),
      .m_packet_event_valid(packet_event_valid),
      .m_packet_event      (packet_event),
      .m_packet_seq        (packet_seq),
      .dup_valid           (dup_valid),
      .dup_qpn             (dup_qpn),
      .dup_room            (dup_room),
      .release_valid       (pop_valid),
      .release_lane        (pop_lane),
      .behind              (behind),
      .oldest_valid        (oldest_valid),
      .oldest_seq          (oldest_seq),
      .query_cslot         (drop_cslot),
      .query_active        (drop_active),
      .drop_valid          (drop_valid),
      .drop_qpn            (drop_qpn)
  );

  // ==========================================================================
  // Placement lanes
  // ==========================================================================
  wire [                  LANES-1:0] conn_valid;
  wire [                  LANES-1:0] conn_ready;
  wire [    LANES*`DN_SLOTREQ_W-1:0] conn_data;
  wire [                  LANES-1:0] conn_rsp_valid;
  wire [                  LANES-1:0] key_valid;
  wire [                  LANES-1:0] key_ready;
  wire [       LANES*`DN_KREQ_W-1:0] key_data;
  wire [                  LANES-1:0] key_rsp_valid;
  wire [                SOURCES-1:0] read_valid;
  wire [                SOURCES-1:0] read_ready;
  wire [SOURCES*(`DN_HADDR_W-7)-1:0] read_line;
  wire [              2*SOURCES-1:0] read_tag;
  wire [                SOURCES-1:0] read_rsp_valid;
  wire [                  LANES-1:0] write_valid;
  wire [                  LANES-1:0] write_ready;
  wire [     LANES*`DN_WRBEAT_W-1:0] write_data;
  wire [                  LANES-1:0] write_ring;
  wire [    LANES*`DN_RRE_IDX_W-1:0] write_index;
  wire [        LANES*`DN_RRE_W-1:0] write_entry;
  wire [                  LANES-1:0] atomic_pending;
  wire [       LANES*`DN_RSEQ_W-1:0] atomic_seq;
  wire [                  LANES-1:0] atomic_claim;
  wire [          LANES*ADDR8_W-1:0] atomic_address;
  wire [                  LANES-1:0] atomic_turn;
  wire [                  LANES-1:0] atomic_free;
  wire [                  LANES-1:0] piece_valid;
  wire [                  LANES-1:0] piece_ready;
  wire [     LANES*`DN_RX_PID_W-1:0] piece_pid;
  wire [               13*LANES-1:0] piece_source;
  wire [      LANES*`DN_HADDR_W-1:0] piece_address;
  wire [               13*LANES-1:0] piece_length;
  wire [        LANES*`DN_QPN_W-1:0] piece_qpn;
  wire [                  LANES-1:0] piece_done;
  wire [                  LANES-1:0] release_valid;
  wire [                  LANES-1:0] release_ready;
  wire [      LANES*`DN_RXPKT_W-1:0] release_packet;
  wire [                  LANES-1:0] release_event_only;
  wire [                  LANES-1:0] release_event_valid;
  wire [      LANES*`DN_RSPEV_W-1:0] release_event;
  wire [                  LANES-1:0] release_dropped;
  wire [                3*LANES-1:0] release_error;
  wire [        LANES*`DN_CQN_W-1:0] release_cqn;
  wire [       LANES*`DN_SRQN_W-1:0] release_srqn;
  wire [                LANES*3-1:0] release_pmtu;
  wire [                  LANES-1:0] release_job_valid;
  wire [       LANES*`DN_RJOB_W-1:0] release_job;
  // the source and tag sit in the low bits of the user field
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                       23:0] read_rsp_user = s_rsprd_rsp_data[`DN_RDDAT_USER];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [               SOURCE_W-1:0] read_rsp_source = read_rsp_user[SOURCE_W+1:2];
  wire [                 LANE_W-1:0] writer_done_lane;
  wire                               writer_done;
  wire [            SRQ_ENTRY_W-1:0] srq_entry;
  wire [                  LANES-1:0] cache_valid;
  wire [                  LANES-1:0] cache_ready;
  wire [   LANES*`DN_RWQE_KEY_W-1:0] cache_key;
  wire [                  LANES-1:0] cache_answer;
  wire                               cache_hit;
  wire [             `DN_RWQE_W-1:0] cache_rwqe;
  wire [                  LANES-1:0] cache_fill;
  wire [                  LANES-1:0] cache_fill_high;
  wire [                  LANES-1:0] cache_drop;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      dn_resp_place #(
          .SRQ_EN   (SRQ_EN),
          .ATOMIC_EN(ATOMIC_EN),
          .LANE     (lane),
          .DROPS    (DROPS)
      ) u_place (
          .clk                  (clk),
          .rst                  (rst),
          .ring_base            (ring_base),
          .wr_issued            (wr_issued),
          .wr_done              (wr_done),
          .s_packet_valid       (packet_valid[lane]),
          .s_packet_data        (packet_data),
          .s_packet_event_only  (packet_event_only),
          .s_packet_event_valid (packet_event_valid),
          .s_packet_event       (packet_event),
          .s_packet_seq         (packet_seq),
          .behind               (behind[lane]),
          .drop_valid           (drop_valid),
          .drop_qpn             (drop_qpn),
          .m_conn_valid         (conn_valid[lane]),
          .m_conn_ready         (conn_ready[lane]),
          .m_conn_data          (conn_data[lane*`DN_SLOTREQ_W+:`DN_SLOTREQ_W]),
          .s_conn_valid         (conn_rsp_valid[lane]),
          .s_conn_data          (s_rconn_rsp_data),
          // slang lint_off empty-output-connection
          /* verilator lint_off PINCONNECTEMPTY */
          .srq_read             (),
          .srq_number           (),
          /* verilator lint_on PINCONNECTEMPTY */
          // slang lint_on empty-output-connection
          .srq_base             (srq_entry[SRQ_ADDR_W-1:0]),
          .srq_log              (srq_entry[SRQ_ENTRY_W-1:SRQ_ADDR_W]),
          .m_cache_valid        (cache_valid[lane]),
          .m_cache_ready        (cache_ready[lane]),
          .m_cache_key          (cache_key[lane*`DN_RWQE_KEY_W+:`DN_RWQE_KEY_W]),
          .s_cache_valid        (cache_answer[lane]),
          .s_cache_hit          (cache_hit),
          .s_cache_rwqe         (cache_rwqe),
          .cache_fill           (cache_fill[lane]),
          .cache_fill_high      (cache_fill_high[lane]),
          .cache_drop           (cache_drop[lane]),
          .m_key_valid          (key_valid[lane]),
          .m_key_ready          (key_ready[lane]),
          .m_key_data           (key_data[lane*`DN_KREQ_W+:`DN_KREQ_W]),
          .s_key_valid          (key_rsp_valid[lane]),
          .s_key_data           (s_pkey_rsp_data),
          .m_read_valid         (read_valid[lane]),
          .m_read_ready         (read_ready[lane]),
          .m_read_line          (read_line[lane*(`DN_HADDR_W-7)+:(`DN_HADDR_W-7)]),
          .m_read_tag           (read_tag[2*lane+:2]),
          .s_read_valid         (read_rsp_valid[lane]),
          .s_read_tag           (read_rsp_user[1:0]),
          .s_read_data          (s_rsprd_rsp_data),
          .m_write_valid        (write_valid[lane]),
          .m_write_ready        (write_ready[lane]),
          .m_write_data         (write_data[lane*`DN_WRBEAT_W+:`DN_WRBEAT_W]),
          .m_write_ring         (write_ring[lane]),
          .m_write_index        (write_index[lane*`DN_RRE_IDX_W+:`DN_RRE_IDX_W]),
          .m_write_entry        (write_entry[lane*`DN_RRE_W+:`DN_RRE_W]),
          .atomic_pending       (atomic_pending[lane]),
          .atomic_seq           (atomic_seq[lane*`DN_RSEQ_W+:`DN_RSEQ_W]),
          .atomic_claim         (atomic_claim[lane]),
          .atomic_address       (atomic_address[lane*ADDR8_W+:ADDR8_W]),
          .atomic_turn          (atomic_turn[lane]),
          .atomic_free          (atomic_free[lane]),
          .m_piece_valid        (piece_valid[lane]),
          .m_piece_ready        (piece_ready[lane]),
          .m_piece_pid          (piece_pid[lane*`DN_RX_PID_W+:`DN_RX_PID_W]),
          .m_piece_source       (piece_source[13*lane+:13]),
          .m_piece_address      (piece_address[lane*`DN_HADDR_W+:`DN_HADDR_W]),
          .m_piece_length       (piece_length[13*lane+:13]),
          .m_piece_qpn          (piece_qpn[lane*`DN_QPN_W+:`DN_QPN_W]),
          .piece_done           (piece_done[lane]),
          .m_release_valid      (release_valid[lane]),
          .m_release_ready      (release_ready[lane]),
          .m_release_packet     (release_packet[lane*`DN_RXPKT_W+:`DN_RXPKT_W]),
          .m_release_event_only (release_event_only[lane]),
          .m_release_event_valid(release_event_valid[lane]),
          .m_release_event      (release_event[lane*`DN_RSPEV_W+:`DN_RSPEV_W]),
          .m_release_dropped    (release_dropped[lane]),
          .m_release_error      (release_error[3*lane+:3]),
          .m_release_cqn        (release_cqn[lane*`DN_CQN_W+:`DN_CQN_W]),
          .m_release_srqn       (release_srqn[lane*`DN_SRQN_W+:`DN_SRQN_W]),
          .m_release_pmtu       (release_pmtu[lane*3+:3]),
          .m_release_job_valid  (release_job_valid[lane]),
          .m_release_job        (release_job[lane*`DN_RJOB_W+:`DN_RJOB_W])
      );

      assign key_rsp_valid[lane]  = s_pkey_rsp_valid & (s_pkey_rsp_data[`DN_KRSP_TAG] == lane);
      assign read_rsp_valid[lane] = s_rsprd_rsp_valid & (read_rsp_source == lane);
      assign piece_done[lane]     = writer_done & (writer_done_lane == lane);
    end
  endgenerate

  // ==========================================================================
  // Receive WQEs of messages in progress
  // ==========================================================================
  // Host read answers and releases reach one lane a cycle, so at most one
  // lane fills and one drops in any cycle.
  reg     [`DN_RWQE_KEY_W-1:0] fill_key;
  reg                          fill_high;
  reg     [`DN_RWQE_KEY_W-1:0] drop_key;
  integer                      source;

  wire                         ahead_fill;
  wire    [`DN_RWQE_KEY_W-1:0] ahead_key;
  wire                         ahead_high;

  always @* begin
    fill_key  = ahead_key;
    fill_high = ahead_high;
    drop_key  = {`DN_RWQE_KEY_W{1'b0}};
    for (source = 0; source < LANES; source = source + 1) begin
      if (cache_fill[source]) begin
        fill_key  = cache_key[source*`DN_RWQE_KEY_W+:`DN_RWQE_KEY_W];
        fill_high = cache_fill_high[source];
      end
      if (cache_drop[source]) begin
        drop_key = cache_key[source*`DN_RWQE_KEY_W+:`DN_RWQE_KEY_W];
      end
    end
  end

  dn_resp_rwqe #(
      .LANES  (LANES),
      .LANE_W (LANE_W),
      .INDEX_W(`DN_RWQE_INDEX_W),
      .TAG_W  (`DN_RWQE_KEY_W - `DN_RWQE_INDEX_W)
  ) u_rwqe (
      .clk(clk),
      .rst(rst),
      .s_lookup_valid(cache_valid),
      .s_lookup_ready(cache_ready),
      .s_lookup_key(cache_key),
      .m_answer_valid(cache_answer),
      .m_answer_hit(cache_hit),
      .m_answer_rwqe(cache_rwqe),
      .fill_valid((|cache_fill) | ahead_fill),
      .fill_ahead(ahead_fill),
      .fill_key(fill_key),
      .fill_rwqe     (fill_high ? s_rsprd_rsp_data[`DN_DATA_W-1:`DN_RWQE_W] :
                                  s_rsprd_rsp_data[`DN_RWQE_W-1:0]),
      .drop_valid(|cache_drop),
      .drop_key(drop_key),
      .clear(s_qperr_valid)
  );

  // ==========================================================================
  // Receive WQEs read ahead
  // ==========================================================================
  wire                     ahead_conn_valid;
  wire                     ahead_conn_ready;
  wire [`DN_SLOTREQ_W-1:0] ahead_conn_data;
  wire                     ahead_conn_rsp_valid;

  dn_resp_ahead #(
      .SRQ_EN(SRQ_EN)
  ) u_ahead (
      .clk          (clk),
      .rst          (rst),
      .s_hint_valid (s_rahead_valid & ~rst),
      .s_hint_data  (s_rahead_data),
      .m_conn_valid (ahead_conn_valid),
      .m_conn_ready (ahead_conn_ready),
      .m_conn_data  (ahead_conn_data),
      .s_conn_valid (ahead_conn_rsp_valid),
      .s_conn_data  (s_rconn_rsp_data),
      .srq_base     (srq_entry[SRQ_ADDR_W-1:0]),
      .srq_log      (srq_entry[SRQ_ENTRY_W-1:SRQ_ADDR_W]),
      .m_read_valid (read_valid[AHEAD_SOURCE]),
      .m_read_ready (read_ready[AHEAD_SOURCE]),
      .m_read_line  (read_line[AHEAD_SOURCE*(`DN_HADDR_W-7)+:(`DN_HADDR_W-7)]),
      .m_read_tag   (read_tag[2*AHEAD_SOURCE+:2]),
      .s_read_valid (read_rsp_valid[AHEAD_SOURCE]),
      .s_read_tag   (read_rsp_user[1:0]),
      .s_read_error (s_rsprd_rsp_data[`DN_RDDAT_ERR]),
      .fill_valid   (ahead_fill),
      .fill_key     (ahead_key),
      .fill_high    (ahead_high),
      .s_qperr_valid(s_qperr_valid)
  );

  assign read_rsp_valid[AHEAD_SOURCE] = s_rsprd_rsp_valid & (read_rsp_source == AHEAD_SOURCE);

  // ==========================================================================
  // Connection segment, SRQ table and commands
  // ==========================================================================
  wire       cmd_done_out;
  wire [7:0] cmd_status_out;

  always @* begin
    cmd_done   = cmd_done_out;
    cmd_status = cmd_status_out;
  end

  wire [CONNS-1:0] conn_ready_all;
  wire [CONNS-1:0] conn_rsp_valid_all;

  assign conn_ready           = conn_ready_all[LANES-1:0];
  assign ahead_conn_ready     = conn_ready_all[LANES];
  assign conn_rsp_valid       = conn_rsp_valid_all[LANES-1:0];
  assign ahead_conn_rsp_valid = conn_rsp_valid_all[LANES];

  dn_resp_conn #(
      .SRQ_EN(SRQ_EN),
      .LANES (CONNS),
      .LANE_W(CONN_W)
  ) u_conn (
      .clk              (clk),
      .rst              (rst),
      .s_cmd_valid      (s_cmd_valid),
      .s_cmd_data       (s_cmd_data),
      .cmd_done         (cmd_done_out),
      .cmd_status       (cmd_status_out),
      .s_conn_valid     ({ahead_conn_valid, conn_valid}),
      .s_conn_ready     (conn_ready_all),
      .s_conn_data      ({ahead_conn_data, conn_data}),
      .m_conn_rsp_valid (conn_rsp_valid_all),
      .m_rconn_valid    (rconn_valid_out),
      .m_rconn_ready    (m_rconn_ready),
      .m_rconn_data     (m_rconn_data),
      .s_rconn_rsp_valid(s_rconn_rsp_valid),
      .s_rconn_rsp_data (s_rconn_rsp_data),
      .srq_entry        (srq_entry)
  );

  // ==========================================================================
  // SRQ WQEs cut by a QP error
  // ==========================================================================
  wire                 cut_cpl_valid;
  wire                 cut_cpl_ready;
  wire [`DN_CPL_W-1:0] cut_cpl_data;
  wire [`DN_PSN_W-1:0] cut_cpl_first;
  wire [`DN_PSN_W-1:0] cut_cpl_span;

  dn_resp_cut u_cut (
      .clk         (clk),
      .rst         (rst),
      .s_cut_valid (s_cut_valid),
      .s_cut_ready (s_cut_ready),
      .s_cut_data  (s_cut_data),
      .m_cpl_valid (cut_cpl_valid),
      .m_cpl_ready (cut_cpl_ready),
      .m_cpl_data  (cut_cpl_data),
      .m_cpl_first (cut_cpl_first),
      .m_cpl_span  (cut_cpl_span)
  );

  // ==========================================================================
  // Key checks, answered by tag
  // ==========================================================================
  wire [ LANES-1:0] key_grant;
  wire [LANE_W-1:0] key_lane;
  wire              key_any;

  dn_resp_pick #(
      .N(LANES)
  ) u_key_pick (
      .clk        (clk),
      .rst        (rst),
      .request    (key_valid),
      .ready      (m_pkey_ready),
      .grant      (key_grant),
      .grant_index(key_lane),
      .grant_valid(key_any)
  );

  assign pkey_valid_out = key_any;
  assign m_pkey_data    = key_data[key_lane*`DN_KREQ_W+:`DN_KREQ_W];
  assign key_ready      = m_pkey_ready ? key_grant : {LANES{1'b0}};

  // ==========================================================================
  // Host reads: lanes and ring entries, answered by source
  // ==========================================================================
  wire [    SOURCES-1:0] read_grant;
  wire [   SOURCE_W-1:0] read_source;
  wire                   read_any;
  wire                   ring_fetch_valid;
  wire [`DN_HADDR_W-1:7] ring_fetch_line;
  wire [  `DN_QPN_W-1:0] ring_fetch_qpn;

  assign read_valid[LANES] = ring_fetch_valid;
  assign read_line[LANES*(`DN_HADDR_W-7)+:(`DN_HADDR_W-7)] = ring_fetch_line;
  assign read_tag[2*LANES+:2] = 2'd0;
  assign read_rsp_valid[LANES] = s_rsprd_rsp_valid & (read_rsp_source == RING_SOURCE);

  dn_resp_pick #(
      .N(SOURCES)
  ) u_read_pick (
      .clk        (clk),
      .rst        (rst),
      .request    (read_valid),
      .ready      (m_rsprd_ready),
      .grant      (read_grant),
      .grant_index(read_source),
      .grant_valid(read_any)
  );

  // Source numbers past the last source never occur, and reads of them see
  // zero padding so synthesis and simulation agree.
  localparam SOURCE_SLOTS = 1 << SOURCE_W;
  localparam LINE_W = `DN_HADDR_W - 7;

  wire [SOURCE_SLOTS*LINE_W-1:0] read_line_padded = {
    {((SOURCE_SLOTS - SOURCES) * LINE_W) {1'b0}}, read_line
  };
  wire [2*SOURCE_SLOTS-1:0] read_tag_padded = {{(2 * (SOURCE_SLOTS - SOURCES)) {1'b0}}, read_tag};
  reg [`DN_RDREQ_W-1:0] read_request;
  reg [23:0] read_user;

  always @* begin
    read_request = {`DN_RDREQ_W{1'b0}};
    read_request[`DN_RDREQ_ADDR] = {read_line_padded[read_source*LINE_W+:LINE_W], 7'd0};
    read_request[`DN_RDREQ_BEATS] = 3'd1;
    read_user = {{(22 - SOURCE_W) {1'b0}}, read_source, read_tag_padded[2*read_source+:2]};
    // A ring entry read names its QP, so a host error on it moves that QP to
    // ERROR. The lanes handle the errors of their own reads.
    if (read_source == RING_SOURCE) begin
      read_user[`DN_RDUSER_QPV] = 1'b1;
      read_user[`DN_RDUSER_QPN] = ring_fetch_qpn;
    end
    read_request[`DN_RDREQ_USER] = read_user;
  end

  assign rsprd_valid_out = read_any;
  assign m_rsprd_data    = read_request;
  assign read_ready      = m_rsprd_ready ? read_grant : {SOURCES{1'b0}};

  // ==========================================================================
  // Write engine and host write channel
  // ==========================================================================
  wire              write_taken;
  wire [LANE_W-1:0] write_lane;
  wire [LANE_W-1:0] host_lane;
  wire              host_room;

  dn_resp_hostwr #(
      .LANES (LANES),
      .LANE_W(LANE_W)
  ) u_host (
      .clk                  (clk),
      .rst                  (rst),
      .s_piece_valid        (piece_valid),
      .s_piece_ready        (piece_ready),
      .s_piece_pid          (piece_pid),
      .s_piece_source       (piece_source),
      .s_piece_address      (piece_address),
      .s_piece_length       (piece_length),
      .s_piece_qpn          (piece_qpn),
      .done_valid           (writer_done),
      .done_lane            (writer_done_lane),
      .m_rxrd_resp_valid    (rxrd_resp_valid_out),
      .m_rxrd_resp_ready    (m_rxrd_resp_ready),
      .m_rxrd_resp_data     (m_rxrd_resp_data),
      .s_rxrd_resp_rsp_valid(s_rxrd_resp_rsp_valid),
      .s_rxrd_resp_rsp_data (s_rxrd_resp_rsp_data),
      .s_write_valid        (write_valid),
      .s_write_ready        (write_ready),
      .s_write_data         (write_data),
      .write_taken          (write_taken),
      .write_lane           (write_lane),
      .m_rspwr_valid        (rspwr_valid_out),
      .m_rspwr_ready        (m_rspwr_ready & host_go),
      .m_rspwr_data         (m_rspwr_data),
      .m_rspwr_lane         (host_lane)
  );

  // packet of each host write, named at its first beat, which waits for room
  // to name it
  reg                    host_open_reg;
  wire                   host_fire = rspwr_valid_out & m_rspwr_ready & host_go;
  // the PSN, slot and receive WQE of the writing lane's packet are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_RXPKT_W-1:0] host_packet = release_packet[host_lane*`DN_RXPKT_W+:`DN_RXPKT_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   host_first = host_fire & ~host_open_reg;

  // RQ WQE taken by the message of the writing packet
  wire [            7:0] host_opcode = host_packet[`DN_RXPKT_OPCODE];
  wire                   host_rq_wqe = (host_packet[`DN_RXPKT_CLASS] == `DN_RXC_NEW) &
                                       ~host_packet[`DN_RXPKT_SRQ] &
                                       ((host_opcode <= `DN_OP_SEND_ONLY_IMM) |
                                        (host_opcode == `DN_OP_WRITE_LAST_IMM) |
                                        (host_opcode == `DN_OP_WRITE_ONLY_IMM));

  assign host_go = host_open_reg | host_room;

  always @(posedge clk) begin
    if (rst) begin
      host_open_reg <= 1'b0;
    end else if (host_fire) begin
      host_open_reg <= ~m_rspwr_data[`DN_WRBEAT_LAST];
    end
  end

  // a ring entry written to the host also fills the entry cache
  wire ring_fill = write_taken & write_ring[write_lane];
  // the writing lane's packet names the QP
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_RXPKT_W-1:0] write_packet = release_packet[write_lane*`DN_RXPKT_W+:`DN_RXPKT_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Atomics in flight
  // ==========================================================================
  // new atomics as the park list takes them, and as lanes take them
  wire [7:0] commit_op = s_rxreq_data[`DN_RXPKT_OPCODE];
  wire [7:0] handover_op = packet_data[`DN_RXPKT_OPCODE];
  wire commit_valid = rxreq_valid_in & rxreq_ready_out;
  wire commit_atomic = (ATOMIC_EN != 0) & (s_rxreq_data[`DN_RXPKT_CLASS] == `DN_RXC_NEW) &
                       ((commit_op == `DN_OP_CMP_SWAP) | (commit_op == `DN_OP_FETCH_ADD));
  wire handover_valid = |packet_valid;
  wire handover_atomic = (ATOMIC_EN != 0) & ~packet_event_only &
                         (packet_data[`DN_RXPKT_CLASS] == `DN_RXC_NEW) &
                         ((handover_op == `DN_OP_CMP_SWAP) | (handover_op == `DN_OP_FETCH_ADD));
  reg [LANE_W-1:0] handover_lane;
  integer taker;

  always @* begin
    handover_lane = {LANE_W{1'b0}};
    for (taker = 0; taker < LANES; taker = taker + 1) begin
      if (packet_valid[taker]) begin
        handover_lane = handover_lane | taker[LANE_W-1:0];
      end
    end
  end

  dn_resp_atomic #(
      .LANES (LANES),
      .LANE_W(LANE_W)
  ) u_atomic (
      .clk            (clk),
      .rst            (rst),
      .commit_valid   (commit_valid),
      .commit_atomic  (commit_atomic),
      .handover_valid (handover_valid),
      .handover_lane  (handover_lane),
      .handover_seq   (packet_seq),
      .handover_atomic(handover_atomic),
      .pending        (atomic_pending),
      .seq            (atomic_seq),
      .claim          (atomic_claim),
      .address        (atomic_address),
      .free           (atomic_free),
      .turn           (atomic_turn),
      .oldest_valid   (oldest_valid),
      .oldest_seq     (oldest_seq),
      .window_full    (atomic_window_full)
  );

  // ==========================================================================
  // QP resets
  // ==========================================================================
  // QP_CREATE, QP_DESTROY and a move to RESET end what is kept of a QP's
  // failures
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] cmd_state = s_cmd_data[`DN_CMD_ARG1];
  wire [31:0] cmd_qpn = s_cmd_data[`DN_CMD_ARG0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] cmd_op = s_cmd_data[`DN_CMD_OP];
  wire qp_clear_valid;
  wire [`DN_QPN_W-1:0] qp_clear_qpn;

  assign qp_clear_valid = s_cmd_valid & ((cmd_op == `DN_CMD_QP_CREATE) |
                                         (cmd_op == `DN_CMD_QP_DESTROY) |
                                         ((cmd_op == `DN_CMD_QP_MODIFY) &
                                          (cmd_state[2:0] == `DN_QPS_RESET)));
  assign qp_clear_qpn = cmd_qpn[`DN_QPN_W-1:0];

  // ==========================================================================
  // Release, completions and errors
  // ==========================================================================
  wire                     update_valid;
  wire                     update_ready;
  wire [    `DN_QPN_W-1:0] update_qpn;
  wire [  `DN_CSLOT_W-1:0] update_cslot;
  wire                     update_ack_valid;
  wire [              7:0] update_ack_syndrome;
  wire [    `DN_PSN_W-1:0] update_ack_psn;
  wire [    `DN_MSN_W-1:0] update_ack_msn;
  wire                     update_ack_msn_valid;
  wire                     update_ring_valid;
  wire [`DN_RRE_IDX_W-1:0] update_ring_index;
  wire                     update_job_valid;
  wire [   `DN_RJOB_W-1:0] update_job;
  wire                     update_dup;
  wire [  `DN_WRNUM_W-1:0] update_mark;
  wire                     update_receive;
  wire                     state_drop_valid;
  wire [    `DN_QPN_W-1:0] state_drop_qpn;
  wire                     state_drop_queued_valid;
  wire [    `DN_PSN_W-1:0] state_drop_queued_psn;
  wire                     unacked_valid;
  wire [    `DN_QPN_W-1:0] unacked_qpn;
  wire                     unacked_flush;
  wire [    `DN_PSN_W-1:0] unacked_psn;

  dn_resp_release #(
      .LANES (LANES),
      .LANE_W(LANE_W),
      .DROPS (DROPS)
  ) u_release (
      .clk                   (clk),
      .rst                   (rst),
      .wr_issued             (wr_issued),
      .wr_done               (wr_done),
      .write_first           (host_first),
      .write_room            (host_room),
      .write_psn             (host_packet[`DN_RXPKT_PSN]),
      .write_cslot           (host_packet[`DN_RXPKT_CSLOT]),
      .write_rwqe_valid      (host_rq_wqe),
      .write_rwqe_index      (host_packet[`DN_RXPKT_RQ_INDEX]),
      .s_wrrsp_valid         (s_rspwr_rsp_valid),
      .s_wrrsp_data          (s_rspwr_rsp_data),
      .s_release_valid       (release_valid),
      .s_release_ready       (release_ready),
      .s_release_packet      (release_packet),
      .s_release_event_only  (release_event_only),
      .s_release_event_valid (release_event_valid),
      .s_release_event       (release_event),
      .s_release_dropped     (release_dropped),
      .s_release_error       (release_error),
      .s_release_cqn         (release_cqn),
      .s_release_srqn        (release_srqn),
      .s_release_pmtu        (release_pmtu),
      .s_release_job_valid   (release_job_valid),
      .s_release_job         (release_job),
      .pop_valid             (pop_valid),
      .pop_lane              (pop_lane),
      .s_cut_valid           (cut_cpl_valid),
      .s_cut_ready           (cut_cpl_ready),
      .s_cut_data            (cut_cpl_data),
      .s_cut_first           (cut_cpl_first),
      .s_cut_span            (cut_cpl_span),
      .cut_arrive_valid      (s_cut_valid),
      .cut_arrive_qpn        (s_cut_data[`DN_RXCUT_QPN]),
      .drop_valid            (drop_valid),
      .drop_qpn              (drop_qpn),
      .drop_cslot            (drop_cslot),
      .drop_active           (drop_active),
      .s_qperr_valid         (s_qperr_valid),
      .s_qperr_data          (s_qperr_data),
      .qperr_room            (qperr_room),
      .qp_clear_valid        (qp_clear_valid),
      .qp_clear_qpn          (qp_clear_qpn),
      .s_known_valid         (s_rspknown_valid),
      .s_known_qpn           (s_rspknown_data),
      .drop_run              (state_init),
      .m_drop_valid          (state_drop_valid),
      .m_drop_qpn            (state_drop_qpn),
      .m_drop_queued_valid   (state_drop_queued_valid),
      .m_drop_queued_psn     (state_drop_queued_psn),
      .s_unacked_valid       (unacked_valid),
      .s_unacked_qpn         (unacked_qpn),
      .s_unacked_flush       (unacked_flush),
      .s_unacked_psn         (unacked_psn),
      .s_refuse_valid        (s_rrefuse_valid),
      .s_refuse_ready        (rrefuse_ready_out),
      .s_refuse_qpn          (s_rrefuse_data),
      .rxdone_valid          (rxdone_valid_out),
      .rxdone_data           (rxdone_data_out),
      .punpin_valid          (punpin_valid_out),
      .punpin_data           (punpin_data_out),
      .m_rcpl_valid          (rcpl_valid_out),
      .m_rcpl_ready          (m_rcpl_ready),
      .m_rcpl_data           (m_rcpl_data),
      .m_rsperr_valid        (rsperr_valid_out),
      .m_rsperr_ready        (m_rsperr_ready),
      .m_rsperr_data         (m_rsperr_data),
      .m_rqnote_valid        (rqnote_valid_out),
      .m_rqnote_ready        (m_rqnote_ready),
      .m_rqnote_data         (m_rqnote_data),
      .m_update_valid        (update_valid),
      .m_update_ready        (update_ready),
      .m_update_qpn          (update_qpn),
      .m_update_cslot        (update_cslot),
      .m_update_ack_valid    (update_ack_valid),
      .m_update_ack_syndrome (update_ack_syndrome),
      .m_update_ack_psn      (update_ack_psn),
      .m_update_ack_msn      (update_ack_msn),
      .m_update_ack_msn_valid(update_ack_msn_valid),
      .m_update_ring_valid   (update_ring_valid),
      .m_update_ring_index   (update_ring_index),
      .m_update_job_valid    (update_job_valid),
      .m_update_job          (update_job),
      .m_update_dup          (update_dup),
      .m_update_mark         (update_mark),
      .m_update_receive      (update_receive)
  );

  // ==========================================================================
  // Response state and jobs
  // ==========================================================================
  wire                     ring_valid;
  wire                     ring_ready;
  wire [    `DN_QPN_W-1:0] ring_qpn;
  wire [  `DN_CSLOT_W-1:0] ring_cslot;
  wire [`DN_RRE_IDX_W-1:0] ring_index;
  wire [  `DN_WRNUM_W-1:0] ring_mark;
  wire                     direct_valid;
  wire                     direct_ready;
  wire [   `DN_RJOB_W-1:0] direct_job;
  wire                     entry_valid;
  wire                     entry_ready;
  wire [   `DN_RJOB_W-1:0] entry_job;

  dn_resp_state u_state (
      .clk                   (clk),
      .rst                   (rst),
      .init_done             (state_init),
      .s_update_valid        (update_valid),
      .s_update_ready        (update_ready),
      .s_update_qpn          (update_qpn),
      .s_update_cslot        (update_cslot),
      .s_update_ack_valid    (update_ack_valid),
      .s_update_ack_syndrome (update_ack_syndrome),
      .s_update_ack_psn      (update_ack_psn),
      .s_update_ack_msn      (update_ack_msn),
      .s_update_ack_msn_valid(update_ack_msn_valid),
      .s_update_ring_valid   (update_ring_valid),
      .s_update_ring_index   (update_ring_index),
      .s_update_job_valid    (update_job_valid),
      .s_update_job          (update_job),
      .s_update_dup          (update_dup),
      .s_update_receive      (update_receive),
      .s_dup_valid           (dup_valid),
      .s_dup_qpn             (dup_qpn),
      .flight_room           (dup_room),
      .m_dupdrop_valid       (m_dupdrop_valid),
      .s_update_mark         (update_mark),
      .s_rjdone_valid        (s_rjdone_valid),
      .s_rjdone_data         (s_rjdone_data),
      .s_drop_valid          (state_drop_valid),
      .s_drop_qpn            (state_drop_qpn),
      .s_drop_queued_valid   (state_drop_queued_valid),
      .s_drop_queued_psn     (state_drop_queued_psn),
      .m_unacked_valid       (unacked_valid),
      .m_unacked_qpn         (unacked_qpn),
      .m_unacked_flush       (unacked_flush),
      .m_unacked_psn         (unacked_psn),
      .m_ring_valid          (ring_valid),
      .m_ring_ready          (ring_ready),
      .m_ring_qpn            (ring_qpn),
      .m_ring_cslot          (ring_cslot),
      .m_ring_index          (ring_index),
      .m_ring_mark           (ring_mark),
      .m_job_valid           (direct_valid),
      .m_job_ready           (direct_ready),
      .m_job_data            (direct_job)
  );

  dn_resp_ring u_ring (
      .clk          (clk),
      .rst          (rst),
      .ring_base    (ring_base),
      .wr_done      (wr_done),
      .fill_valid   (ring_fill),
      .fill_qpn     (write_packet[`DN_RXPKT_QPN]),
      .fill_index   (write_index[write_lane*`DN_RRE_IDX_W+:`DN_RRE_IDX_W]),
      .fill_entry   (write_entry[write_lane*`DN_RRE_W+:`DN_RRE_W]),
      .s_ring_valid (ring_valid),
      .s_ring_ready (ring_ready),
      .s_ring_qpn   (ring_qpn),
      .s_ring_cslot (ring_cslot),
      .s_ring_index (ring_index),
      .s_ring_mark  (ring_mark),
      .m_fetch_valid(ring_fetch_valid),
      .m_fetch_ready(read_ready[LANES]),
      .m_fetch_line (ring_fetch_line),
      .m_fetch_qpn  (ring_fetch_qpn),
      .s_fetch_valid(read_rsp_valid[LANES]),
      .s_fetch_data (s_rsprd_rsp_data),
      .m_job_valid  (entry_valid),
      .m_job_ready  (entry_ready),
      .m_job_data   (entry_job)
  );

  // Each QP has at most one job between issue and its done notice, so the
  // two job sources need no order between them.
  wire [1:0] job_grant;
  wire       job_source;

  dn_resp_pick #(
      .N(2)
  ) u_job_pick (
      .clk        (clk),
      .rst        (rst),
      .request    ({entry_valid, direct_valid}),
      .ready      (m_rjob_ready),
      .grant      (job_grant),
      .grant_index(job_source),
      .grant_valid(rjob_valid_out)
  );

  assign m_rjob_data  = job_source ? entry_job : direct_job;
  assign entry_ready  = m_rjob_ready & job_grant[1] & ~rst;
  assign direct_ready = m_rjob_ready & job_grant[0] & ~rst;

endmodule
