// ----------------------------------------------------------------------------
// dn_resp_state.v
// Per-QP response state, pending bitmap and job issue
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_state (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // updates from released packets
    input  wire                     s_update_valid,
    output wire                     s_update_ready,
    input  wire [    `DN_QPN_W-1:0] s_update_qpn,
    input  wire [  `DN_CSLOT_W-1:0] s_update_cslot,
    input  wire                     s_update_ack_valid,
    input  wire [              7:0] s_update_ack_syndrome,
    input  wire [    `DN_PSN_W-1:0] s_update_ack_psn,
    input  wire [    `DN_MSN_W-1:0] s_update_ack_msn,
    input  wire                     s_update_ack_msn_valid,
    input  wire                     s_update_ring_valid,
    input  wire [`DN_RRE_IDX_W-1:0] s_update_ring_index,
    input  wire                     s_update_job_valid,
    input  wire [   `DN_RJOB_W-1:0] s_update_job,
    input  wire                     s_update_dup,
    input  wire [  `DN_WRNUM_W-1:0] s_update_mark,
    input  wire                     s_update_receive,

    // duplicate READ or atomic parked, and room for one more
    input  wire                 s_dup_valid,
    input  wire [`DN_QPN_W-1:0] s_dup_qpn,
    output wire                 flight_room,

    // duplicate job dropped for want of a slot
    output reg m_dupdrop_valid,

    // job handed to the builder
    input wire                    s_rjdone_valid,
    // the ring index is known from the state
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_RJDONE_W-1:0] s_rjdone_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // QP error drop, with the oldest receive completion of the QP still queued
    input  wire                 s_drop_valid,
    input  wire [`DN_QPN_W-1:0] s_drop_qpn,
    input  wire                 s_drop_queued_valid,
    input  wire [`DN_PSN_W-1:0] s_drop_queued_psn,

    // receive completions that the drop leaves without an acknowledgement
    output reg                  m_unacked_valid,
    output reg  [`DN_QPN_W-1:0] m_unacked_qpn,
    output reg                  m_unacked_flush,
    output reg  [`DN_PSN_W-1:0] m_unacked_psn,

    // ring entries to answer
    output wire                     m_ring_valid,
    input  wire                     m_ring_ready,
    output wire [    `DN_QPN_W-1:0] m_ring_qpn,
    output wire [  `DN_CSLOT_W-1:0] m_ring_cslot,
    output wire [`DN_RRE_IDX_W-1:0] m_ring_index,
    output wire [  `DN_WRNUM_W-1:0] m_ring_mark,

    // ACK, NAK, RNR and duplicate jobs
    output wire                  m_job_valid,
    input  wire                  m_job_ready,
    output wire [`DN_RJOB_W-1:0] m_job_data
);

  // ==========================================================================
  // Sizes and operations
  // ==========================================================================
  localparam BANKS = 16;
  localparam BANK_W = 4;
  localparam ROWS = `DN_NUM_QP / BANKS;
  localparam ROW_W = `DN_QPN_W - BANK_W;
  localparam [31:0] LAST_ROW_WIDE = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_WIDE[ROW_W-1:0];
  localparam DUPS = 4;
  localparam DUP_W = 2;
  localparam SEQ_W = `DN_WRNUM_W;
  localparam COUNT_W = `DN_RRE_IDX_W + 1;
  localparam STATE_W = 1 + 8 + `DN_PSN_W + `DN_MSN_W + `DN_RRE_IDX_W + COUNT_W + 1 + SEQ_W + 1 +
                       DUP_W + `DN_CSLOT_W + 2 + `DN_PSN_W;
  localparam JOB_DEPTH = 4;
  localparam [2:0] JOB_FULL = JOB_DEPTH;
  localparam FLIGHTS = 8;
  localparam DONE_DEPTH = 4;

  localparam OP_DROP = 2'd0;
  localparam OP_DONE = 2'd1;
  localparam OP_UPDATE = 2'd2;
  localparam OP_ISSUE = 2'd3;

  // ==========================================================================
  // Clear of the state banks after reset
  // ==========================================================================
  // Sixteen banks are cleared side by side, so the walk takes 1,024 cycles.
  reg              clear_done_reg;
  reg  [ROW_W-1:0] clear_row_reg;
  wire             find_init;

  always @(posedge clk) begin
    if (rst) begin
      clear_done_reg <= 1'b0;
      clear_row_reg  <= {ROW_W{1'b0}};
    end else if (!clear_done_reg) begin
      clear_row_reg <= clear_row_reg + 1'b1;
      if (clear_row_reg == LAST_ROW) begin
        clear_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = clear_done_reg & find_init;

  // ==========================================================================
  // Operation select
  // ==========================================================================
  // Drops and done notices have no ready, so they go first; a done notice
  // that meets a drop waits in a short queue.
  wire                 done_valid;
  wire [`DN_QPN_W-1:0] done_qpn;
  wire                 done_take;
  wire                 find_valid;
  wire [`DN_QPN_W-1:0] find_index;
  wire                 job_room;
  wire [          2:0] job_count;
  wire [          2:0] ring_count;
  wire                 ring_space;

  dn_fifo #(
      .WIDTH(`DN_QPN_W),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rjdone_valid & s_rjdone_data[`DN_RJDONE_LAST]),
      // a done waits only in a cycle with a drop, so the queue never fills
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (s_rjdone_data[`DN_RJDONE_QPN]),
      .m_valid(done_valid),
      .m_ready(done_take),
      .m_data (done_qpn),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  wire run = init_done;
  wire drop_take = run & s_drop_valid;
  assign done_take = run & ~s_drop_valid & done_valid;
  // Updates never wait. Slots are freed only by issues, which wait for
  // response staging, and staging may wait for a context pin held by a
  // packet behind the commit stage. A duplicate job that finds the four
  // slots full is therefore dropped unanswered, and the requester's timer
  // sends the duplicate again.
  wire update_take = run & ~s_drop_valid & ~done_valid & s_update_valid;
  wire issue_take = run & ~s_drop_valid & ~done_valid & ~s_update_valid & find_valid & job_room;
  wire op_valid = drop_take | done_take | update_take | issue_take;
  wire [1:0] op = drop_take ? OP_DROP : done_take ? OP_DONE : update_take ? OP_UPDATE : OP_ISSUE;
  wire [`DN_QPN_W-1:0] op_qpn = drop_take ? s_drop_qpn :
                                done_take ? done_qpn :
                                update_take ? s_update_qpn : find_index;

  assign s_update_ready = update_take;

  // ==========================================================================
  // Duplicate jobs, waiting for their QP's turn
  // ==========================================================================
  reg     [      DUPS-1:0] dup_valid_reg;
  reg     [`DN_RJOB_W-1:0] dup_job_reg      [0:DUPS-1];
  reg     [     DUP_W-1:0] dup_free_slot;
  reg                      dup_free_found;
  reg     [      DUPS-1:0] dup_next_valid_reg;
  reg     [     DUP_W-1:0] dup_next_reg     [0:DUPS-1];
  wire    [      DUPS-1:0] dup_release;
  wire                     dup_link;
  wire    [     DUP_W-1:0] dup_link_tail;
  wire    [     DUP_W-1:0] dup_link_slot;
  integer                  dup;

  always @* begin
    dup_free_slot  = {DUP_W{1'b0}};
    dup_free_found = 1'b0;
    for (dup = DUPS - 1; dup >= 0; dup = dup - 1) begin
      if (!dup_valid_reg[dup]) begin
        dup_free_slot  = dup[DUP_W-1:0];
        dup_free_found = 1'b1;
      end
    end
  end

  // a job is parked when its update is taken; stage 1 keeps or frees it
  wire dup_park = update_take & s_update_job_valid & dup_free_found;
  wire dup_drop = update_take & s_update_job_valid & ~dup_free_found;

  always @(posedge clk) begin
    if (rst) begin
      m_dupdrop_valid <= 1'b0;
    end else begin
      m_dupdrop_valid <= dup_drop;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      dup_valid_reg <= {DUPS{1'b0}};
    end else begin
      for (dup = 0; dup < DUPS; dup = dup + 1) begin
        if (dup_release[dup]) begin
          dup_valid_reg[dup] <= 1'b0;
        end
        if (dup_park && dup_free_slot == dup[DUP_W-1:0]) begin
          dup_valid_reg[dup] <= 1'b1;
        end
      end
    end
  end

  // A QP's duplicate jobs form a chain, oldest first, so a duplicate that
  // arrives while another of its QP is still pending is answered after it
  // instead of being dropped.
  always @(posedge clk) begin
    if (rst) begin
      dup_next_valid_reg <= {DUPS{1'b0}};
    end else begin
      for (dup = 0; dup < DUPS; dup = dup + 1) begin
        if (dup_link && dup_link_tail == dup[DUP_W-1:0]) begin
          dup_next_valid_reg[dup] <= 1'b1;
        end
        if (dup_park && dup_free_slot == dup[DUP_W-1:0]) begin
          dup_next_valid_reg[dup] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (dup_park) begin
      dup_job_reg[dup_free_slot] <= s_update_job;
    end
    if (dup_link) begin
      dup_next_reg[dup_link_tail] <= dup_link_slot;
    end
  end

  // ==========================================================================
  // State banks: read in stage 0, written in stage 1
  // ==========================================================================
  wire [   BANK_W-1:0] op_bank = op_qpn[BANK_W-1:0];
  wire [    ROW_W-1:0] op_row = op_qpn[`DN_QPN_W-1:BANK_W];
  reg                  s1_valid_reg;
  reg  [          1:0] s1_op_reg;
  reg  [`DN_QPN_W-1:0] s1_qpn_reg;
  reg  [  STATE_W-1:0] write_data;
  wire                 write_en;
  wire [  STATE_W-1:0] bank_rdata                          [0:BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      dn_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(STATE_W)
      ) u_bank (
          .clk    (clk),
          .wr_en  (~clear_done_reg | (write_en & (s1_qpn_reg[BANK_W-1:0] == bank))),
          .wr_addr(clear_done_reg ? s1_qpn_reg[`DN_QPN_W-1:BANK_W] : clear_row_reg),
          .wr_data(clear_done_reg ? write_data : {STATE_W{1'b0}}),
          .rd_en  (op_valid & (op_bank == bank)),
          .rd_addr(op_row),
          .rd_data(bank_rdata[bank])
      );
    end
  endgenerate

  // stage 1 fields of the taken operation
  reg                     s1_ack_valid_reg;
  reg [              7:0] s1_ack_syndrome_reg;
  reg [    `DN_PSN_W-1:0] s1_ack_psn_reg;
  reg [    `DN_MSN_W-1:0] s1_ack_msn_reg;
  reg                     s1_ack_msn_valid_reg;
  reg                     s1_ring_valid_reg;
  reg [`DN_RRE_IDX_W-1:0] s1_ring_index_reg;
  reg                     s1_dup_valid_reg;
  reg [        DUP_W-1:0] s1_dup_slot_reg;
  reg                     s1_dup_done_reg;
  reg [        SEQ_W-1:0] s1_mark_reg;
  reg [  `DN_CSLOT_W-1:0] s1_cslot_reg;
  reg                     s1_receive_reg;
  reg                     s1_queued_valid_reg;
  reg [    `DN_PSN_W-1:0] s1_queued_psn_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= op_valid;
    end
  end

  always @(posedge clk) begin
    s1_op_reg            <= op;
    s1_qpn_reg           <= op_qpn;
    s1_ack_valid_reg     <= s_update_ack_valid;
    s1_ack_syndrome_reg  <= s_update_ack_syndrome;
    s1_ack_psn_reg       <= s_update_ack_psn;
    s1_ack_msn_reg       <= s_update_ack_msn;
    s1_ack_msn_valid_reg <= s_update_ack_msn_valid;
    s1_ring_valid_reg    <= s_update_ring_valid;
    s1_ring_index_reg    <= s_update_ring_index;
    s1_dup_valid_reg     <= dup_park;
    s1_dup_slot_reg      <= dup_free_slot;
    s1_dup_done_reg      <= update_take & s_update_dup;
    s1_mark_reg          <= s_update_mark;
    s1_cslot_reg         <= s_update_cslot;
    s1_receive_reg       <= s_update_receive;
    s1_queued_valid_reg  <= s_drop_queued_valid;
    s1_queued_psn_reg    <= s_drop_queued_psn;
  end

  // the operation one cycle ahead wrote in the cycle of this one's read
  reg                 last_valid_reg;
  reg [`DN_QPN_W-1:0] last_qpn_reg;
  reg [  STATE_W-1:0] last_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      last_valid_reg <= 1'b0;
    end else begin
      last_valid_reg <= write_en;
    end
    last_qpn_reg  <= s1_qpn_reg;
    last_data_reg <= write_data;
  end

  wire [STATE_W-1:0] state = (last_valid_reg && last_qpn_reg == s1_qpn_reg) ? last_data_reg :
                                                                              bank_rdata[s1_qpn_reg[BANK_W-1:0]];

  // ==========================================================================
  // Duplicate READs and atomics between the park list and the state
  // ==========================================================================
  // A duplicate READ or atomic has a response pending from the moment it is
  // parked, so an ACK or NAK of its QP that is still pending waits for the
  // duplicate's responses, even one that was pending before it arrived. An
  // entry is made when the duplicate is parked and cleared when its update
  // is applied or its QP enters ERROR. The park list stops duplicates while
  // the table is full.
  reg     [    FLIGHTS-1:0] flight_valid_reg;
  reg     [  `DN_QPN_W-1:0] flight_qpn_reg   [0:FLIGHTS-1];
  reg     [    FLIGHTS-1:0] flight_free_first;
  reg     [    FLIGHTS-1:0] flight_done_first;
  reg     [    FLIGHTS-1:0] flight_hit;
  reg                       flight_free_found;
  reg                       flight_done_found;
  integer                   flight;

  always @* begin
    flight_free_first = {FLIGHTS{1'b0}};
    flight_done_first = {FLIGHTS{1'b0}};
    flight_free_found = 1'b0;
    flight_done_found = 1'b0;
    for (flight = 0; flight < FLIGHTS; flight = flight + 1) begin
      flight_hit[flight] = flight_valid_reg[flight] & (flight_qpn_reg[flight] == s1_qpn_reg);
      if (!flight_valid_reg[flight] && !flight_free_found) begin
        flight_free_first[flight] = 1'b1;
        flight_free_found         = 1'b1;
      end
      if (flight_hit[flight] && !flight_done_found) begin
        flight_done_first[flight] = 1'b1;
        flight_done_found         = 1'b1;
      end
    end
  end

  assign flight_room = flight_free_found;

  always @(posedge clk) begin
    if (rst) begin
      flight_valid_reg <= {FLIGHTS{1'b0}};
    end else begin
      for (flight = 0; flight < FLIGHTS; flight = flight + 1) begin
        if (s1_valid_reg && ((s1_op_reg == OP_UPDATE && s1_dup_done_reg &&
                              flight_done_first[flight]) ||
                             (s1_op_reg == OP_DROP && flight_hit[flight]))) begin
          flight_valid_reg[flight] <= 1'b0;
        end
        if (s_dup_valid && flight_free_first[flight]) begin
          flight_valid_reg[flight] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (flight = 0; flight < FLIGHTS; flight = flight + 1) begin
      if (s_dup_valid && flight_free_first[flight]) begin
        flight_qpn_reg[flight] <= s_dup_qpn;
      end
    end
  end

  wire ack_held = |flight_hit;

  // ==========================================================================
  // Stage 1: next state and actions
  // ==========================================================================
  wire st_open_valid;
  wire st_open_loose;
  wire [`DN_PSN_W-1:0] st_open_psn;
  wire [`DN_CSLOT_W-1:0] st_cslot;
  wire [DUP_W-1:0] st_dup_slot;
  wire st_dup_valid;
  wire [SEQ_W-1:0] st_mark;
  wire st_busy;
  wire [COUNT_W-1:0] st_count;
  wire [`DN_RRE_IDX_W-1:0] st_head;
  wire [`DN_MSN_W-1:0] st_ack_msn;
  wire [`DN_PSN_W-1:0] st_ack_psn;
  wire [7:0] st_ack_syndrome;
  wire st_ack_valid;

  assign {st_open_valid, st_open_loose, st_open_psn, st_cslot, st_dup_slot, st_dup_valid, st_mark,
          st_busy, st_count, st_head, st_ack_msn, st_ack_psn, st_ack_syndrome, st_ack_valid} = state;

  // the QP's chain of duplicate jobs, at most one entry per slot
  reg [ DUPS-1:0] chain_mask;
  reg [DUP_W-1:0] chain_tail;
  reg             chain_more;
  integer         hop;

  always @* begin
    chain_mask = {DUPS{1'b0}};
    chain_tail = st_dup_slot;
    chain_more = st_dup_valid;
    for (hop = 0; hop < DUPS; hop = hop + 1) begin
      if (chain_more) begin
        chain_mask[chain_tail] = 1'b1;
        if (dup_next_valid_reg[chain_tail]) begin
          chain_tail = dup_next_reg[chain_tail];
        end else begin
          chain_more = 1'b0;
        end
      end
    end
  end

  reg nx_open_valid;
  reg nx_open_loose;
  reg [`DN_PSN_W-1:0] nx_open_psn;
  reg [`DN_CSLOT_W-1:0] nx_cslot;
  reg [DUP_W-1:0] nx_dup_slot;
  reg nx_dup_valid;
  reg [SEQ_W-1:0] nx_mark;
  reg nx_busy;
  reg [COUNT_W-1:0] nx_count;
  reg [`DN_RRE_IDX_W-1:0] nx_head;
  reg [`DN_MSN_W-1:0] nx_ack_msn;
  reg [`DN_PSN_W-1:0] nx_ack_psn;
  reg [7:0] nx_ack_syndrome;
  reg nx_ack_valid;
  reg emit_dup;
  reg emit_ring;
  reg ring_skip;
  reg emit_ack;
  reg [DUPS-1:0] free_dup;
  reg link_dup;
  reg keep_nak;

  // only the sign of the PSN differences is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_PSN_W-1:0] ack_age = s1_ack_psn_reg - st_ack_psn;
  wire [`DN_PSN_W-1:0] open_lead = st_open_psn - s1_queued_psn_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Receive completions left without an acknowledgement by a QP error. The
  // open PSN is the last PSN of the oldest message whose completion was
  // queued after the last point at which every completion of the QP was
  // covered by an answer already issued. It is loose once a READ answer
  // issued since may cover some of those messages. A drop that would lose
  // their answers keeps the QP's ring answers and ACK instead when one of
  // those completions has left the release stage, or may have.
  wire nak_pending = st_ack_valid & (st_ack_syndrome[7:5] == `DN_AETH_NAK);
  wire answers_lost = (st_count != {COUNT_W{1'b0}}) & st_open_valid & ~nak_pending;
  wire answers_kept = answers_lost & (st_open_loose | ~s1_queued_valid_reg |
                                      open_lead[`DN_PSN_W-1]);
  wire unacked_flush = answers_lost & ~answers_kept;

  always @* begin
    {nx_open_valid, nx_open_loose, nx_open_psn, nx_cslot, nx_dup_slot, nx_dup_valid, nx_mark,
     nx_busy, nx_count, nx_head, nx_ack_msn, nx_ack_psn, nx_ack_syndrome, nx_ack_valid} = state;
    emit_dup = 1'b0;
    emit_ring = 1'b0;
    ring_skip = 1'b0;
    emit_ack = 1'b0;
    free_dup = {DUPS{1'b0}};
    link_dup = 1'b0;
    // a pending NAK or RNR outlives an ACK older than it, which is a duplicate's
    keep_nak = st_ack_valid & (st_ack_syndrome[7:5] != `DN_AETH_ACK) &
               (s1_ack_syndrome_reg[7:5] == `DN_AETH_ACK) & ack_age[`DN_PSN_W-1];

    case (s1_op_reg)
      // A QP error drops the QP's duplicate jobs and ring answers. A pending
      // ACK or NAK is kept, except an ACK behind a dropped ring answer,
      // which would pass that READ. The release stage flushes the receive
      // WQEs that the dropped answers would have acknowledged.
      OP_DROP: begin
        nx_dup_valid = 1'b0;
        free_dup     = chain_mask;
        if (!answers_kept) begin
          nx_count      = {COUNT_W{1'b0}};
          nx_ack_valid  = st_ack_valid & (nak_pending | (st_count == {COUNT_W{1'b0}}));
          nx_open_valid = 1'b0;
          nx_open_loose = 1'b0;
        end
      end
      OP_DONE: begin
        nx_busy = 1'b0;
      end
      OP_UPDATE: begin
        nx_cslot = s1_cslot_reg;
        if (s1_receive_reg && !st_open_valid) begin
          nx_open_valid = 1'b1;
          nx_open_loose = 1'b0;
          nx_open_psn   = s1_ack_psn_reg;
        end
        if (s1_ring_valid_reg) begin
          if (st_count == {COUNT_W{1'b0}}) begin
            nx_head = s1_ring_index_reg;
          end
          nx_count     = st_count + 1'b1;
          nx_mark      = s1_mark_reg;
          nx_ack_valid = 1'b0;
        end
        if (s1_ack_valid_reg && !keep_nak) begin
          nx_ack_valid    = 1'b1;
          nx_ack_syndrome = s1_ack_syndrome_reg;
          nx_ack_psn      = s1_ack_psn_reg;
          // a NAK found after commit with no event of its own keeps the MSN
          if (s1_ack_msn_valid_reg) begin
            nx_ack_msn = s1_ack_msn_reg;
          end
        end
        if (s1_dup_valid_reg) begin
          if (st_dup_valid) begin
            link_dup = 1'b1;
          end else begin
            nx_dup_valid = 1'b1;
            nx_dup_slot  = s1_dup_slot_reg;
          end
        end
      end
      default: begin
        if (!st_busy) begin
          if (st_dup_valid) begin
            emit_dup     = 1'b1;
            free_dup     = {{(DUPS - 1) {1'b0}}, 1'b1} << st_dup_slot;
            nx_dup_valid = dup_next_valid_reg[st_dup_slot];
            nx_dup_slot  = dup_next_reg[st_dup_slot];
            nx_busy      = 1'b1;
          end else if (st_count != {COUNT_W{1'b0}}) begin
            ring_skip = ~ring_space;
            emit_ring = ring_space;
            if (ring_space) begin
              nx_head  = st_head + 1'b1;
              nx_count = st_count - 1'b1;
              nx_busy  = 1'b1;
              // the last answer covers every message when no ACK waits
              if (st_count == {{(COUNT_W - 1) {1'b0}}, 1'b1} && !st_ack_valid) begin
                nx_open_valid = 1'b0;
                nx_open_loose = 1'b0;
              end else begin
                nx_open_loose = st_open_valid;
              end
            end
          end else if (st_ack_valid && !ack_held) begin
            emit_ack      = 1'b1;
            nx_ack_valid  = 1'b0;
            nx_busy       = 1'b1;
            nx_open_valid = 1'b0;
            nx_open_loose = 1'b0;
          end
        end
      end
    endcase

    write_data = {
      nx_open_valid,
      nx_open_loose,
      nx_open_psn,
      nx_cslot,
      nx_dup_slot,
      nx_dup_valid,
      nx_mark,
      nx_busy,
      nx_count,
      nx_head,
      nx_ack_msn,
      nx_ack_psn,
      nx_ack_syndrome,
      nx_ack_valid
    };
  end

  assign write_en = s1_valid_reg;
  assign dup_release = s1_valid_reg ? free_dup : {DUPS{1'b0}};
  assign dup_link = s1_valid_reg & link_dup;
  assign dup_link_tail = chain_tail;
  assign dup_link_slot = s1_dup_slot_reg;

  // verdict of each drop, for the release stage
  always @(posedge clk) begin
    if (rst) begin
      m_unacked_valid <= 1'b0;
    end else begin
      m_unacked_valid <= s1_valid_reg & (s1_op_reg == OP_DROP);
    end
    m_unacked_qpn   <= s1_qpn_reg;
    m_unacked_flush <= unacked_flush;
    m_unacked_psn   <= st_open_psn;
  end

  wire pending = nx_dup_valid | (nx_count != {COUNT_W{1'b0}}) | nx_ack_valid;
  wire set_pending = s1_valid_reg & ((s1_op_reg != OP_ISSUE) | ring_skip) & ~nx_busy & pending;

  // ==========================================================================
  // Pending bitmap
  // ==========================================================================
  // A taken index is cleared at once; a QP whose job is at the scheduler is
  // set again by its done notice if it still has work.
  dn_bitmap_find #(
      .N(`DN_NUM_QP)
  ) u_pending (
      .clk        (clk),
      .rst        (rst),
      .init_done  (find_init),
      .set_valid  (set_pending),
      .set_index  (s1_qpn_reg),
      .clear_valid(issue_take | drop_take),
      .clear_index(op_qpn),
      .m_valid    (find_valid),
      .m_ready    (issue_take),
      .m_index    (find_index)
  );

  // ==========================================================================
  // Jobs
  // ==========================================================================
  reg [`DN_RJOB_W-1:0] ack_job;
  wire [2:0] ack_class = st_ack_syndrome[7:5];

  always @* begin
    ack_job = {`DN_RJOB_W{1'b0}};
    ack_job[`DN_RJOB_QPN] = s1_qpn_reg;
    ack_job[`DN_RJOB_CSLOT] = st_cslot;
    ack_job[`DN_RJOB_KIND]  = (ack_class == `DN_AETH_RNR) ? `DN_RSPK_RNR :
                              (ack_class == `DN_AETH_NAK) ? `DN_RSPK_NAK : `DN_RSPK_ACK;
    ack_job[`DN_RJOB_PSN] = st_ack_psn;
    ack_job[`DN_RJOB_AETH] = {st_ack_syndrome, st_ack_msn};
  end

  dn_fifo #(
      .WIDTH(`DN_RJOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s1_valid_reg & (emit_dup | emit_ack)),
      // room is checked when the issue is taken
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (emit_dup ? dup_job_reg[st_dup_slot] : ack_job),
      .m_valid(m_job_valid),
      .m_ready(m_job_ready),
      .m_data (m_job_data),
      .count  (job_count)
  );

  dn_fifo #(
      .WIDTH(`DN_QPN_W + `DN_CSLOT_W + `DN_RRE_IDX_W + SEQ_W),
      .DEPTH(JOB_DEPTH)
  ) u_ring_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s1_valid_reg & emit_ring),
      // room is checked in the issue's second stage
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data ({s1_qpn_reg, st_cslot, st_head, st_mark}),
      .m_valid(m_ring_valid),
      .m_ready(m_ring_ready),
      .m_data ({m_ring_qpn, m_ring_cslot, m_ring_index, m_ring_mark}),
      .count  (ring_count)
  );

  // An issue needs room in the job queue only. A ring entry found with the
  // ring queue full is left for the next pass, so that duplicate jobs and
  // ACKs still leave while the ring answers wait for response staging.
  assign job_room   = (job_count <= JOB_DEPTH - 2);
  assign ring_space = (ring_count != JOB_FULL);

endmodule
