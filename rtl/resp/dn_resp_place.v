// ----------------------------------------------------------------------------
// dn_resp_place.v
// Placement lane for one QP's head packet
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_place #(
    parameter SRQ_EN    = 1,
    parameter ATOMIC_EN = 1,
    parameter LANE      = 0,
    parameter DROPS     = 8
) (
    input wire                   clk,
    input wire                   rst,
    input wire [`DN_HADDR_W-1:0] ring_base,
    input wire [`DN_WRNUM_W-1:0] wr_issued,
    input wire [`DN_WRNUM_W-1:0] wr_done,

    // head packet of the lane's QP
    input wire                   s_packet_valid,
    input wire [`DN_RXPKT_W-1:0] s_packet_data,
    input wire                   s_packet_event_only,
    input wire                   s_packet_event_valid,
    input wire [`DN_RSPEV_W-1:0] s_packet_event,
    input wire [ `DN_RSEQ_W-1:0] s_packet_seq,
    input wire                   behind,

    // QPs whose work is dropped
    input wire [          DROPS-1:0] drop_valid,
    input wire [DROPS*`DN_QPN_W-1:0] drop_qpn,

    // connection segment
    output wire                      m_conn_valid,
    input  wire                      m_conn_ready,
    output wire [ `DN_SLOTREQ_W-1:0] m_conn_data,
    input  wire                      s_conn_valid,
    // placement reads the PD, queues, flags, PMTU and receive CQ
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_QPC_CONN_W-1:0] s_conn_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // shared receive queue table, answered the next cycle
    output wire                   srq_read,
    output wire [ `DN_SRQN_W-1:0] srq_number,
    input  wire [`DN_HADDR_W-1:6] srq_base,
    input  wire [            3:0] srq_log,

    // key checks
    output wire                  m_key_valid,
    input  wire                  m_key_ready,
    output wire [`DN_KREQ_W-1:0] m_key_data,
    input  wire                  s_key_valid,
    // the tag only routes the answer here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_KRSP_W-1:0] s_key_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // receive WQEs of messages in progress
    output wire                      m_cache_valid,
    input  wire                      m_cache_ready,
    output wire [`DN_RWQE_KEY_W-1:0] m_cache_key,
    input  wire                      s_cache_valid,
    input  wire                      s_cache_hit,
    input  wire [    `DN_RWQE_W-1:0] s_cache_rwqe,
    output wire                      cache_fill,
    output wire                      cache_fill_high,
    output wire                      cache_drop,

    // one-beat host reads: receive WQE, atomic target, ring lines
    output wire                   m_read_valid,
    input  wire                   m_read_ready,
    output wire [`DN_HADDR_W-1:7] m_read_line,
    output wire [            1:0] m_read_tag,
    input  wire                   s_read_valid,
    input  wire [            1:0] s_read_tag,
    // beat number and user bits are routed before they reach the lane
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_RDDAT_W-1:0] s_read_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // one-beat host writes: ring entries and atomic results
    output wire                     m_write_valid,
    input  wire                     m_write_ready,
    output wire [ `DN_WRBEAT_W-1:0] m_write_data,
    output wire                     m_write_ring,
    output wire [`DN_RRE_IDX_W-1:0] m_write_index,
    output wire [    `DN_RRE_W-1:0] m_write_entry,

    // atomics in flight by 8-byte address, in commit order
    output wire                   atomic_pending,
    output wire [ `DN_RSEQ_W-1:0] atomic_seq,
    output wire                   atomic_claim,
    output wire [`DN_HADDR_W-1:3] atomic_address,
    input  wire                   atomic_turn,
    output wire                   atomic_free,

    // pieces to the write engine
    output wire                    m_piece_valid,
    input  wire                    m_piece_ready,
    output wire [`DN_RX_PID_W-1:0] m_piece_pid,
    output wire [            12:0] m_piece_source,
    output wire [ `DN_HADDR_W-1:0] m_piece_address,
    output wire [            12:0] m_piece_length,
    output wire [   `DN_QPN_W-1:0] m_piece_qpn,
    input  wire                    piece_done,

    // packet finished
    output wire                   m_release_valid,
    input  wire                   m_release_ready,
    output wire [`DN_RXPKT_W-1:0] m_release_packet,
    output wire                   m_release_event_only,
    output wire                   m_release_event_valid,
    output wire [`DN_RSPEV_W-1:0] m_release_event,
    output wire                   m_release_dropped,
    output wire [            2:0] m_release_error,
    output wire [  `DN_CQN_W-1:0] m_release_cqn,
    output wire [ `DN_SRQN_W-1:0] m_release_srqn,
    output wire [            2:0] m_release_pmtu,
    output wire                   m_release_job_valid,
    output wire [ `DN_RJOB_W-1:0] m_release_job
);

  // ==========================================================================
  // Steps, error kinds and sizes
  // ==========================================================================
  localparam STEP_W = 5;
  localparam STEP_IDLE = 5'd0;
  localparam STEP_CONN = 5'd1;
  localparam STEP_CONN_WAIT = 5'd2;
  localparam STEP_ADDRESS = 5'd3;
  localparam STEP_FETCH = 5'd4;
  localparam STEP_FETCH_WAIT = 5'd5;
  localparam STEP_SUMS = 5'd6;
  localparam STEP_TOTAL = 5'd7;
  localparam STEP_LOCATE = 5'd8;
  localparam STEP_SPAN = 5'd9;
  localparam STEP_KEY = 5'd10;
  localparam STEP_KEY_WAIT = 5'd11;
  localparam STEP_BACKOFF = 5'd12;
  localparam STEP_WRITE = 5'd13;
  localparam STEP_RING = 5'd14;
  localparam STEP_ORDER = 5'd15;
  localparam STEP_CLAIM = 5'd16;
  localparam STEP_TURN = 5'd17;
  localparam STEP_ATOMIC_READ = 5'd18;
  localparam STEP_ATOMIC_WAIT = 5'd19;
  localparam STEP_ATOMIC_SUM = 5'd20;
  localparam STEP_ATOMIC_WRITE = 5'd21;
  localparam STEP_MARK = 5'd22;
  localparam STEP_SETTLE = 5'd23;
  localparam STEP_SCAN_READ = 5'd24;
  localparam STEP_SCAN_WAIT = 5'd25;
  localparam STEP_JOB = 5'd26;
  localparam STEP_RELEASE = 5'd27;
  localparam STEP_LOOKUP = 5'd28;
  localparam STEP_LOOKUP_WAIT = 5'd29;

  localparam ERROR_NONE = 3'd0;
  localparam ERROR_LENGTH = 3'd1;
  localparam ERROR_ACCESS = 3'd2;
  localparam ERROR_HOST = 3'd3;
  localparam ERROR_INVALID = 3'd4;

  localparam KS_W = 3;
  localparam SEQ_W = `DN_WRNUM_W;
  localparam BACKOFF_W = 4;

  // RQ ring address above its 64-byte alignment in the connection segment
  localparam RQ_ADDR_HIGH = 127;
  localparam RQ_ADDR_LOW = 70;


  // ==========================================================================
  // Packet held by the lane
  // ==========================================================================
  reg [`DN_RXPKT_W-1:0] packet_reg;
  reg event_only_reg;
  reg event_valid_reg;
  reg [`DN_RSPEV_W-1:0] event_reg;
  reg [SEQ_W-1:0] head_mark_reg;
  reg [`DN_RSEQ_W-1:0] commit_seq_reg;
  reg [2:0] error_reg;
  reg dropped_reg;
  reg [STEP_W-1:0] step_reg;
  reg open_reg;
  reg clear_reg;

  wire take = s_packet_valid & (step_reg == STEP_IDLE);

  // A packet taken while the packet ahead of it in its QP is still held by
  // another lane reads its connection, receive WQE and keys at once, but
  // writes, orders and releases nothing until that lane has released and
  // the drop set has seen the outcome.
  wire side_step = (step_reg == STEP_WRITE) | (step_reg == STEP_RING) |
                   (step_reg == STEP_ORDER) | (step_reg == STEP_RELEASE);
  wire opening = side_step & ~open_reg & clear_reg;

  always @(posedge clk) begin
    if (take) begin
      packet_reg      <= s_packet_data;
      event_only_reg  <= s_packet_event_only;
      event_valid_reg <= s_packet_event_valid;
      event_reg       <= s_packet_event;
      commit_seq_reg  <= s_packet_seq;
    end
    if (take | opening) begin
      head_mark_reg <= wr_issued;
    end
  end

  wire [7:0] op = packet_reg[`DN_RXPKT_OPCODE];
  wire op_write = (op >= `DN_OP_WRITE_FIRST) & (op <= `DN_OP_WRITE_ONLY_IMM);
  wire op_send = (op <= `DN_OP_SEND_ONLY_IMM);
  wire op_read = (op == `DN_OP_READ_REQ);
  wire op_cmp_swap = (op == `DN_OP_CMP_SWAP);
  wire op_atomic = op_cmp_swap | (op == `DN_OP_FETCH_ADD);
  wire is_new = (packet_reg[`DN_RXPKT_CLASS] == `DN_RXC_NEW);
  wire is_duplicate = (packet_reg[`DN_RXPKT_CLASS] == `DN_RXC_DUP);
  wire [12:0] payload = packet_reg[`DN_RXPKT_PAYLOAD_LEN];
  wire [`DN_LEN_W-1:0] message_offset = packet_reg[`DN_RXPKT_MSG_OFFSET];
  wire [`DN_LEN_W-1:0] read_length = packet_reg[`DN_RXPKT_DMALEN];
  wire [`DN_IDX_W-1:0] rwqe_index = packet_reg[`DN_RXPKT_RQ_INDEX];
  wire [`DN_QPN_W-1:0] qpn = event_only_reg ? event_reg[`DN_RSPEV_QPN] : packet_reg[`DN_RXPKT_QPN];
  wire [`DN_PSN_W-1:0] psn = packet_reg[`DN_RXPKT_PSN];
  wire [`DN_RRE_IDX_W-1:0] rre_index = packet_reg[`DN_RXPKT_RRE_INDEX];
  wire [`DN_MSN_W-1:0] event_msn = event_valid_reg ? event_reg[`DN_RSPEV_MSN] : {`DN_MSN_W{1'b0}};

  // QP in the drop set
  reg qp_dropped;
  integer drop;

  always @* begin
    qp_dropped = 1'b0;
    for (drop = 0; drop < DROPS; drop = drop + 1) begin
      if (drop_valid[drop] && drop_qpn[drop*`DN_QPN_W+:`DN_QPN_W] == qpn) begin
        qp_dropped = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Connection fields
  // ==========================================================================
  reg [`DN_PD_W-1:0] pd_reg;
  reg [`DN_CQN_W-1:0] cqn_reg;
  reg [`DN_SRQN_W-1:0] srqn_reg;
  reg [`DN_HADDR_W-1:6] rq_base_reg;
  reg [3:0] rq_log_reg;
  reg [2:0] pmtu_reg;

  wire request_srq = (SRQ_EN != 0) & packet_reg[`DN_RXPKT_SRQ];
  // the QP's remote write, read and atomic enables
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] conn_flags = s_conn_data[`DN_QPC_FLAGS];
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Receive WQE and its SGEs
  // ==========================================================================
  reg [`DN_HADDR_W-1:6] fetch_address_reg;
  reg [1:0] sge_reg;

  // A message's receive WQE is kept on chip from its first packet, or from
  // its read ahead, to its last packet. A QP has four entries, by the low
  // bits of the WQE index, so the WQEs read ahead wait beside the one of a
  // message still being placed. The key holds the WQE's address, so a WQE read for a QP whose slot
  // or queue has changed since is never taken.
  wire [`DN_QPN_W-1:0] queue_number = request_srq ?
                                      {{(`DN_QPN_W - `DN_SRQN_W) {1'b0}}, srqn_reg} : qpn;
  wire [`DN_RWQE_INDEX_W-1:0] cache_index = request_srq ? rwqe_index[`DN_RWQE_INDEX_W-1:0] :
                                            {qpn[`DN_RWQE_INDEX_W-3:0], rwqe_index[1:0]};

  assign m_cache_key = {request_srq, queue_number, fetch_address_reg, rwqe_index, cache_index};

  // receive WQE address, ring index masked to the ring size
  wire [`DN_HADDR_W-1:6] queue_base = request_srq ? srq_base : rq_base_reg;
  wire [3:0] queue_log = request_srq ? srq_log : rq_log_reg;
  wire [`DN_IDX_W-1:0] index_mask = ~({`DN_IDX_W{1'b1}} << queue_log);
  wire [`DN_IDX_W-1:0] ring_index = rwqe_index & index_mask;
  wire [`DN_HADDR_W-1:6] rwqe_address = queue_base +
                                        {{(`DN_HADDR_W - `DN_IDX_W - 6) {1'b0}}, ring_index};

  // ==========================================================================
  // Receive WQE location of the packet's first byte
  // ==========================================================================
  reg [`DN_LEN_W-1:0] sge_offset_reg;
  wire [`DN_HADDR_W-1:0] sge_address;
  wire [`DN_LEN_W-1:0] sge_length;
  wire [`DN_KEY_W-1:0] sge_key;
  wire [1:0] locate_sge;
  wire [`DN_LEN_W-1:0] locate_offset;
  wire too_long;
  wire [`DN_RWQE_W-1:0] fetch_rwqe;

  dn_resp_locate u_locate (
      .clk(clk),
      .load         ((step_reg == STEP_FETCH_WAIT && s_read_valid) ||
                     (step_reg == STEP_LOOKUP_WAIT && s_cache_valid)),
      .load_rwqe((step_reg == STEP_FETCH_WAIT) ? fetch_rwqe : s_cache_rwqe),
      .sums(step_reg == STEP_SUMS),
      .total(step_reg == STEP_TOTAL),
      .offset(message_offset),
      .payload(payload),
      .select(sge_reg),
      .sge_address(sge_address),
      .sge_length(sge_length),
      .sge_key(sge_key),
      .locate_sge(locate_sge),
      .locate_offset(locate_offset),
      .too_long(too_long)
  );

  // ==========================================================================
  // Piece state
  // ==========================================================================
  reg [`DN_HADDR_W-1:0] va_reg;
  reg [12:0] left_reg;
  reg [`DN_LEN_W-1:0] span_reg;
  reg [12:0] source_reg;
  reg [`DN_KEY_W-1:0] key_reg;
  reg local_reg;
  reg [`DN_HADDR_W-1:0] key_pa_reg;
  reg [21:0] page_left_reg;
  reg piece_busy_reg;
  reg [BACKOFF_W-1:0] backoff_reg;

  // bytes of this packet that fall into the current SGE
  wire [`DN_LEN_W-1:0] sge_room = sge_length - sge_offset_reg;
  wire [`DN_LEN_W-1:0] left_wide = {{(`DN_LEN_W - 13) {1'b0}}, left_reg};
  wire [`DN_LEN_W-1:0] sge_span = (sge_room < left_wide) ? sge_room : left_wide;

  wire [`DN_LEN_W-1:0] page_wide = {{(`DN_LEN_W - 22) {1'b0}}, page_left_reg};
  wire [12:0] piece_length = (page_wide < span_reg) ? page_left_reg[12:0] : span_reg[12:0];
  wire [KS_W-1:0] key_status = s_key_data[`DN_KRSP_STATUS];

  // A READ is checked one page at a time over its whole length, so the
  // translation entry of every page it reads is checked before its ring
  // entry is written.
  wire [21:0] key_page_left = s_key_data[`DN_KRSP_PAGE_LEFT];
  wire read_more = op_read & ({{(`DN_LEN_W - 22) {1'b0}}, key_page_left} < span_reg);

  wire piece_fire = m_piece_valid & m_piece_ready;
  wire [12:0] left_after = left_reg - piece_length;
  wire [`DN_LEN_W-1:0] span_after = span_reg - {{(`DN_LEN_W - 13) {1'b0}}, piece_length};

  // ==========================================================================
  // Atomic state
  // ==========================================================================
  reg [63:0] original_reg;
  reg [63:0] result_reg;
  reg [SEQ_W-1:0] settle_mark_reg;
  reg atomic_held_reg;

  wire [63:0] compare = packet_reg[`DN_RXPKT_ATOMIC_CMP];
  wire [63:0] swap_add = packet_reg[`DN_RXPKT_ATOMIC_SWAP];
  wire [63:0] read_word = s_read_data[{1'b0, key_pa_reg[6:3], 6'd0}+:64];
  wire [SEQ_W-1:0] head_lag = wr_done - head_mark_reg;
  wire [SEQ_W-1:0] settle_lag = wr_done - settle_mark_reg;
  wire head_settled = ~head_lag[SEQ_W-1];
  wire settled = ~settle_lag[SEQ_W-1];
  wire atomic_misaligned = (packet_reg[`DN_RXPKT_RADDR] & 64'd7) != 64'd0;

  // The fetch-and-add sum picks its high half by the carry of the low half,
  // because synthesis had built the whole sum as one ripple chain.
  wire [32:0] sum_low = {1'b0, original_reg[31:0]} + {1'b0, swap_add[31:0]};
  wire [31:0] sum_high = original_reg[63:32] + swap_add[63:32];
  wire [31:0] sum_high_carry = original_reg[63:32] + swap_add[63:32] + 32'd1;
  wire [63:0] atomic_sum = {sum_low[32] ? sum_high_carry : sum_high, sum_low[31:0]};

  // ==========================================================================
  // Ring scan of a duplicate READ or atomic
  // ==========================================================================
  reg [1:0] scan_issue_reg;
  wire scan_done;
  wire scan_found;

  // The ring start is registered, which takes the configuration's base off
  // the write and read paths. It is first read in the ring or scan steps,
  // two cycles or more after the take that sets the QP.
  reg  [`DN_HADDR_W-1:0] ring_start_reg;
  wire [`DN_HADDR_W-1:0] ring_start = ring_start_reg;

  always @(posedge clk) begin
    ring_start_reg <= ring_base + {{(`DN_HADDR_W - `DN_QPN_W - 9) {1'b0}}, qpn, 9'd0};
  end

  dn_resp_scan u_scan (
      .clk       (clk),
      .rst       (rst),
      .start     (take | (step_reg == STEP_ORDER)),
      // a line may come back before the last one is issued
      .beat_valid(((step_reg == STEP_SCAN_READ) | (step_reg == STEP_SCAN_WAIT)) & s_read_valid),
      .beat_tag  (s_read_tag),
      .beat_data (s_read_data),
      .op_read   (op_read),
      .psn       (psn),
      .pmtu      (pmtu_reg),
      .qpn       (qpn),
      .cslot     (packet_reg[`DN_RXPKT_CSLOT]),
      .build     (step_reg == STEP_JOB),
      .done      (scan_done),
      .found     (scan_found),
      .job       (m_release_job)
  );

  // ==========================================================================
  // Ring entry and one-beat writes
  // ==========================================================================
  wire [   `DN_RRE_W-1:0] ring_entry;
  wire [`DN_WRBEAT_W-1:0] write_beat;
  wire                    writing_ring = (step_reg == STEP_RING);

  dn_resp_entry u_entry (
      .packet    (packet_reg),
      .qpn       (qpn),
      .event_msn (event_msn),
      .ring_start(ring_start),
      .original  (original_reg),
      .result    (result_reg),
      .target    (key_pa_reg),
      .ring      (writing_ring),
      .entry     (ring_entry),
      .beat      (write_beat)
  );

  // ==========================================================================
  // Requests to the shared ports
  // ==========================================================================
  reg [`DN_KREQ_W-1:0] key_request;
  wire atomic_key = op_atomic & ~local_reg;

  always @* begin
    key_request = {`DN_KREQ_W{1'b0}};
    key_request[`DN_KREQ_KEY] = key_reg;
    key_request[`DN_KREQ_VA] = va_reg;
    key_request[`DN_KREQ_LEN] = span_reg;
    key_request[`DN_KREQ_ACCESS] = local_reg ? (4'd1 << `DN_ACC_LOCAL_WRITE) :
                                   atomic_key ? (4'd1 << `DN_ACC_REM_ATOMIC) :
                                   op_read ? (4'd1 << `DN_ACC_REM_READ) :
                                   (4'd1 << `DN_ACC_REM_WRITE);
    key_request[`DN_KREQ_PD] = pd_reg;
    key_request[`DN_KREQ_TAG] = LANE;
    key_request[`DN_KREQ_REMOTE] = ~local_reg;
  end

  assign m_conn_valid = (step_reg == STEP_CONN);
  assign m_conn_data = packet_reg[`DN_RXPKT_CSLOT];

  assign srq_read = (step_reg == STEP_CONN_WAIT) & s_conn_valid;
  assign srq_number = s_conn_data[`DN_QPC_SRQN];

  assign fetch_rwqe = fetch_address_reg[6] ? s_read_data[`DN_DATA_W-1:`DN_RWQE_W] :
                                             s_read_data[`DN_RWQE_W-1:0];

  assign cache_fill_high = fetch_address_reg[6];

  assign m_cache_valid = (step_reg == STEP_LOOKUP);
  assign cache_fill = (step_reg == STEP_FETCH_WAIT) & s_read_valid & ~s_read_data[`DN_RDDAT_ERR];

  assign m_key_valid = (step_reg == STEP_KEY);
  assign m_key_data = key_request;

  assign m_read_valid = (step_reg == STEP_FETCH) | (step_reg == STEP_ATOMIC_READ) |
                        (step_reg == STEP_SCAN_READ);
  assign m_read_line = (step_reg == STEP_FETCH) ? fetch_address_reg[`DN_HADDR_W-1:7] :
                       (step_reg == STEP_ATOMIC_READ) ? key_pa_reg[`DN_HADDR_W-1:7] :
                       (ring_start[`DN_HADDR_W-1:7] +
                        {{(`DN_HADDR_W - 9) {1'b0}}, scan_issue_reg});
  assign m_read_tag = scan_issue_reg;

  assign m_write_valid = (writing_ring & open_reg) | (step_reg == STEP_ATOMIC_WRITE);
  assign m_write_data = write_beat;
  assign m_write_ring = writing_ring;
  assign m_write_index = rre_index;
  assign m_write_entry = ring_entry;

  // A new atomic is pending from its take until its claim has taken effect,
  // or until it is given up.
  assign atomic_pending = (ATOMIC_EN != 0) & op_atomic & is_new & ~event_only_reg &
                          ~atomic_held_reg & (step_reg != STEP_IDLE) &
                          (step_reg != STEP_RELEASE);
  assign atomic_seq = commit_seq_reg;
  assign atomic_claim = (step_reg == STEP_CLAIM);
  assign atomic_address = key_pa_reg[`DN_HADDR_W-1:3];
  assign atomic_free = atomic_held_reg & (step_reg == STEP_RELEASE);

  assign m_piece_valid = (step_reg == STEP_WRITE) & open_reg & ~piece_busy_reg;
  assign m_piece_pid = packet_reg[`DN_RXPKT_PID];
  assign m_piece_source = source_reg;
  assign m_piece_address = key_pa_reg;
  assign m_piece_length = piece_length;
  assign m_piece_qpn = qpn;

  assign m_release_valid = (step_reg == STEP_RELEASE) & open_reg & ~piece_busy_reg;
  assign m_release_packet = packet_reg;
  assign m_release_event_only = event_only_reg;
  assign m_release_event_valid = event_valid_reg;
  assign m_release_event = event_reg;
  assign m_release_dropped = dropped_reg;
  assign m_release_error = error_reg;
  assign m_release_cqn = cqn_reg;
  assign m_release_srqn = srqn_reg;
  assign m_release_pmtu = pmtu_reg;
  assign m_release_job_valid = scan_found;

  wire release_fire = m_release_valid & m_release_ready;

  assign cache_drop = release_fire & op_send & packet_reg[`DN_RXPKT_MSG_LAST];

  // ==========================================================================
  // Step control
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      step_reg        <= STEP_IDLE;
      error_reg       <= ERROR_NONE;
      dropped_reg     <= 1'b0;
      piece_busy_reg  <= 1'b0;
      atomic_held_reg <= 1'b0;
      open_reg        <= 1'b0;
      clear_reg       <= 1'b0;
    end else begin
      if (piece_fire) begin
        piece_busy_reg <= 1'b1;
      end else if (piece_done) begin
        piece_busy_reg <= 1'b0;
      end

      case (step_reg)
        STEP_IDLE: begin
          if (take) begin
            error_reg   <= ERROR_NONE;
            dropped_reg <= 1'b0;
            open_reg    <= ~behind;
            clear_reg   <= 1'b0;
            step_reg    <= s_packet_event_only ? STEP_RELEASE : STEP_CONN;
          end
        end
        // A dropped packet still reads its connection, because the flush
        // CQE of an SRQ WQE that its release may queue takes the receive CQ,
        // SRQN and PMTU from it.
        STEP_CONN: begin
          if (m_conn_ready) begin
            step_reg <= STEP_CONN_WAIT;
          end
        end
        STEP_CONN_WAIT: begin
          if (s_conn_valid) begin
            if (qp_dropped) begin
              dropped_reg <= 1'b1;
              step_reg    <= STEP_RELEASE;
            end else if (is_duplicate & (op_read | op_atomic)) begin
              step_reg <= STEP_ORDER;
            end else if (~is_new) begin
              step_reg <= STEP_RELEASE;
            end else if ((op_write & ~conn_flags[`DN_QPCF_REM_WRITE]) |
                         (op_read & ~conn_flags[`DN_QPCF_REM_READ])) begin
              error_reg <= ERROR_ACCESS;
              step_reg  <= STEP_RELEASE;
            end else if (op_write & (payload != 13'd0)) begin
              step_reg <= STEP_KEY;
            end else if (op_send) begin
              step_reg <= STEP_ADDRESS;
            end else if (op_read) begin
              step_reg <= (read_length != {`DN_LEN_W{1'b0}}) ? STEP_KEY : STEP_RING;
            end else if (op_atomic) begin
              if ((ATOMIC_EN == 0) || atomic_misaligned) begin
                error_reg <= ERROR_INVALID;
                step_reg  <= STEP_RELEASE;
              end else if (!conn_flags[`DN_QPCF_REM_ATOMIC]) begin
                error_reg <= ERROR_ACCESS;
                step_reg  <= STEP_RELEASE;
              end else begin
                step_reg <= STEP_KEY;
              end
            end else begin
              step_reg <= STEP_RELEASE;
            end
          end
        end
        STEP_ADDRESS: begin
          step_reg <= STEP_LOOKUP;
        end
        STEP_LOOKUP: begin
          if (m_cache_ready) begin
            step_reg <= STEP_LOOKUP_WAIT;
          end
        end
        STEP_LOOKUP_WAIT: begin
          if (s_cache_valid) begin
            step_reg <= s_cache_hit ? STEP_SUMS : STEP_FETCH;
          end
        end
        STEP_FETCH: begin
          if (m_read_ready) begin
            step_reg <= STEP_FETCH_WAIT;
          end
        end
        STEP_FETCH_WAIT: begin
          if (s_read_valid) begin
            if (s_read_data[`DN_RDDAT_ERR]) begin
              error_reg <= ERROR_HOST;
              step_reg  <= STEP_RELEASE;
            end else begin
              step_reg <= STEP_SUMS;
            end
          end
        end
        STEP_SUMS: begin
          step_reg <= STEP_TOTAL;
        end
        STEP_TOTAL: begin
          step_reg <= STEP_LOCATE;
        end
        STEP_LOCATE: begin
          if (too_long) begin
            error_reg <= ERROR_LENGTH;
            step_reg  <= STEP_RELEASE;
          end else if (payload == 13'd0) begin
            step_reg <= STEP_RELEASE;
          end else begin
            step_reg <= STEP_SPAN;
          end
        end
        STEP_SPAN: begin
          step_reg <= STEP_KEY;
        end
        STEP_KEY: begin
          if (m_key_ready) begin
            step_reg <= STEP_KEY_WAIT;
          end
        end
        STEP_KEY_WAIT: begin
          if (s_key_valid) begin
            if (key_status == `DN_KS_RETRY) begin
              step_reg <= STEP_BACKOFF;
            end else if (key_status == `DN_KS_HOST_ERR) begin
              error_reg <= ERROR_HOST;
              step_reg  <= STEP_RELEASE;
            end else if (key_status != `DN_KS_OK) begin
              error_reg <= ERROR_ACCESS;
              step_reg  <= STEP_RELEASE;
            end else if (atomic_key) begin
              step_reg <= STEP_ORDER;
            end else if (read_more) begin
              step_reg <= STEP_KEY;
            end else if (op_read) begin
              step_reg <= STEP_RING;
            end else begin
              step_reg <= STEP_WRITE;
            end
          end
        end
        STEP_BACKOFF: begin
          if (qp_dropped) begin
            dropped_reg <= 1'b1;
            step_reg    <= STEP_RELEASE;
          end else if (backoff_reg == {BACKOFF_W{1'b0}}) begin
            step_reg <= STEP_KEY;
          end
        end
        STEP_WRITE: begin
          if (piece_fire) begin
            if (left_after == 13'd0) begin
              step_reg <= STEP_RELEASE;
            end else if (span_after == {`DN_LEN_W{1'b0}}) begin
              step_reg <= STEP_SPAN;
            end else begin
              step_reg <= STEP_KEY;
            end
          end
        end
        STEP_RING: begin
          if (m_write_valid && m_write_ready) begin
            step_reg <= op_atomic ? STEP_MARK : STEP_RELEASE;
          end
        end

        // atomics and duplicates first wait for the QP's earlier writes
        STEP_ORDER: begin
          if (open_reg && head_settled) begin
            step_reg <= is_duplicate ? STEP_SCAN_READ : STEP_CLAIM;
          end
        end
        STEP_CLAIM: begin
          atomic_held_reg <= 1'b1;
          step_reg        <= STEP_TURN;
        end
        STEP_TURN: begin
          if (atomic_turn) begin
            step_reg <= STEP_ATOMIC_READ;
          end
        end
        STEP_ATOMIC_READ: begin
          if (m_read_ready) begin
            step_reg <= STEP_ATOMIC_WAIT;
          end
        end
        STEP_ATOMIC_WAIT: begin
          if (s_read_valid) begin
            if (s_read_data[`DN_RDDAT_ERR]) begin
              error_reg <= ERROR_HOST;
              step_reg  <= STEP_RELEASE;
            end else begin
              step_reg <= STEP_ATOMIC_SUM;
            end
          end
        end
        STEP_ATOMIC_SUM: begin
          step_reg <= STEP_ATOMIC_WRITE;
        end
        STEP_ATOMIC_WRITE: begin
          if (m_write_ready) begin
            step_reg <= STEP_RING;
          end
        end
        STEP_MARK: begin
          step_reg <= STEP_SETTLE;
        end
        STEP_SETTLE: begin
          if (settled) begin
            step_reg <= STEP_RELEASE;
          end
        end

        // duplicate: four ring lines, then the job from the matching entry
        STEP_SCAN_READ: begin
          if (m_read_ready && scan_issue_reg == 2'd3) begin
            step_reg <= STEP_SCAN_WAIT;
          end
        end
        STEP_SCAN_WAIT: begin
          if (scan_done) begin
            step_reg <= STEP_JOB;
          end
        end
        STEP_JOB: begin
          step_reg <= STEP_RELEASE;
        end

        STEP_RELEASE: begin
          if (release_fire) begin
            atomic_held_reg <= 1'b0;
            step_reg        <= STEP_IDLE;
          end
        end
        default: begin
          step_reg <= STEP_IDLE;
        end
      endcase

      // the lane ahead has released, and a cycle later its outcome is in
      // the drop set
      if (step_reg != STEP_IDLE) begin
        clear_reg <= ~behind;
      end
      if (opening) begin
        open_reg <= 1'b1;
        if (qp_dropped && step_reg != STEP_RELEASE) begin
          dropped_reg <= 1'b1;
          error_reg   <= ERROR_NONE;
          step_reg    <= STEP_RELEASE;
        end
      end
    end
  end

  // ==========================================================================
  // Datapath
  // ==========================================================================
  always @(posedge clk) begin
    if (step_reg == STEP_CONN_WAIT && s_conn_valid) begin
      va_reg      <= packet_reg[`DN_RXPKT_RADDR] + (op_atomic ? 64'd0 : {32'd0, message_offset});
      left_reg    <= op_atomic ? 13'd8 : payload;
      span_reg    <= op_atomic ? 32'd8 : op_read ? read_length :
                                             {{(`DN_LEN_W - 13) {1'b0}}, payload};
      source_reg  <= {1'b0, packet_reg[`DN_RXPKT_PAYLOAD_OFF]};
      key_reg     <= packet_reg[`DN_RXPKT_RKEY];
      local_reg   <= op_send;
      pd_reg      <= s_conn_data[`DN_QPC_PD];
      cqn_reg     <= s_conn_data[`DN_QPC_RCQN];
      srqn_reg    <= s_conn_data[`DN_QPC_SRQN];
      rq_base_reg <= s_conn_data[RQ_ADDR_HIGH:RQ_ADDR_LOW];
      rq_log_reg  <= s_conn_data[`DN_QPC_RQ_LOG];
      pmtu_reg    <= s_conn_data[`DN_QPC_PMTU];
      sge_reg     <= 2'd0;
    end

    if (step_reg == STEP_ADDRESS) begin
      fetch_address_reg <= rwqe_address;
    end

    if (step_reg == STEP_LOCATE) begin
      sge_reg        <= locate_sge;
      sge_offset_reg <= locate_offset;
    end

    // next SGE, or the first one after the locate step
    if (step_reg == STEP_SPAN) begin
      va_reg   <= sge_address + {32'd0, sge_offset_reg};
      span_reg <= sge_span;
      key_reg  <= sge_key;
    end

    if (step_reg == STEP_KEY_WAIT && s_key_valid) begin
      key_pa_reg    <= s_key_data[`DN_KRSP_PA];
      page_left_reg <= s_key_data[`DN_KRSP_PAGE_LEFT];
      backoff_reg   <= {BACKOFF_W{1'b1}};
      if (key_status == `DN_KS_OK && read_more) begin
        va_reg   <= va_reg + {42'd0, key_page_left};
        span_reg <= span_reg - {10'd0, key_page_left};
      end
    end else if (backoff_reg != {BACKOFF_W{1'b0}}) begin
      backoff_reg <= backoff_reg - 1'b1;
    end

    if (piece_fire) begin
      va_reg     <= va_reg + {51'd0, piece_length};
      left_reg   <= left_after;
      span_reg   <= span_after;
      source_reg <= source_reg + piece_length;
      if (span_after == {`DN_LEN_W{1'b0}}) begin
        sge_reg        <= sge_reg + 2'd1;
        sge_offset_reg <= {`DN_LEN_W{1'b0}};
      end
    end

    // atomic operation on the original value
    if (step_reg == STEP_ATOMIC_WAIT && s_read_valid) begin
      original_reg <= read_word;
    end
    if (step_reg == STEP_ATOMIC_SUM) begin
      result_reg <= op_cmp_swap ? ((original_reg == compare) ? swap_add : original_reg) :
                                  atomic_sum;
    end
    if (step_reg == STEP_MARK) begin
      settle_mark_reg <= wr_issued;
    end

    // ring lines of a duplicate
    if (step_reg == STEP_ORDER) begin
      scan_issue_reg <= 2'd0;
    end else if (step_reg == STEP_SCAN_READ && m_read_ready) begin
      scan_issue_reg <= scan_issue_reg + 2'd1;
    end
  end

endmodule
