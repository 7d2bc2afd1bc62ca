// ----------------------------------------------------------------------------
// dn_rel_place.v
// READ response and atomic acknowledge placement
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_place #(
    localparam CW = `DN_CSLOT_W,
    localparam WW = `DN_WSLOT_W
) (
    input wire clk,
    input wire rst,

    // placement jobs from the event stage
    input  wire                    s_job_valid,
    output wire                    s_job_ready,
    input  wire                    s_job_atomic,
    input  wire [`DN_RX_PID_W-1:0] s_job_pid,
    input  wire [          CW-1:0] s_job_cslot,
    input  wire [          WW-1:0] s_job_wslot,
    input  wire [            31:0] s_job_offset,
    input  wire [            11:0] s_job_source,
    input  wire [            12:0] s_job_length,
    input  wire [    `DN_PD_W-1:0] s_job_pd,
    input  wire [            63:0] s_job_value,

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
    output reg  [  `DN_KREQ_W-1:0] m_lkey_data,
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
    output reg [          CW-1:0] fail_cslot,
    output reg [          WW-1:0] fail_wslot,
    output reg [             7:0] fail_status
);

  // ==========================================================================
  // Sizes and field layout
  // ==========================================================================
  localparam QUEUE_DEPTH = 4;
  localparam POOL = 64;
  localparam PW = 6;
  localparam ASKS_OUT = 4;
  localparam ISSUE_DEPTH = 8;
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
  localparam J_SEQ = J_ATOMIC + 1;
  localparam JOB_W = J_SEQ + JOB_SEQ_W;

  // parked piece record, value in the low bits
  localparam R_LENGTH = 64;
  localparam R_SOURCE = R_LENGTH + 13;
  localparam R_WSLOT = R_SOURCE + 13;
  localparam R_CSLOT = R_WSLOT + WW;
  localparam R_PID = R_CSLOT + CW;
  localparam R_ATOMIC = R_PID + `DN_RX_PID_W;
  localparam R_END = R_ATOMIC + 1;
  localparam R_FAIL = R_END + 1;
  localparam R_KIND = R_FAIL + 1;
  localparam R_SEQ = R_KIND + 2;
  localparam RECORD_W = R_SEQ + JOB_SEQ_W;

  // lkey check fields, lkey answer, issued piece
  localparam ASK_W = `DN_KEY_W + 64 + 13 + `DN_PD_W;
  localparam ANSWER_W = 3 + 22 + 64;
  localparam ISSUE_W = RECORD_W + 8 + 64;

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
  wire                 data_take = s_job_valid & s_job_ready;

  // Jobs are numbered as they are taken, for the markers. A job that waits
  // for its key holds the in-order count back while later jobs are taken,
  // so taking stops before the numbers in flight reach half their range.
  assign job_window  = ((jobs_taken_reg - jobs_released_reg) < JOB_WINDOW);
  assign s_job_ready = job_room & job_window;

  dn_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_job_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_job_valid & job_window),
      .s_ready(job_room),
      .s_data({
        jobs_taken_reg,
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
      .m_valid(job_valid),
      .m_ready(job_issue),
      .m_data(job_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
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

  wire                 body_valid;
  wire                 body_ready;
  wire [`DN_WQE_W-1:0] body_data;

  dn_fifo #(
      .WIDTH(`DN_WQE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_body_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_lwrd_rsp_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (s_lwrd_rsp_data),
      .m_valid(body_valid),
      .m_ready(body_ready),
      .m_data (body_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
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
  // Piece pool: one list per QP
  // ==========================================================================
  // Every piece waits in its QP's list from the walker to the writer. A
  // list's head goes once its lkey is answered, so a piece that waits for a
  // key or translation fill holds back only the pieces of its own QP.
  wire pool_init;
  wire pool_ready;
  wire [PW-1:0] push_entry;
  wire [POOL-1:0] heads;
  wire pool_rsp_valid;
  // a picked head is never missing, the bound checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire pool_rsp_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RECORD_W-1:0] pool_record;
  reg pick_valid_reg;
  reg [PW-1:0] pick_entry_reg;
  reg [CW-1:0] pick_key_reg;

  wire push = piece_valid & pool_ready;
  wire needs_key = (piece_kind == KIND_PIECE) & ~piece_fail;
  wire [RECORD_W-1:0] piece_record = {
    piece_seq,
    piece_kind,
    piece_fail,
    piece_end,
    piece_atomic,
    piece_pid,
    piece_cslot,
    piece_wslot,
    piece_source,
    piece_length,
    piece_value
  };

  assign piece_ready = pool_ready;

  dn_park #(
      .KEYS   (`DN_CSLOTS),
      .ENTRIES(POOL),
      .WIDTH  (RECORD_W)
  ) u_pool (
      .clk           (clk),
      .rst           (rst),
      .init_done     (pool_init),
      .s_valid       (piece_valid),
      .s_ready       (pool_ready),
      .s_key         (piece_cslot),
      .s_data        (piece_record),
      .s_entry       (push_entry),
      .head_valid    (pick_valid_reg),
      .head_key      (pick_key_reg),
      .head_rsp_valid(pool_rsp_valid),
      .head_rsp_empty(pool_rsp_empty),
      .head_rsp_data (pool_record),
      /* verilator lint_off PINCONNECTEMPTY */
      .head_rsp_entry(),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop_valid     (pick_valid_reg),
      .pop_key       (pick_key_reg),
      /* verilator lint_off PINCONNECTEMPTY */
      .free_count    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .head_flags    (heads)
  );

  // entry state
  reg [POOL-1:0] answered_reg;
  reg [CW-1:0] entry_key_reg[0:POOL-1];

  wire [2:0] answer_status = s_lkey_rsp_data[`DN_KRSP_STATUS];
  // tags are pool entries
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] answer_tag = s_lkey_rsp_data[`DN_KRSP_TAG];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PW-1:0] answer_entry = answer_tag[PW-1:0];
  wire answer_retry = s_lkey_rsp_valid & (answer_status == `DN_KS_RETRY);
  wire answer_done = s_lkey_rsp_valid & (answer_status != `DN_KS_RETRY);

  always @(posedge clk) begin
    if (rst) begin
      answered_reg <= {POOL{1'b0}};
    end else begin
      if (answer_done) begin
        answered_reg[answer_entry] <= 1'b1;
      end
      if (push) begin
        answered_reg[push_entry] <= ~needs_key;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      entry_key_reg[push_entry] <= piece_cslot;
    end
  end

  // ==========================================================================
  // lkey checks by pool entry
  // ==========================================================================
  // New checks go first and retried ones fill the gaps. An entry is in at
  // most one of the two queues, so neither fills.
  wire          new_valid;
  wire [PW-1:0] new_entry;
  wire          new_take;
  wire          retry_valid;
  wire [PW-1:0] retry_entry;
  wire          retry_take;

  dn_fifo #(
      .WIDTH(PW),
      .DEPTH(POOL)
  ) u_new_checks (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push & needs_key),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (push_entry),
      .m_valid(new_valid),
      .m_ready(new_take),
      .m_data (new_entry),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  dn_fifo #(
      .WIDTH(PW),
      .DEPTH(POOL)
  ) u_retry_checks (
      .clk    (clk),
      .rst    (rst),
      .s_valid(answer_retry),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (answer_entry),
      .m_valid(retry_valid),
      .m_ready(retry_take),
      .m_data (retry_entry),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // check fields, read back for the request and for each retry
  reg              ask_read_reg;
  reg  [   PW-1:0] ask_read_entry_reg;
  wire [      2:0] ask_count;
  wire [ASK_W-1:0] ask_fields;
  wire             ask_room = ({1'b0, ask_count} + {3'd0, ask_read_reg}) < ASKS_OUT;

  assign new_take   = new_valid & ask_room & ~rst;
  assign retry_take = retry_valid & ~new_valid & ask_room & ~rst;

  wire          ask_read = new_take | retry_take;
  wire [PW-1:0] ask_read_entry = new_valid ? new_entry : retry_entry;

  dn_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(ASK_W)
  ) u_check_fields (
      .clk    (clk),
      .wr_en  (push & needs_key),
      .wr_addr(push_entry),
      .wr_data({piece_lkey, piece_va, piece_length, piece_pd}),
      .rd_en  (ask_read),
      .rd_addr(ask_read_entry),
      .rd_data(ask_fields)
  );

  always @(posedge clk) begin
    if (rst) begin
      ask_read_reg <= 1'b0;
    end else begin
      ask_read_reg <= ask_read;
    end
    ask_read_entry_reg <= ask_read_entry;
  end

  wire                ask_valid;
  wire [PW+ASK_W-1:0] ask_out;

  dn_fifo #(
      .WIDTH(PW + ASK_W),
      .DEPTH(ASKS_OUT)
  ) u_check_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(ask_read_reg),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data ({ask_read_entry_reg, ask_fields}),
      .m_valid(ask_valid),
      .m_ready(m_lkey_ready),
      .m_data (ask_out),
      .count  (ask_count)
  );

  assign m_lkey_valid = ask_valid & ~rst;

  always @* begin
    m_lkey_data                  = {`DN_KREQ_W{1'b0}};
    m_lkey_data[`DN_KREQ_KEY]    = ask_out[ASK_W-1-:`DN_KEY_W];
    m_lkey_data[`DN_KREQ_VA]     = ask_out[`DN_PD_W+13+:64];
    m_lkey_data[`DN_KREQ_LEN]    = {19'd0, ask_out[`DN_PD_W+:13]};
    m_lkey_data[`DN_KREQ_ACCESS] = 4'd1 << `DN_ACC_LOCAL_WRITE;
    m_lkey_data[`DN_KREQ_PD]     = ask_out[`DN_PD_W-1:0];
    m_lkey_data[`DN_KREQ_TAG]    = {{(16 - PW) {1'b0}}, ask_out[ASK_W+:PW]};
    m_lkey_data[`DN_KREQ_REMOTE] = 1'b0;
  end

  // answers, read again when their piece leaves the pool
  wire [ANSWER_W-1:0] answer_q;

  dn_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(ANSWER_W)
  ) u_answers (
      .clk    (clk),
      .wr_en  (answer_done),
      .wr_addr(answer_entry),
      .wr_data({answer_status, s_lkey_rsp_data[`DN_KRSP_PAGE_LEFT], s_lkey_rsp_data[`DN_KRSP_PA]}),
      .rd_en  (pick_valid_reg),
      .rd_addr(pick_entry_reg),
      .rd_data(answer_q)
  );

  // ==========================================================================
  // Pick of list heads that are answered
  // ==========================================================================
  // A pick pops its list in the next cycle and reaches the issue queue three
  // cycles after the pick. Picks stop while the queue could not take every
  // one in flight.
  wire [3:0] issue_count;
  reg [1:0] picks_reg;
  wire pick_room = ({1'b0, issue_count} + {3'd0, picks_reg}) < ISSUE_DEPTH;
  wire [      POOL-1:0] pick_busy = pick_valid_reg ? ({{(POOL - 1) {1'b0}}, 1'b1} << pick_entry_reg) :
                                                     {POOL{1'b0}};
  wire [POOL-1:0] ready = heads & answered_reg & ~pick_busy;
  wire pick;
  wire [PW-1:0] pick_entry;

  dn_rr_arb #(
      .N(POOL)
  ) u_pick (
      .clk        (clk),
      .rst        (rst),
      .request    (ready & {POOL{pick_room & pool_init}}),
      .advance    (1'b1),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(pick_entry),
      .grant_valid(pick)
  );

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg <= 1'b0;
      picks_reg      <= 2'd0;
    end else begin
      pick_valid_reg <= pick;
      picks_reg      <= picks_reg + {1'b0, pick} - {1'b0, pool_rsp_valid};
    end
    pick_entry_reg <= pick_entry;
    pick_key_reg   <= entry_key_reg[pick_entry];
  end

  // answer read in the cycle of the pop, aligned with the pool's record
  reg [ANSWER_W-1:0] answer_2_reg;

  always @(posedge clk) begin
    answer_2_reg <= answer_q;
  end

  wire [ 2:0] got_status = answer_2_reg[ANSWER_W-1-:3];
  wire [21:0] got_left = answer_2_reg[64+:22];
  wire [63:0] got_pa = answer_2_reg[63:0];
  wire [12:0] got_length = pool_record[R_LENGTH+:13];
  wire        got_short = (got_left < {9'd0, got_length});
  reg  [ 7:0] got_outcome;

  always @* begin
    if (pool_record[R_FAIL]) begin
      got_outcome = `DN_CQS_LOC_LEN_ERR;
    end else if (pool_record[R_KIND+:2] != KIND_PIECE) begin
      got_outcome = `DN_CQS_SUCCESS;
    end else if (got_status == `DN_KS_HOST_ERR) begin
      got_outcome = `DN_CQS_FATAL_ERR;
    end else if (got_status != `DN_KS_OK || got_short) begin
      got_outcome = `DN_CQS_LOC_PROT_ERR;
    end else begin
      got_outcome = `DN_CQS_SUCCESS;
    end
  end

  // ==========================================================================
  // Issue queue
  // ==========================================================================
  wire               head_valid;
  wire               head_pop;
  wire [ISSUE_W-1:0] head_entry;

  dn_fifo #(
      .WIDTH(ISSUE_W),
      .DEPTH(ISSUE_DEPTH)
  ) u_issue_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(pool_rsp_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data ({got_outcome, got_pa, pool_record}),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head_entry),
      .count  (issue_count)
  );

  wire [63:0] head_value = head_entry[63:0];
  wire [12:0] head_length = head_entry[R_LENGTH+:13];
  wire [12:0] head_source = head_entry[R_SOURCE+:13];
  wire [WW-1:0] head_wslot = head_entry[R_WSLOT+:WW];
  wire [CW-1:0] head_cslot = head_entry[R_CSLOT+:CW];
  wire [`DN_RX_PID_W-1:0] head_pid = head_entry[R_PID+:`DN_RX_PID_W];
  wire head_atomic = head_entry[R_ATOMIC];
  wire head_ends_job = head_entry[R_END];
  wire [1:0] head_kind = head_entry[R_KIND+:2];
  wire [JOB_SEQ_W-1:0] head_seq = head_entry[R_SEQ+:JOB_SEQ_W];
  wire [63:0] head_pa = head_entry[RECORD_W+:64];
  wire [7:0] head_status = head_entry[RECORD_W+64+:8];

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

  // Row reads go to one RX buffer bank at most every other cycle. A read
  // wins its bank over the receive port's row write, and the first rows of
  // small responses all sit in the even bank, so back-to-back reads there
  // would hold the receive port while responses still arrive.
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
