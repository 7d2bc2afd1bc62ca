// ----------------------------------------------------------------------------
// dn_rel_event.v
// Requester event stage: acknowledgements, rewinds, timers
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_event (
    input  wire                   clk,
    input  wire                   rst,
    output reg  [`DN_NUM_CNT-1:0] cnt_event,

    // timers
    input  wire [`DN_REL_TICK_W-1:0] now,
    input  wire                      retx_fire_valid,
    output wire                      retx_fire_ready,
    input  wire [   `DN_CSLOT_W-1:0] retx_fire_slot,
    output reg                       retx_insert,
    output wire [`DN_REL_TICK_W-1:0] retx_delay,
    input  wire                      wake_fire_valid,
    output wire                      wake_fire_ready,
    input  wire [   `DN_CSLOT_W-1:0] wake_fire_slot,
    output reg                       wake_insert,
    output wire [`DN_REL_TICK_W-1:0] wake_delay,
    output wire [   `DN_CSLOT_W-1:0] insert_slot,
    input  wire                      slots_short,
    input  wire [    `DN_CSLOTS-1:0] sched_sending,

    // QP error notices, WQE errors found by retirement
    input  wire                   qperr_valid,
    output wire                   qperr_take,
    input  wire [`DN_CSLOT_W-1:0] qperr_cslot,
    input  wire                   stop_valid,
    output wire                   stop_take,
    input  wire [`DN_CSLOT_W-1:0] stop_cslot,

    // WQE ranges and response packets
    input  wire                   s_wpsn_valid,
    output wire                   s_wpsn_ready,
    input  wire [ `DN_WPSN_W-1:0] s_wpsn_data,
    input  wire [   `DN_PD_W-1:0] wpsn_pd,

    // request frames sent
    input  wire                   sent_valid,
    input  wire [ `DN_SENT_W-1:0] sent_cslot,
    input  wire                   s_rxrsp_valid,
    output wire                   s_rxrsp_ready,
    input  wire [`DN_RXPKT_W-1:0] s_rxrsp_data,

    // packets that need no placement
    output reg                     rxdone_valid,
    input  wire                    rxdone_room,
    output wire [`DN_RXDONE_W-1:0] rxdone_data,

    // retire requests
    output reg                     req_valid,
    input  wire                    req_room,
    output wire [`DN_RELREQ_W-1:0] req_data,

    // placement jobs
    output reg                     job_valid,
    input  wire                    job_room,
    output wire                    job_atomic,
    output wire                    job_last,
    output wire [`DN_RX_PID_W-1:0] job_pid,
    output wire [ `DN_CSLOT_W-1:0] job_cslot,
    output wire [ `DN_WSLOT_W-1:0] job_wslot,
    output wire [            31:0] job_offset,
    output wire [            11:0] job_source,
    output wire [            12:0] job_length,
    output wire [    `DN_PD_W-1:0] job_pd,
    output wire [            63:0] job_value,

    // QP of the event, asked about its placement pool share
    output wire [ `DN_CSLOT_W-1:0] crowd_cslot,

    // dynamic context fields
    input  wire                     s_dynfill_valid,
    input  wire [`DN_DYNFILL_W-1:0] s_dynfill_data,
    input  wire                     s_dyngather_valid,
    input  wire [`DN_SLOTREQ_W-1:0] s_dyngather_data,
    output reg  [`DN_QPC_DYN_W-1:0] gather_part
);

  localparam CW = `DN_CSLOT_W;
  localparam WW = `DN_WSLOT_W;
  localparam TICK_W = `DN_REL_TICK_W;

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================
  localparam CSLOTS = `DN_CSLOTS;
  localparam WSLOTS = `DN_WSLOTS;
  localparam PW = `DN_PSN_W;
  localparam PD_W = `DN_PD_W;

  localparam [2:0] EV_WPSN = `DN_RELEV_WPSN;
  localparam [2:0] EV_RSP = `DN_RELEV_RSP;
  localparam [2:0] EV_TIMER = `DN_RELEV_TIMER;
  localparam [2:0] EV_WAKE = `DN_RELEV_WAKE;
  localparam [2:0] EV_QPERR = `DN_RELEV_QPERR;
  localparam [2:0] EV_STOP = `DN_RELEV_STOP;

  localparam F_PAUSED = `DN_RELF_PAUSED;
  localparam F_ERROR = `DN_RELF_ERROR;
  localparam F_FLUSH = `DN_RELF_FLUSH;
  localparam F_ARMED = `DN_RELF_ARMED;
  localparam F_RELEASED = `DN_RELF_RELEASED;
  localparam F_REFETCH = `DN_RELF_REFETCH;

  localparam Q_UNA = `DN_RELQ_UNA;
  localparam Q_NEXT = `DN_RELQ_NEXT;
  localparam Q_RECOVER = `DN_RELQ_RECOVER;
  localparam Q_RDPSN = `DN_RELQ_RDPSN;
  localparam Q_RETRY_LEFT = `DN_RELQ_RETRY_LEFT;
  localparam Q_RNR_LEFT = `DN_RELQ_RNR_LEFT;
  localparam Q_FLAGS = `DN_RELQ_FLAGS;
  localparam Q_C = `DN_RELQ_C;
  localparam Q_W = `DN_RELQ_W;

  localparam R_W = `DN_RELR_W;


  // ==========================================================================
  // Event selection
  // ==========================================================================
  // An event taken from the ports waits one cycle in the read stage, whose
  // registered slot addresses the QP RAM, and then decides in P1.
  reg                    r_valid_reg;
  reg                    p1_valid_reg;
  reg                    p1_first_reg;
  reg                    wb_valid_reg;
  reg  [         CW-1:0] wb_cslot_reg;
  reg  [        Q_W-1:0] wb_word_reg;
  reg                    wb_patch_reg;
  reg                    gather_read_reg;
  wire                   p1_fire;

  wire [         CW-1:0] fill_cslot = s_dynfill_data[`DN_DYNFILL_CSLOT];
  wire [         CW-1:0] gather_cslot = s_dyngather_data[CW-1:0];

  wire                   select_open = ~r_valid_reg & ~rst;
  wire                   first_two = qperr_valid | stop_valid;

  assign qperr_take      = select_open & qperr_valid;
  assign stop_take       = select_open & ~qperr_valid & stop_valid;
  assign s_wpsn_ready    = select_open & ~first_two & s_wpsn_valid;
  assign s_rxrsp_ready   = select_open & ~first_two & ~s_wpsn_valid & s_rxrsp_valid;
  assign wake_fire_ready = select_open & ~first_two & ~s_wpsn_valid & ~s_rxrsp_valid;
  assign retx_fire_ready = select_open & ~first_two & ~s_wpsn_valid & ~s_rxrsp_valid &
                           ~wake_fire_valid;

  wire start = select_open & (first_two | s_wpsn_valid | s_rxrsp_valid | wake_fire_valid |
                              retx_fire_valid);

  reg [2:0] select_kind;
  reg [CW-1:0] select_cslot;

  always @* begin
    if (qperr_valid) begin
      select_kind  = EV_QPERR;
      select_cslot = qperr_cslot;
    end else if (stop_valid) begin
      select_kind  = EV_STOP;
      select_cslot = stop_cslot;
    end else if (s_wpsn_valid) begin
      select_kind  = EV_WPSN;
      select_cslot = s_wpsn_data[`DN_WPSN_CSLOT];
    end else if (s_rxrsp_valid) begin
      select_kind  = EV_RSP;
      select_cslot = s_rxrsp_data[`DN_RXPKT_CSLOT];
    end else if (wake_fire_valid) begin
      select_kind  = EV_WAKE;
      select_cslot = wake_fire_slot;
    end else begin
      select_kind  = EV_TIMER;
      select_cslot = retx_fire_slot;
    end
  end

  // ==========================================================================
  // Read stage
  // ==========================================================================
  // The read waits while P1 holds an event, while a gather has the read
  // port, and while a write-back is kept off the write port by a fill, so
  // it never misses the word of the event ahead.
  reg  [           2:0] r_kind_reg;
  reg  [        CW-1:0] r_cslot_reg;
  reg  [`DN_WPSN_W-1:0] r_wpsn_reg;
  reg  [`DN_RXPKT_W-1:0] r_pkt_reg;
  reg  [      PD_W-1:0] r_pd_reg;
  reg  [        CW-1:0] q_read_cslot_reg;

  wire read_try = r_valid_reg & ~p1_valid_reg & ~gather_read_reg;
  wire read_ok  = read_try & (~wb_valid_reg | ~s_dynfill_valid);

  always @(posedge clk) begin
    if (start) begin
      r_kind_reg  <= select_kind;
      r_cslot_reg <= select_cslot;
      r_wpsn_reg  <= s_wpsn_data;
      r_pd_reg    <= wpsn_pd;
      r_pkt_reg   <= s_rxrsp_data;
    end
    q_read_cslot_reg <= s_dyngather_valid ? gather_cslot : start ? select_cslot : r_cslot_reg;
  end

  reg [2:0] ev_kind_reg;
  reg [CW-1:0] ev_cslot_reg;
  // payload fields that the stage does not read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_WPSN_W-1:0] ev_wpsn_reg;
  reg [`DN_RXPKT_W-1:0] ev_pkt_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PD_W-1:0] ev_pd_reg;

  // The pool answers for the QP of the event being read, so the answer is
  // ready in the deciding cycle, and again in each cycle the event waits.
  assign crowd_cslot = p1_valid_reg ? ev_cslot_reg : r_cslot_reg;

  // An empty P1 takes the read stage's event whether or not it reads, so
  // the payload enable comes from a register.
  always @(posedge clk) begin
    if (!p1_valid_reg) begin
      ev_kind_reg  <= r_kind_reg;
      ev_cslot_reg <= r_cslot_reg;
      ev_wpsn_reg  <= r_wpsn_reg;
      ev_pd_reg    <= r_pd_reg;
      ev_pkt_reg   <= r_pkt_reg;
    end
  end

  // ==========================================================================
  // State RAM with bypass
  // ==========================================================================
  // other units own the rest of the dynamic half
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_QPC_DYN_W-1:0] fill_dyn = s_dynfill_data[`DN_DYNFILL_DATA];
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [          Q_W-1:0] fill_word;

  always @* begin
    fill_word                  = {Q_W{1'b0}};
    fill_word[Q_UNA+:PW]       = fill_dyn[`DN_DYN_UNA_PSN];
    fill_word[Q_NEXT+:PW]      = fill_dyn[`DN_DYN_SQ_PSN];
    fill_word[Q_RECOVER+:PW]   = fill_dyn[`DN_DYN_UNA_PSN];
    fill_word[Q_RDPSN+:PW]     = fill_dyn[`DN_DYN_RD_RESP_PSN];
    fill_word[Q_RETRY_LEFT+:3] = fill_dyn[`DN_DYN_RETRY_LEFT];
    fill_word[Q_RNR_LEFT+:3]   = fill_dyn[`DN_DYN_RNR_LEFT];
    fill_word[Q_FLAGS+F_ERROR] = fill_dyn[`DN_DYN_STATE] == `DN_QPS_ERROR;
    fill_word[Q_FLAGS+F_FLUSH] = fill_dyn[`DN_DYN_STATE] == `DN_QPS_ERROR;
  end

  // A fill takes the write port first, so a waiting write-back holds the
  // next read back.
  wire           wb_write = wb_valid_reg & ~s_dynfill_valid;
  wire [R_W-1:0] link_rdata;
  wire [Q_W-1:0] wb_final = wb_patch_reg ? {link_rdata, wb_word_reg[Q_C-1:0]} : wb_word_reg;

  wire           q_wr_en = s_dynfill_valid | wb_write;
  wire [ CW-1:0] q_wr_addr = s_dynfill_valid ? fill_cslot : wb_cslot_reg;
  wire [Q_W-1:0] q_wr_data = s_dynfill_valid ? fill_word : wb_final;
  wire           q_rd_en = gather_read_reg | read_try;
  wire [Q_W-1:0] q_view;

  dn_rel_ram #(
      .DEPTH      (CSLOTS),
      .WIDTH      (Q_W),
      .WRITE_STAGE(1)
  ) u_qp_ram (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (q_wr_en),
      .wr_addr(q_wr_addr),
      .wr_data(q_wr_data),
      .rd_en  (q_rd_en),
      .rd_addr(q_read_cslot_reg),
      .rd_data(q_view)
  );

  // the word is kept, because a gather may reuse the read port while the
  // event waits for room
  reg  [Q_W-1:0] q_hold_reg;

  always @(posedge clk) begin
    if (p1_first_reg) begin
      q_hold_reg <= q_view;
    end
  end

  wire [Q_W-1:0] q = p1_first_reg ? q_view : q_hold_reg;

  // ==========================================================================
  // Time of each QP's last request frame sent
  // ==========================================================================
  // Every request frame writes the time here as it leaves, and only a timer
  // event reads it, so sending costs no event. An old time of a slot's
  // earlier QP is at worst read as recent once the tick count wraps, which
  // holds one expiry back by one timeout.
  wire [TICK_W-1:0] sent_view;
  reg  [TICK_W-1:0] sent_hold_reg;

  dn_rel_ram #(
      .DEPTH(CSLOTS),
      .WIDTH(TICK_W)
  ) u_sent_ram (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (sent_valid),
      .wr_addr(sent_cslot),
      .wr_data(now),
      .rd_en  (read_try),
      .rd_addr(r_cslot_reg),
      .rd_data(sent_view)
  );

  always @(posedge clk) begin
    if (p1_first_reg) begin
      sent_hold_reg <= sent_view;
    end
  end

  wire [TICK_W-1:0] sent_time = p1_first_reg ? sent_view : sent_hold_reg;

  // ==========================================================================
  // Gather, fixed latency
  // ==========================================================================
  // The slot is read in the cycle after the request, and the fields leave
  // unregistered in the cycle after that, for the top to register.
  always @(posedge clk) begin
    if (rst) begin
      gather_read_reg <= 1'b0;
    end else begin
      gather_read_reg <= s_dyngather_valid;
    end
  end

  always @* begin
    gather_part                      = {`DN_QPC_DYN_W{1'b0}};
    gather_part[`DN_DYN_UNA_PSN]     = q_view[Q_UNA+:PW];
    gather_part[`DN_DYN_RETRY_LEFT]  = q_view[Q_RETRY_LEFT+:3];
    gather_part[`DN_DYN_RNR_LEFT]    = q_view[Q_RNR_LEFT+:3];
    gather_part[`DN_DYN_RD_RESP_PSN] = q_view[Q_RDPSN+:PW];
    gather_part[`DN_DYN_REQ_FLAGS]   = q_view[Q_FLAGS+:8];
  end

  // ==========================================================================
  // Rulings
  // ==========================================================================
  wire [   Q_W-1:0] q_new;
  wire [       7:0] new_flags;
  wire [TICK_W-1:0] new_deadline;
  wire [TICK_W-1:0] new_wake;
  wire              do_rewind;
  wire              count_timeout;
  wire              watch;
  wire              released_next;
  wire              refetch_next;
  wire              link_write;
  wire              shift_fetch;
  wire [   R_W-1:0] append_range;
  wire [    WW-1:0] read_tail;
  wire [    WW-1:0] c_slot;
  wire              ev_rsp;
  wire              need_req;
  wire              read_in_sequence;

  dn_rel_rule u_rule (
      .ev_kind_reg     (ev_kind_reg),
      .ev_cslot_reg    (ev_cslot_reg),
      .ev_wpsn_reg     (ev_wpsn_reg),
      .ev_pd_reg       (ev_pd_reg),
      .ev_pkt_reg      (ev_pkt_reg),
      .q               (q),
      .now             (now),
      .sent_time       (sent_time),
      .slots_short     (slots_short),
      .sending         ((ev_cslot_reg < `DN_CSLOTS) && sched_sending[ev_cslot_reg]),
      .q_new           (q_new),
      .new_flags       (new_flags),
      .new_deadline    (new_deadline),
      .new_wake        (new_wake),
      .do_rewind       (do_rewind),
      .count_timeout   (count_timeout),
      .watch           (watch),
      .released_next   (released_next),
      .refetch_next    (refetch_next),
      .link_write      (link_write),
      .shift_fetch     (shift_fetch),
      .append_range    (append_range),
      .read_tail       (read_tail),
      .c_slot          (c_slot),
      .ev_rsp          (ev_rsp),
      .need_req        (need_req),
      .req_data        (req_data),
      .read_in_sequence(read_in_sequence),
      .job_atomic      (job_atomic),
      .job_last        (job_last),
      .job_pid         (job_pid),
      .job_cslot       (job_cslot),
      .job_wslot       (job_wslot),
      .job_offset      (job_offset),
      .job_source      (job_source),
      .job_length      (job_length),
      .job_pd          (job_pd),
      .job_value       (job_value),
      .rxdone_data     (rxdone_data)
  );

  // The event leaves when every queue it writes has room.
  wire stale_now;
  wire room = (~need_req | req_room) & (~read_in_sequence | job_room) &
              (~ev_rsp | read_in_sequence | rxdone_room);

  assign p1_fire = p1_valid_reg & room;

  always @* begin
    req_valid    = p1_fire & need_req;
    job_valid    = p1_fire & read_in_sequence;
    rxdone_valid = p1_fire & ev_rsp & ~read_in_sequence;
    retx_insert  = p1_fire & ~stale_now & new_flags[F_ARMED];
    wake_insert  = p1_fire & ~stale_now & new_flags[F_PAUSED];
  end

  // A QP that may release its slots is looked at again after the release
  // wait, and filed again for the rest of its timeout if it stays.
  localparam [TICK_W-1:0] RELEASE_TICKS = 16;
  wire [TICK_W-1:0] deadline_delay = new_deadline - now;

  assign retx_delay = (watch && (deadline_delay > RELEASE_TICKS)) ? RELEASE_TICKS :
                                                                   deadline_delay;
  assign wake_delay = new_wake - now;
  assign insert_slot = ev_cslot_reg;

  // ==========================================================================
  // READ list links
  // ==========================================================================
  // The range after C is read in the deciding cycle and lands in time for
  // the write-back of the next cycle.
  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(R_W)
  ) u_link_ram (
      .clk    (clk),
      .wr_en  (p1_fire & link_write & ~rst),
      .wr_addr(read_tail),
      .wr_data(append_range),
      .rd_en  (p1_fire & shift_fetch & ~rst),
      .rd_addr(c_slot),
      .rd_data(link_rdata)
  );

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================
  reg stale_reg;

  assign stale_now = stale_reg | (s_dynfill_valid & (fill_cslot == ev_cslot_reg));

  always @(posedge clk) begin
    if (rst) begin
      r_valid_reg  <= 1'b0;
      p1_valid_reg <= 1'b0;
      p1_first_reg <= 1'b0;
      wb_valid_reg <= 1'b0;
      wb_patch_reg <= 1'b0;
      stale_reg    <= 1'b0;
      cnt_event    <= {`DN_NUM_CNT{1'b0}};
    end else begin
      cnt_event    <= {`DN_NUM_CNT{1'b0}};
      p1_first_reg <= read_ok;
      if (start) begin
        r_valid_reg <= 1'b1;
      end else if (read_ok) begin
        r_valid_reg <= 1'b0;
      end

      if (read_ok) begin
        p1_valid_reg <= 1'b1;
        stale_reg    <= 1'b0;
      end else if (p1_fire) begin
        p1_valid_reg <= 1'b0;
      end else if (p1_valid_reg && stale_now) begin
        stale_reg <= 1'b1;
      end

      if (p1_fire) begin
        wb_valid_reg                  <= ~stale_now;
        wb_patch_reg                  <= shift_fetch;
        cnt_event[`DN_CNT_RETRANSMIT] <= do_rewind;
        cnt_event[`DN_CNT_TIMEOUT]    <= count_timeout;
      end else if (wb_write || (wb_valid_reg && s_dynfill_valid && fill_cslot == wb_cslot_reg)) begin
        wb_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (p1_fire) begin
      wb_cslot_reg <= ev_cslot_reg;
      wb_word_reg                     <= q_new;
      wb_word_reg[Q_FLAGS+F_RELEASED] <= released_next;
      wb_word_reg[Q_FLAGS+F_REFETCH]  <= refetch_next;
    end
  end

endmodule
