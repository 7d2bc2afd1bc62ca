// ----------------------------------------------------------------------------
// dn_resp_intake.v
// Per-QP park list of committed work and lane binding
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_intake #(
    parameter LANES  = 4,
    parameter LANE_W = 2,
    parameter DROPS  = 8
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,
    input  wire run,

    // committed requests and response events
    input  wire                   s_rxreq_valid,
    output wire                   s_rxreq_ready,
    input  wire [`DN_RXPKT_W-1:0] s_rxreq_data,
    input  wire                   s_rspev_valid,
    output wire                   s_rspev_ready,
    // bits above the ring index are spare
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_RSPEV_W-1:0] s_rspev_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // head packets to idle lanes; the data is shared, the valid is per lane
    output wire [      LANES-1:0] m_packet_valid,
    output wire [`DN_RXPKT_W-1:0] m_packet_data,
    output wire                   m_packet_event_only,
    output wire                   m_packet_event_valid,
    output wire [`DN_RSPEV_W-1:0] m_packet_event,
    output wire [ `DN_RSEQ_W-1:0] m_packet_seq,

    // duplicate READ or atomic parked, and room to record one more
    output wire                 dup_valid,
    output wire [`DN_QPN_W-1:0] dup_qpn,
    input  wire                 dup_room,

    // packet released by a lane, and lanes whose packet follows one of
    // their QP still held by another lane
    input  wire              release_valid,
    input  wire [LANE_W-1:0] release_lane,
    output wire [ LANES-1:0] behind,

    // commit number of the oldest atomic still parked
    input wire                  oldest_valid,
    input wire [`DN_RSEQ_W-1:0] oldest_seq,

    // whether a slot still has parked work or a lane
    input  wire [DROPS*`DN_CSLOT_W-1:0] query_cslot,
    output wire [            DROPS-1:0] query_active,

    // QPs whose work is dropped
    input  wire [            DROPS-1:0] drop_valid,
    input  wire [  DROPS*`DN_QPN_W-1:0] drop_qpn
);

  // ==========================================================================
  // Sizes and record layout
  // ==========================================================================
  // A parked record is the packet's used fields, its commit number and the
  // event merged with it. An event with no packet of its own parks alone,
  // with its QP, slot and ring index in the packet fields.
  localparam PACKET_USED = 469;
  localparam EVENT_USED = 59;
  localparam RECORD_W = 2 + EVENT_USED + `DN_RSEQ_W + PACKET_USED;
  localparam ENTRIES = `DN_RX_CELLS;
  localparam KEYS = `DN_CSLOTS;

  localparam LANE_FREE = 3'd0;
  localparam LANE_WANT = 3'd1;
  localparam LANE_WAIT = 3'd2;
  localparam LANE_BUSY = 3'd3;

  // ==========================================================================
  // Request held for its event
  // ==========================================================================
  // The commit stage sends a request and then its event from one queue, so
  // an event of the held request's QP that arrives before anything else
  // belongs with it. Anything else arriving means no event is coming.
  reg hold_valid_reg;
  reg hold_aged_reg;
  reg [`DN_RXPKT_W-1:0] hold_packet_reg;
  reg hold_event_valid_reg;
  reg [EVENT_USED-1:0] hold_event_reg;

  wire [EVENT_USED-1:0] event_fields = {
    s_rspev_data[`DN_RSPEV_KIND],
    s_rspev_data[`DN_RSPEV_PSN],
    s_rspev_data[`DN_RSPEV_MSN],
    s_rspev_data[`DN_RSPEV_SYNDROME]
  };
  wire [2:0] event_kind = s_rspev_data[`DN_RSPEV_KIND];
  wire event_job = (event_kind == `DN_RSPK_READ) | (event_kind == `DN_RSPK_ATOMIC);

  wire park_ready;
  wire park_init;
  wire merge = run & hold_valid_reg & ~hold_event_valid_reg & s_rspev_valid &
               (s_rspev_data[`DN_RSPEV_QPN] == hold_packet_reg[`DN_RXPKT_QPN]);
  wire [7:0] hold_op = hold_packet_reg[`DN_RXPKT_OPCODE];
  wire hold_dup = (hold_packet_reg[`DN_RXPKT_CLASS] == `DN_RXC_DUP) &
                  ((hold_op == `DN_OP_READ_REQ) | (hold_op == `DN_OP_CMP_SWAP) |
                   (hold_op == `DN_OP_FETCH_ADD));
  wire hold_push = hold_valid_reg & park_ready & (~hold_dup | dup_room) &
                   (hold_event_valid_reg | merge | hold_aged_reg | s_rxreq_valid |
                    s_rspev_valid);

  assign dup_valid = hold_push & hold_dup;
  assign dup_qpn   = hold_packet_reg[`DN_RXPKT_QPN];

  // an unmerged READ or atomic event adds nothing its request does not carry
  wire alone = s_rspev_valid & ~merge & ~hold_valid_reg;
  wire alone_push = run & alone & ~event_job & park_ready;

  // a waiting event is older than any request behind it
  assign s_rxreq_ready = run & (~hold_valid_reg | hold_push) & ~(s_rspev_valid & ~merge);
  assign s_rspev_ready = run & (merge | (alone & (event_job | park_ready)));

  wire request_take = s_rxreq_valid & s_rxreq_ready;

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg       <= 1'b0;
      hold_aged_reg        <= 1'b0;
      hold_event_valid_reg <= 1'b0;
    end else begin
      if (request_take) begin
        hold_valid_reg       <= 1'b1;
        hold_aged_reg        <= 1'b0;
        hold_event_valid_reg <= 1'b0;
      end else if (hold_push) begin
        hold_valid_reg <= 1'b0;
      end else begin
        hold_aged_reg <= hold_valid_reg;
        if (merge) begin
          hold_event_valid_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (request_take) begin
      hold_packet_reg <= s_rxreq_data;
    end
    if (merge) begin
      hold_event_reg <= event_fields;
    end
  end

  // ==========================================================================
  // Park list keyed by cache slot
  // ==========================================================================
  reg [`DN_RXPKT_W-1:0] alone_packet;

  always @* begin
    alone_packet                      = {`DN_RXPKT_W{1'b0}};
    alone_packet[`DN_RXPKT_QPN]       = s_rspev_data[`DN_RSPEV_QPN];
    alone_packet[`DN_RXPKT_CSLOT]     = s_rspev_data[`DN_RSPEV_CSLOT];
    alone_packet[`DN_RXPKT_RRE_INDEX] = s_rspev_data[`DN_RSPEV_RRE_INDEX];
  end

  wire push = hold_push | alone_push;
  // bits above the message offset are spare and are not parked
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_RXPKT_W-1:0] push_packet = hold_push ? hold_packet_reg : alone_packet;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`DN_CSLOT_W-1:0] push_key = push_packet[`DN_RXPKT_CSLOT];
  wire push_event_valid = hold_push ? (hold_event_valid_reg | merge) : 1'b1;
  wire [ EVENT_USED-1:0] push_event = (hold_push & hold_event_valid_reg) ? hold_event_reg
                                                                         : event_fields;
  // requests are numbered in commit order
  reg [`DN_RSEQ_W-1:0] commit_seq_reg;

  always @(posedge clk) begin
    if (rst) begin
      commit_seq_reg <= {`DN_RSEQ_W{1'b0}};
    end else if (hold_push) begin
      commit_seq_reg <= commit_seq_reg + 1'b1;
    end
  end

  wire [RECORD_W-1:0] push_record = {
    ~hold_push, push_event_valid, push_event, commit_seq_reg, push_packet[PACKET_USED-1:0]
  };

  wire head_valid;
  wire [`DN_CSLOT_W-1:0] head_key;
  wire head_pop;
  wire [`DN_CSLOT_W-1:0] head_pop_key;
  wire head_rsp_valid;
  wire head_rsp_empty;
  wire [RECORD_W-1:0] head_rsp_data;

  dn_park #(
      .KEYS   (KEYS),
      .ENTRIES(ENTRIES),
      .WIDTH  (RECORD_W)
  ) u_park (
      .clk           (clk),
      .rst           (rst),
      .init_done     (park_init),
      .s_valid       (push),
      .s_ready       (park_ready),
      .s_key         (push_key),
      .s_data        (push_record),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_entry       (),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .head_valid    (head_valid),
      .head_key      (head_key),
      .head_rsp_valid(head_rsp_valid),
      .head_rsp_empty(head_rsp_empty),
      .head_rsp_data (head_rsp_data),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .head_rsp_entry(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .pop_valid     (head_pop),
      .pop_key       (head_pop_key),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .free_count    (),
      .head_flags    ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  assign init_done = park_init;

  // ==========================================================================
  // Slots with work, and slots waiting for a lane
  // ==========================================================================
  // A slot is active from the push that finds it idle until a lane finds its
  // list empty with no other lane holding its packets. An active slot has
  // one turn to look up its head, held by the wake queue, by a lane that
  // wants or waits for a lookup, or by a lane that has just taken a packet
  // and passes the turn on. Two lanes may hold packets of one QP, the later
  // one following the earlier.
  reg  [       KEYS-1:0] active_reg;
  wire                   unbind;
  wire [`DN_CSLOT_W-1:0] unbind_key;

  // Slot numbers past the last overflow entry never occur, and reads of them
  // see zero padding so synthesis and simulation agree.
  localparam KEY_SLOTS = 1 << `DN_CSLOT_W;
  localparam WAKE_W = 1 + LANE_W + `DN_CSLOT_W;
  wire [KEY_SLOTS-1:0] active_padded = {{(KEY_SLOTS - KEYS) {1'b0}}, active_reg};

  wire wake = push & ~active_padded[push_key];
  wire rewake_any;
  wire [LANE_W-1:0] rewake_lane;
  wire [`DN_CSLOT_W-1:0] rewake_key;
  wire rewake_push = rewake_any & ~wake;
  wire [     WAKE_W-1:0] wake_in = wake ? {1'b0, {LANE_W{1'b0}}, push_key} :
                                          {1'b1, rewake_lane, rewake_key};
  wire wake_valid;
  wire [WAKE_W-1:0] wake_out;
  wire wake_take;
  wire wake_follow = wake_out[WAKE_W-1];
  wire [LANE_W-1:0] wake_ahead = wake_out[`DN_CSLOT_W+:LANE_W];
  wire [`DN_CSLOT_W-1:0] wake_key = wake_out[`DN_CSLOT_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      active_reg <= {KEYS{1'b0}};
    end else begin
      if (unbind) begin
        active_reg[unbind_key] <= 1'b0;
      end
      if (wake) begin
        active_reg[push_key] <= 1'b1;
      end
    end
  end

  // Every active slot has at most one turn queued, so the queue holds every
  // slot with parked work and every slot held by a lane.
  dn_fifo #(
      .WIDTH(WAKE_W),
      .DEPTH(ENTRIES + LANES)
  ) u_wake_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(wake | rewake_push),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (wake_in),
      .m_valid(wake_valid),
      .m_ready(wake_take),
      .m_data (wake_out),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  genvar query;
  generate
    for (query = 0; query < DROPS; query = query + 1) begin : g_query
      assign query_active[query] = active_padded[query_cslot[query*`DN_CSLOT_W+:`DN_CSLOT_W]];
    end
  endgenerate

  // ==========================================================================
  // Lanes: binding, head lookups and answers
  // ==========================================================================
  reg     [    3*LANES-1:0] lane_state_reg;
  reg     [`DN_CSLOT_W-1:0] lane_key_reg    [0:LANES-1];
  reg     [      LANES-1:0] ahead_valid_reg;
  reg     [     LANE_W-1:0] ahead_lane_reg  [0:LANES-1];
  reg     [      LANES-1:0] pend_reg;
  reg     [      LANES-1:0] keep_reg;
  reg     [      LANES-1:0] rewake_reg;
  reg     [`DN_CSLOT_W-1:0] rewake_key_reg  [0:LANES-1];
  reg     [ `DN_RSEQ_W-1:0] lane_seq_reg    [0:LANES-1];
  reg     [      LANES-1:0] later_reg;
  reg     [      LANES-1:0] pushed_reg;
  reg     [      LANES-1:0] lane_free;
  reg     [      LANES-1:0] lane_want;
  reg     [      LANES-1:0] lane_busy;
  reg     [      LANES-1:0] push_hit;
  reg     [      LANES-1:0] ahead_now;
  reg     [      LANES-1:0] bind_first;
  reg                       bind_found;
  reg     [      LANES-1:0] rewake_first;
  reg                       rewake_found;
  reg     [     LANE_W-1:0] rewake_index;
  integer                   lane;

  always @* begin
    bind_first   = {LANES{1'b0}};
    bind_found   = 1'b0;
    rewake_first = {LANES{1'b0}};
    rewake_found = 1'b0;
    rewake_index = {LANE_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_free[lane] = (lane_state_reg[3*lane+:3] == LANE_FREE);
      lane_want[lane] = (lane_state_reg[3*lane+:3] == LANE_WANT);
      lane_busy[lane] = (lane_state_reg[3*lane+:3] == LANE_BUSY) &
                        ~(release_valid & (release_lane == lane[LANE_W-1:0]));
      push_hit[lane] = push & (lane_key_reg[lane] == push_key);
      ahead_now[lane] = ahead_valid_reg[lane] &
                        ~(release_valid & (release_lane == ahead_lane_reg[lane]));
      // a lane whose turn is still to be queued keeps that slot's number
      if (lane_free[lane] && !rewake_reg[lane] && !bind_found) begin
        bind_first[lane] = 1'b1;
        bind_found       = 1'b1;
      end
      if (rewake_reg[lane] && !rewake_found) begin
        rewake_first[lane] = 1'b1;
        rewake_found       = 1'b1;
        rewake_index       = lane[LANE_W-1:0];
      end
    end
  end

  assign rewake_any  = rewake_found;
  assign rewake_lane = rewake_index;
  assign rewake_key  = rewake_key_reg[rewake_index];
  assign wake_take   = wake_valid & bind_found;

  // the lane named by a queued turn still holds the packet ahead
  wire wake_ahead_held = wake_follow & lane_busy[wake_ahead] &
                         (lane_key_reg[wake_ahead] == wake_key);

  // one head lookup a cycle, answered two cycles later
  wire [LANES-1:0] lookup_grant;
  wire [LANE_W-1:0] lookup_lane;
  wire lookup_any;

  dn_rr_arb #(
      .N(LANES)
  ) u_lookup_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (lane_want),
      .advance    (1'b1),
      .grant      (lookup_grant),
      .grant_index(lookup_lane),
      .grant_valid(lookup_any)
  );

  assign head_valid = lookup_any & park_init;
  assign head_key   = lane_key_reg[lookup_lane];

  reg              lookup_1_reg;
  reg              lookup_2_reg;
  reg [LANE_W-1:0] lookup_lane_1_reg;
  reg [LANE_W-1:0] lookup_lane_2_reg;

  always @(posedge clk) begin
    if (rst) begin
      lookup_1_reg <= 1'b0;
      lookup_2_reg <= 1'b0;
    end else begin
      lookup_1_reg <= head_valid;
      lookup_2_reg <= lookup_1_reg;
    end
    lookup_lane_1_reg <= lookup_lane;
    lookup_lane_2_reg <= lookup_lane_1_reg;
  end

  wire                  answer = lookup_2_reg & head_rsp_valid;
  wire [    LANE_W-1:0] answer_lane = lookup_lane_2_reg;
  wire                  answer_pushed = pushed_reg[answer_lane] | push_hit[answer_lane];
  wire                  answer_ahead = ahead_now[answer_lane];

  // ==========================================================================
  // Lane kept for the oldest parked atomic
  // ==========================================================================
  // A parked atomic waits behind older requests of its QP, and every later
  // atomic waits for it. A head committed after the oldest parked atomic is
  // therefore refused when every other lane holds such a request, and its
  // turn goes back to the queue. The last lane then only takes requests no
  // later than that atomic, and the oldest of those always runs. The
  // threshold is a cycle old and only moves forward, so the refusal errs
  // towards keeping the lane.
  reg                   oldest_valid_reg;
  reg  [`DN_RSEQ_W-1:0] oldest_seq_reg;

  always @(posedge clk) begin
    if (rst) begin
      oldest_valid_reg <= 1'b0;
    end else begin
      oldest_valid_reg <= oldest_valid;
    end
    oldest_seq_reg <= oldest_seq;
  end

  wire [`DN_RSEQ_W-1:0] head_seq = head_rsp_data[PACKET_USED+:`DN_RSEQ_W];
  // only the sign of the commit number difference is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_RSEQ_W-1:0] head_age = head_seq - oldest_seq_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_later = oldest_valid_reg & (head_age != {`DN_RSEQ_W{1'b0}}) & ~head_age[`DN_RSEQ_W-1];
  wire [LANES-1:0] answer_onehot = {{(LANES - 1) {1'b0}}, 1'b1} << answer_lane;

  // ==========================================================================
  // Lane kept for QPs in the drop set
  // ==========================================================================
  // A drop entry is freed only once its QP's parked work has passed a lane,
  // while the other lanes may all hold errors that wait for free entries. A
  // head outside the drop set is therefore refused when every other lane
  // holds such a head, and the last lane drains the dropped QPs. A lane
  // drops their requests without waiting for an atomic, so the atomic rule
  // above leaves them alone.
  reg [DROPS-1:0] head_drop_hit;
  reg [LANES-1:0] outside_reg;
  integer         drop;

  always @* begin
    for (drop = 0; drop < DROPS; drop = drop + 1) begin
      head_drop_hit[drop] = drop_valid[drop] &
                            (drop_qpn[drop*`DN_QPN_W+:`DN_QPN_W] == head_rsp_data[`DN_RXPKT_QPN]);
    end
  end

  wire head_outside = ~(|head_drop_hit);
  wire drop_refuse = (|drop_valid) & head_outside & (&(outside_reg | answer_onehot));
  wire atomic_refuse = head_later & head_outside & (&(later_reg | answer_onehot));
  wire answer_refuse = atomic_refuse | drop_refuse;
  wire answer_deliver = answer & ~head_rsp_empty & ~answer_refuse;
  wire answer_refused = answer & ~head_rsp_empty & answer_refuse;
  wire [LANES-1:0] still_later;

  genvar held;
  generate
    for (held = 0; held < LANES; held = held + 1) begin : g_later
      // only the sign of the commit number difference is used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`DN_RSEQ_W-1:0] age = lane_seq_reg[held] - oldest_seq_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      assign still_later[held] = oldest_valid_reg & (age != {`DN_RSEQ_W{1'b0}}) &
                                 ~age[`DN_RSEQ_W-1];
    end
  endgenerate

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (rst) begin
        later_reg[lane] <= 1'b0;
      end else if (answer_deliver && answer_lane == lane[LANE_W-1:0]) begin
        later_reg[lane] <= head_later;
      end else if (release_valid && release_lane == lane[LANE_W-1:0]) begin
        later_reg[lane] <= 1'b0;
      end else begin
        later_reg[lane] <= later_reg[lane] & still_later[lane];
      end
      if (answer_deliver && answer_lane == lane[LANE_W-1:0]) begin
        lane_seq_reg[lane] <= head_seq;
      end
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (rst) begin
        outside_reg[lane] <= 1'b0;
      end else if (answer_deliver && answer_lane == lane[LANE_W-1:0]) begin
        outside_reg[lane] <= head_outside;
      end else if (release_valid && release_lane == lane[LANE_W-1:0]) begin
        outside_reg[lane] <= 1'b0;
      end
    end
  end


  // The delivered head leaves the list at once, so the next lookup of the
  // slot, which comes at least three cycles later, finds the packet behind.
  assign head_pop     = answer_deliver;
  assign head_pop_key = lane_key_reg[answer_lane];

  // an empty answer releases the slot unless a push reached it meanwhile or
  // a lane still holds one of its packets
  assign unbind       = answer & head_rsp_empty & ~answer_pushed & ~answer_ahead;
  assign unbind_key   = lane_key_reg[answer_lane];

  always @(posedge clk) begin
    if (rst) begin
      lane_state_reg  <= {(3 * LANES) {1'b0}};
      pushed_reg      <= {LANES{1'b0}};
      ahead_valid_reg <= {LANES{1'b0}};
      pend_reg        <= {LANES{1'b0}};
      keep_reg        <= {LANES{1'b0}};
      rewake_reg      <= {LANES{1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (head_valid && lookup_grant[lane]) begin
          lane_state_reg[3*lane+:3] <= LANE_WAIT;
          pushed_reg[lane]          <= push_hit[lane];
        end else begin
          pushed_reg[lane] <= pushed_reg[lane] | push_hit[lane];
        end

        if (wake_take && bind_first[lane]) begin
          lane_state_reg[3*lane+:3] <= LANE_WANT;
          ahead_valid_reg[lane]     <= wake_ahead_held;
        end else if (!ahead_now[lane]) begin
          ahead_valid_reg[lane] <= 1'b0;
        end

        // the turn passes on once the lane ahead has released
        if (pend_reg[lane] && !ahead_now[lane]) begin
          pend_reg[lane]   <= 1'b0;
          rewake_reg[lane] <= 1'b1;
        end
        if (rewake_push && rewake_first[lane]) begin
          rewake_reg[lane] <= 1'b0;
        end

        if (answer && answer_lane == lane[LANE_W-1:0]) begin
          if (answer_deliver) begin
            lane_state_reg[3*lane+:3] <= LANE_BUSY;
            pend_reg[lane]            <= answer_ahead;
            rewake_reg[lane]          <= ~answer_ahead;
          end else if (answer_refused) begin
            lane_state_reg[3*lane+:3] <= LANE_FREE;
            rewake_reg[lane]          <= ~answer_ahead;
          end else if (answer_pushed) begin
            lane_state_reg[3*lane+:3] <= LANE_WANT;
          end else begin
            lane_state_reg[3*lane+:3] <= LANE_FREE;
          end
        end
        // An empty or refused answer behind a held packet gives the turn to
        // the lane that holds it, which looks again after its release. A
        // lane kept waiting for packets that have not arrived would hold a
        // lane that other QPs need.
        if (((answer && head_rsp_empty && !answer_pushed) || answer_refused) && answer_ahead &&
            ahead_lane_reg[answer_lane] == lane[LANE_W-1:0]) begin
          keep_reg[lane] <= 1'b1;
        end
        if (release_valid && release_lane == lane[LANE_W-1:0]) begin
          lane_state_reg[3*lane+:3] <= keep_reg[lane] ? LANE_WANT : LANE_FREE;
          keep_reg[lane]            <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (wake_take && bind_first[lane]) begin
        lane_key_reg[lane]   <= wake_key;
        ahead_lane_reg[lane] <= wake_ahead;
      end
      if ((answer && !head_rsp_empty && answer_lane == lane[LANE_W-1:0]) ||
          (pend_reg[lane] && !ahead_now[lane])) begin
        rewake_key_reg[lane] <= lane_key_reg[lane];
      end
    end
  end

  genvar follow;
  generate
    for (follow = 0; follow < LANES; follow = follow + 1) begin : g_follow
      assign behind[follow] = ahead_valid_reg[follow];
    end
  endgenerate

  // ==========================================================================
  // Head packet to its lane
  // ==========================================================================
  wire [`DN_RXPKT_W-1:0] head_packet = {
    {(`DN_RXPKT_W - PACKET_USED) {1'b0}}, head_rsp_data[PACKET_USED-1:0]
  };
  wire [EVENT_USED-1:0] head_event = head_rsp_data[PACKET_USED+`DN_RSEQ_W+:EVENT_USED];
  reg [`DN_RSPEV_W-1:0] head_event_full;

  always @* begin
    head_event_full = {`DN_RSPEV_W{1'b0}};
    head_event_full[`DN_RSPEV_QPN] = head_packet[`DN_RXPKT_QPN];
    head_event_full[`DN_RSPEV_CSLOT] = head_packet[`DN_RXPKT_CSLOT];
    head_event_full[`DN_RSPEV_RRE_INDEX] = head_packet[`DN_RXPKT_RRE_INDEX];
    {head_event_full[`DN_RSPEV_KIND], head_event_full[`DN_RSPEV_PSN],
     head_event_full[`DN_RSPEV_MSN], head_event_full[`DN_RSPEV_SYNDROME]} = head_event;
  end

  genvar deliver;
  generate
    for (deliver = 0; deliver < LANES; deliver = deliver + 1) begin : g_deliver
      assign m_packet_valid[deliver] = answer_deliver && (answer_lane == deliver);
    end
  endgenerate

  assign m_packet_data        = head_packet;
  assign m_packet_seq         = head_seq;
  assign m_packet_event_only  = head_rsp_data[RECORD_W-1];
  assign m_packet_event_valid = head_rsp_data[RECORD_W-2];
  assign m_packet_event       = head_event_full;

endmodule
