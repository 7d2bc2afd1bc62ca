// ----------------------------------------------------------------------------
// dn_rel_place.v
// READ response and atomic acknowledge placement
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_place (
    input wire clk,
    input wire rst,

    // placement jobs from the event stage
    input  wire                    s_job_valid,
    output wire                    s_job_ready,
    input  wire                    s_job_atomic,
    input  wire                    s_job_last,
    input  wire [`DN_RX_PID_W-1:0] s_job_pid,
    input  wire [ `DN_CSLOT_W-1:0] s_job_cslot,
    input  wire [ `DN_WSLOT_W-1:0] s_job_wslot,
    input  wire [            31:0] s_job_offset,
    input  wire [            11:0] s_job_source,
    input  wire [            12:0] s_job_length,
    input  wire [    `DN_PD_W-1:0] s_job_pd,
    input  wire [            63:0] s_job_value,

    // QP of the event stage, whose jobs park while it crowds the pool
    input  wire [`DN_CSLOT_W-1:0] crowd_cslot,

    // markers of retired READs and atomics
    input  wire s_marker_valid,
    output wire s_marker_ready,

    // WQE body, lkey translation, RX rows, host writes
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
    output wire                    m_rxrd_rel_valid,
    input  wire                    m_rxrd_rel_ready,
    output wire [  `DN_RXRD_W-1:0] m_rxrd_rel_data,
    input  wire                    s_rxrd_rel_rsp_valid,
    input  wire [  `DN_DATA_W-1:0] s_rxrd_rel_rsp_data,
    output wire                    m_relwr_valid,
    input  wire                    m_relwr_ready,
    output reg  [`DN_WRBEAT_W-1:0] m_relwr_data,
    input  wire                    s_relwr_rsp_valid,
    input  wire [`DN_WRDONE_W-1:0] s_relwr_rsp_data,
    input  wire [ `DN_WRNUM_W-1:0] wr_issued,

    // packet released, marker passed, WQE failed
    output reg                    rxdone_valid,
    output reg [`DN_RX_PID_W-1:0] rxdone_pid,
    output reg                    done_valid,
    output reg [ `DN_WRNUM_W-1:0] done_number,
    output reg                    fail_valid,
    output reg [ `DN_CSLOT_W-1:0] fail_cslot,
    output reg [ `DN_WSLOT_W-1:0] fail_wslot,
    output reg [             7:0] fail_status
);

  localparam CW = `DN_CSLOT_W;
  localparam WW = `DN_WSLOT_W;

  // ==========================================================================
  // Sizes and field layout
  // ==========================================================================
  localparam QUEUE_DEPTH = 4;
  localparam SEQ_W = 4;
  localparam RELEASES = 8;
  localparam JOB_SEQ_W = 10;
  localparam JOBS = 1 << JOB_SEQ_W;
  localparam [JOB_SEQ_W-1:0] JOB_WINDOW = JOBS / 2 - 1;
  // Every waiting marker belongs to a READ or atomic whose WQE slot is
  // still held, so a queue of one entry per WQE slot never fills.
  localparam MARKERS = `DN_WSLOTS;
  localparam TAG_W = CW + WW;

  // job record, value in the low bits
  localparam J_PD = 64;
  localparam J_LENGTH = J_PD + `DN_PD_W;
  localparam J_SOURCE = J_LENGTH + 13;
  localparam J_OFFSET = J_SOURCE + 12;
  localparam J_WSLOT = J_OFFSET + 32;
  localparam J_CSLOT = J_WSLOT + WW;
  localparam J_PID = J_CSLOT + CW;
  localparam J_ATOMIC = J_PID + `DN_RX_PID_W;
  localparam J_LAST = J_ATOMIC + 1;
  localparam J_SEQ = J_LAST + 1;
  localparam JOB_W = J_SEQ + JOB_SEQ_W;

  localparam [1:0] KIND_PIECE = 2'd0;
  localparam [1:0] KIND_END = 2'd1;

  // ==========================================================================
  // Jobs, WQE body reads
  // ==========================================================================
  reg  [JOB_SEQ_W-1:0] jobs_taken_reg;
  reg  [JOB_SEQ_W-1:0] jobs_released_reg;
  wire                 job_window;
  wire                 job_room;
  wire                 job_valid;
  wire [    JOB_W-1:0] job_data;
  wire                 pending_room;
  wire                 job_issue;
  wire                 crowded;
  wire                 data_take = s_job_valid & s_job_ready;

  // Jobs are numbered as they are taken, for the markers. A job that waits
  // for its key holds the in-order count back while later jobs are taken,
  // so taking stops before the numbers in flight reach half their range.
  assign job_window  = ((jobs_taken_reg - jobs_released_reg) < JOB_WINDOW);
  assign s_job_ready = job_room & job_window;

  wire pick_crowded;
  wire [CW-1:0] pick_cslot;

  dn_rel_jobs #(
      .WIDTH(JOB_W)
  ) u_jobs (
      .clk(clk),
      .rst(rst),
      .s_job_valid(s_job_valid & job_window),
      .s_job_ready(job_room),
      .s_job_cslot(s_job_cslot),
      .s_job_data({
        jobs_taken_reg,
        s_job_last,
        s_job_atomic,
        s_job_pid,
        s_job_cslot,
        s_job_wslot,
        s_job_offset,
        s_job_source,
        s_job_length,
        s_job_pd,
        s_job_value
      }),
      .crowded(crowded),
      .pick_cslot(pick_cslot),
      .pick_crowded(pick_crowded),
      .m_job_valid(job_valid),
      .m_job_ready(job_issue),
      .m_job_data(job_data)
  );

  // A body read goes out with its job, and the pending queue is as deep as
  // the body queue, so bodies always have room.
  assign job_issue    = job_valid & pending_room & m_lwrd_ready & ~rst;
  assign m_lwrd_valid = job_valid & pending_room & ~rst;
  assign m_lwrd_data  = job_data[J_WSLOT+:WW];

  wire             pending_valid;
  wire             pending_ready;
  wire [JOB_W-1:0] pending_data;

  dn_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_pending_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(job_issue),
      .s_ready(pending_room),
      .s_data (job_data),
      .m_valid(pending_valid),
      .m_ready(pending_ready),
      .m_data (pending_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // A body that finds the queue empty goes to the walker in the cycle it
  // arrives, and waits in the queue only while the walker is busy.
  wire                 queued_body_valid;
  wire [`DN_WQE_W-1:0] queued_body_data;
  wire [          2:0] queued_bodies;
  wire                 body_ready;
  wire                 body_alone = s_lwrd_rsp_valid & (queued_bodies == 3'd0);
  wire                 body_valid = queued_body_valid | body_alone;
  wire [`DN_WQE_W-1:0] body_data = queued_body_valid ? queued_body_data : s_lwrd_rsp_data;
  wire                 body_direct = body_alone & body_ready;

  dn_fifo #(
      .WIDTH(`DN_WQE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_body_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_lwrd_rsp_valid & ~body_direct),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (s_lwrd_rsp_data),
      .m_valid(queued_body_valid),
      .m_ready(body_ready & queued_body_valid),
      .m_data (queued_body_data),
      .count  (queued_bodies)
  );

  // ==========================================================================
  // Pieces
  // ==========================================================================
  wire                    piece_valid;
  wire                    piece_ready;
  wire [             1:0] piece_kind;
  wire                    piece_fail;
  wire                    piece_end;
  wire [   JOB_SEQ_W-1:0] piece_seq;
  wire                    piece_atomic;
  wire [`DN_RX_PID_W-1:0] piece_pid;
  wire [          CW-1:0] piece_cslot;
  wire [          WW-1:0] piece_wslot;
  wire [            12:0] piece_source;
  wire [            12:0] piece_length;
  wire [            63:0] piece_va;
  wire [   `DN_KEY_W-1:0] piece_lkey;
  wire [    `DN_PD_W-1:0] piece_pd;
  wire [            63:0] piece_value;

  dn_rel_piece #(
      .SW(JOB_SEQ_W)
  ) u_piece (
      .clk           (clk),
      .rst           (rst),
      .s_job_valid   (pending_valid),
      .s_job_ready   (pending_ready),
      .s_job_seq     (pending_data[J_SEQ+:JOB_SEQ_W]),
      .s_job_atomic  (pending_data[J_ATOMIC]),
      .s_job_last    (pending_data[J_LAST]),
      .s_job_pid     (pending_data[J_PID+:`DN_RX_PID_W]),
      .s_job_cslot   (pending_data[J_CSLOT+:CW]),
      .s_job_wslot   (pending_data[J_WSLOT+:WW]),
      .s_job_offset  (pending_data[J_OFFSET+:32]),
      .s_job_source  (pending_data[J_SOURCE+:12]),
      .s_job_length  (pending_data[J_LENGTH+:13]),
      .s_job_pd      (pending_data[J_PD+:`DN_PD_W]),
      .s_job_value   (pending_data[63:0]),
      .s_body_valid  (body_valid),
      .s_body_ready  (body_ready),
      .s_body_data   (body_data),
      .m_piece_valid (piece_valid),
      .m_piece_ready (piece_ready),
      .m_piece_kind  (piece_kind),
      .m_piece_fail  (piece_fail),
      .m_piece_end   (piece_end),
      .m_piece_seq   (piece_seq),
      .m_piece_atomic(piece_atomic),
      .m_piece_pid   (piece_pid),
      .m_piece_cslot (piece_cslot),
      .m_piece_wslot (piece_wslot),
      .m_piece_source(piece_source),
      .m_piece_length(piece_length),
      .m_piece_va    (piece_va),
      .m_piece_lkey  (piece_lkey),
      .m_piece_pd    (piece_pd),
      .m_piece_value (piece_value)
  );

  // ==========================================================================
  // Pool: pieces parked per QP until their lkey answers
  // ==========================================================================
  wire                    head_valid;
  wire                    head_pop;
  wire [             1:0] head_kind;
  wire                    head_ends_job;
  wire [   JOB_SEQ_W-1:0] head_seq;
  wire                    head_atomic;
  wire [`DN_RX_PID_W-1:0] head_pid;
  wire [          CW-1:0] head_cslot;
  wire [          WW-1:0] head_wslot;
  wire [            12:0] head_source;
  wire [            12:0] head_length;
  wire [            63:0] head_value;
  wire [            63:0] head_pa;
  wire [             7:0] head_status;

  dn_rel_pool #(
      .SW(JOB_SEQ_W)
  ) u_pool (
      .clk             (clk),
      .rst             (rst),
      .s_piece_valid   (piece_valid),
      .s_piece_ready   (piece_ready),
      .s_piece_kind    (piece_kind),
      .s_piece_fail    (piece_fail),
      .s_piece_end     (piece_end),
      .s_piece_seq     (piece_seq),
      .s_piece_atomic  (piece_atomic),
      .s_piece_pid     (piece_pid),
      .s_piece_cslot   (piece_cslot),
      .s_piece_wslot   (piece_wslot),
      .s_piece_source  (piece_source),
      .s_piece_length  (piece_length),
      .s_piece_va      (piece_va),
      .s_piece_lkey    (piece_lkey),
      .s_piece_pd      (piece_pd),
      .s_piece_value   (piece_value),
      .crowd_cslot     (crowd_cslot),
      .crowded         (crowded),
      .pick_cslot      (pick_cslot),
      .pick_crowded    (pick_crowded),
      .m_lkey_valid    (m_lkey_valid),
      .m_lkey_ready    (m_lkey_ready),
      .m_lkey_data     (m_lkey_data),
      .s_lkey_rsp_valid(s_lkey_rsp_valid),
      .s_lkey_rsp_data (s_lkey_rsp_data),
      .m_issue_valid   (head_valid),
      .m_issue_ready   (head_pop),
      .m_issue_kind    (head_kind),
      .m_issue_end     (head_ends_job),
      .m_issue_seq     (head_seq),
      .m_issue_atomic  (head_atomic),
      .m_issue_pid     (head_pid),
      .m_issue_cslot   (head_cslot),
      .m_issue_wslot   (head_wslot),
      .m_issue_source  (head_source),
      .m_issue_length  (head_length),
      .m_issue_value   (head_value),
      .m_issue_pa      (head_pa),
      .m_issue_status  (head_status)
  );

  // ==========================================================================
  // Head of the issue queue
  // ==========================================================================
  // Pieces go to the row writer while earlier ones are still being written.
  // A packet's release waits in the release queue, tagged with the count of
  // pieces loaded before it, until those pieces are done.
  wire row_ready;
  wire row_done;
  wire atomic_busy;
  wire row_beat_valid;
  wire atomic_step;
  wire release_room;
  reg [SEQ_W-1:0] loaded_reg;
  reg [SEQ_W-1:0] done_reg;
  wire row_idle = (loaded_reg == done_reg);
  wire write_error = s_relwr_rsp_valid & s_relwr_rsp_data[`DN_WRDONE_ERR];
  wire head_failed = (head_status != `DN_CQS_SUCCESS);
  wire head_piece = head_valid & (head_kind == KIND_PIECE);
  wire head_room = ~head_ends_job | release_room;
  wire writer_free = head_atomic ? row_idle & ~atomic_busy : row_ready & ~atomic_busy;

  wire fail_take = head_piece & head_failed & head_room & ~write_error;
  wire write_take = head_piece & ~head_failed & head_room & writer_free;
  wire end_take = head_valid & (head_kind == KIND_END) & release_room;

  assign head_pop = fail_take | write_take | end_take;

  wire row_load = write_take & ~head_atomic;
  wire atomic_load = write_take & head_atomic;

  always @(posedge clk) begin
    if (rst) begin
      loaded_reg <= {SEQ_W{1'b0}};
      done_reg   <= {SEQ_W{1'b0}};
    end else begin
      loaded_reg <= loaded_reg + {{(SEQ_W - 1) {1'b0}}, row_load};
      done_reg   <= done_reg + {{(SEQ_W - 1) {1'b0}}, row_done};
    end
  end

  // release queue
  wire                    release_push = end_take | ((fail_take | write_take) & head_ends_job);
  wire                    release_valid;
  wire [`DN_RX_PID_W-1:0] release_pid;
  wire [   JOB_SEQ_W-1:0] release_job;
  wire [       SEQ_W-1:0] release_seq;
  wire [       SEQ_W-1:0] release_behind = done_reg - release_seq;
  wire                    release_pop = release_valid & ~release_behind[SEQ_W-1];

  dn_fifo #(
      .WIDTH(`DN_RX_PID_W + JOB_SEQ_W + SEQ_W),
      .DEPTH(RELEASES)
  ) u_release_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(release_push),
      .s_ready(release_room),
      .s_data ({head_pid, head_seq, loaded_reg + {{(SEQ_W - 1) {1'b0}}, row_load}}),
      .m_valid(release_valid),
      .m_ready(release_pop),
      .m_data ({release_pid, release_job, release_seq}),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Markers
  // ==========================================================================
  // Markers skip the pieces. Each waits in its own queue, tagged with the
  // count of data jobs taken before it, until every one of those jobs has
  // released its packet. Jobs of different QPs release out of order, so a
  // bit per job number marks the released ones and the count of jobs
  // released in order moves over them.
  reg  [     JOBS-1:0] released_reg;
  wire                 release_in_order = release_pop & (release_job == jobs_released_reg);
  wire                 released_next = released_reg[jobs_released_reg] | release_in_order;
  wire                 marker_valid;
  wire [JOB_SEQ_W-1:0] marker_seq;
  wire [JOB_SEQ_W-1:0] marker_behind = jobs_released_reg - marker_seq;
  wire                 marker_pop = marker_valid & ~marker_behind[JOB_SEQ_W-1] & ~atomic_busy;

  always @(posedge clk) begin
    if (rst) begin
      jobs_taken_reg    <= {JOB_SEQ_W{1'b0}};
      jobs_released_reg <= {JOB_SEQ_W{1'b0}};
      released_reg      <= {JOBS{1'b0}};
    end else begin
      jobs_taken_reg <= jobs_taken_reg + {{(JOB_SEQ_W - 1) {1'b0}}, data_take};
      if (release_pop && !release_in_order) begin
        released_reg[release_job] <= 1'b1;
      end
      if (released_next) begin
        released_reg[jobs_released_reg] <= 1'b0;
        jobs_released_reg <= jobs_released_reg + {{(JOB_SEQ_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  dn_fifo #(
      .WIDTH(JOB_SEQ_W),
      .DEPTH(MARKERS)
  ) u_marker_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_marker_valid),
      .s_ready(s_marker_ready),
      .s_data (jobs_taken_reg),
      .m_valid(marker_valid),
      .m_ready(marker_pop),
      .m_data (marker_seq),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // user field of the atomic write: slot and WQE slot
  reg [CW+WW-1:0] atomic_user_reg;

  always @(posedge clk) begin
    if (atomic_load) begin
      atomic_user_reg <= {head_cslot, head_wslot};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rxdone_valid <= 1'b0;
      done_valid   <= 1'b0;
      fail_valid   <= 1'b0;
    end else begin
      rxdone_valid <= release_pop;
      done_valid   <= marker_pop;
      fail_valid   <= fail_take | write_error;
    end
  end

  // A marker leaves once the jobs before it have released their packets and
  // the atomic writer is idle, so the number read then already counts the
  // last write of its WQE.
  always @(posedge clk) begin
    rxdone_pid  <= release_pid;
    done_number <= wr_issued;
    if (write_error) begin
      {fail_cslot, fail_wslot} <= s_relwr_rsp_data[`DN_WRDONE_USER];
      fail_status              <= `DN_CQS_LOC_ACCESS_ERR;
    end else begin
      fail_cslot  <= head_cslot;
      fail_wslot  <= head_wslot;
      fail_status <= head_status;
    end
  end

  // ==========================================================================
  // Writers: RX rows, atomic original value
  // ==========================================================================
  wire                    row_beat_ready;
  wire [`DN_WRBEAT_W-1:0] row_beat;
  wire [       TAG_W-1:0] row_beat_user;
  wire                    row_read_valid;
  wire                    row_read_ready;

  // Row reads go to one RX buffer bank at most every other cycle. The one
  // row of a small response always sits in the even bank, so a run of small
  // responses still leaves that bank to the responder's reads in between.
  reg                     read_fired_reg;
  reg                     read_bank_reg;
  // the low row bit names the bank
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             5:0] read_row = m_rxrd_rel_data[`DN_RXRD_ROW];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    read_bank = read_row[0];
  wire                    read_spaced = ~(read_fired_reg & (read_bank == read_bank_reg));

  assign m_rxrd_rel_valid = row_read_valid & read_spaced;
  assign row_read_ready   = m_rxrd_rel_ready & read_spaced;

  always @(posedge clk) begin
    if (rst) begin
      read_fired_reg <= 1'b0;
    end else begin
      read_fired_reg <= m_rxrd_rel_valid & m_rxrd_rel_ready;
    end
    read_bank_reg <= read_bank;
  end

  dn_resp_beats #(
      .TAG_W(TAG_W)
  ) u_row_write (
      .clk                  (clk),
      .rst                  (rst),
      .s_piece_valid        (row_load),
      .s_piece_ready        (row_ready),
      .s_piece_tag          ({head_cslot, head_wslot}),
      .s_piece_pid          (head_pid),
      .s_piece_source       (head_source),
      .s_piece_address      (head_pa),
      .s_piece_length       (head_length),
      .done_valid           (row_done),
      /* verilator lint_off PINCONNECTEMPTY */
      .done_tag             (),
      /* verilator lint_on PINCONNECTEMPTY */
      .m_rxrd_resp_valid    (row_read_valid),
      .m_rxrd_resp_ready    (row_read_ready),
      .m_rxrd_resp_data     (m_rxrd_rel_data),
      .s_rxrd_resp_rsp_valid(s_rxrd_rel_rsp_valid),
      .s_rxrd_resp_rsp_data (s_rxrd_rel_rsp_data),
      .m_beat_valid         (row_beat_valid),
      .m_beat_ready         (row_beat_ready),
      .m_beat_data          (row_beat),
      .m_beat_tag           (row_beat_user)
  );

  // The original value is placed as one or two single-beat writes, the
  // second only where the bytes cross a beat boundary.
  reg  [             1:0] atomic_beats_reg;
  reg  [             0:0] atomic_beat_reg;
  reg  [            63:0] atomic_address_reg;
  reg  [2*`DN_DATA_W-1:0] atomic_window_reg;
  reg  [2*`DN_KEEP_W-1:0] atomic_strobe_reg;

  wire [             2:0] head_skip = head_source[2:0];
  wire [            63:0] head_bytes = head_value >> {head_skip, 3'd0};
  wire [             7:0] head_mask = (8'd1 << head_length[3:0]) - 8'd1;
  wire [             6:0] head_lane = head_pa[6:0];
  wire [             7:0] head_end = {1'b0, head_lane} + {4'd0, head_length[3:0]};

  assign atomic_busy = (atomic_beats_reg != 2'd0);

  always @(posedge clk) begin
    if (rst) begin
      atomic_beats_reg <= 2'd0;
    end else if (atomic_load) begin
      atomic_beats_reg <= (head_end > 8'd128) ? 2'd2 : 2'd1;
    end else if (atomic_step) begin
      atomic_beats_reg <= atomic_beats_reg - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (atomic_load) begin
      atomic_beat_reg    <= 1'b0;
      atomic_address_reg <= {head_pa[63:7], 7'd0};
      atomic_window_reg  <= {{(2 * `DN_DATA_W - 64) {1'b0}}, head_bytes} << {head_lane, 3'd0};
      atomic_strobe_reg  <= {{(2 * `DN_KEEP_W - 8) {1'b0}}, head_mask} << head_lane;
    end else if (atomic_step) begin
      atomic_beat_reg <= atomic_beat_reg + 1'b1;
    end
  end

  // ==========================================================================
  // Host write beats
  // ==========================================================================
  assign atomic_step    = atomic_busy & ~row_beat_valid & m_relwr_ready;
  assign row_beat_ready = m_relwr_ready;
  assign m_relwr_valid  = (row_beat_valid | atomic_busy) & ~rst;

  always @* begin
    if (row_beat_valid) begin
      m_relwr_data                  = row_beat;
      m_relwr_data[`DN_WRBEAT_USER] = row_beat_user;
    end else begin
      m_relwr_data                   = {`DN_WRBEAT_W{1'b0}};
      m_relwr_data[`DN_WRBEAT_DATA]  = atomic_window_reg[atomic_beat_reg*`DN_DATA_W+:`DN_DATA_W];
      m_relwr_data[`DN_WRBEAT_STRB]  = atomic_strobe_reg[atomic_beat_reg*`DN_KEEP_W+:`DN_KEEP_W];
      m_relwr_data[`DN_WRBEAT_ADDR]  = atomic_address_reg + {56'd0, atomic_beat_reg, 7'd0};
      m_relwr_data[`DN_WRBEAT_BEATS] = 3'd1;
      m_relwr_data[`DN_WRBEAT_LAST]  = 1'b1;
      m_relwr_data[`DN_WRBEAT_USER]  = atomic_user_reg;
    end
  end

endmodule
