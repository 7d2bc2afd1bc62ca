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
    input  wire [`DN_RX_PID_W-1:0] s_job_pid,
    input  wire [ `DN_CSLOT_W-1:0] s_job_cslot,
    input  wire [ `DN_WSLOT_W-1:0] s_job_wslot,
    input  wire [            31:0] s_job_offset,
    input  wire [            11:0] s_job_source,
    input  wire [            12:0] s_job_length,
    input  wire [    `DN_PD_W-1:0] s_job_pd,
    input  wire [            63:0] s_job_value,

    // markers of retired READs and atomics
    input  wire                    s_marker_valid,
    output wire                    s_marker_ready,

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
    output reg [ `DN_CSLOT_W-1:0] fail_cslot,
    output reg [ `DN_WSLOT_W-1:0] fail_wslot,
    output reg [             7:0] fail_status
);

  localparam CW = `DN_CSLOT_W;
  localparam WW = `DN_WSLOT_W;

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================
  localparam JOB_W = 1 + `DN_RX_PID_W + CW + WW + 32 + 12 + 13 + `DN_PD_W + 64;
  localparam QUEUE_DEPTH = 4;
  localparam RING = 16;
  localparam RW = 4;
  localparam SEQ_W = 4;
  localparam RELEASES = 8;
  localparam MARKERS = 32;
  localparam JOB_SEQ_W = 8;
  localparam TAG_W = CW + WW;

  localparam [1:0] KIND_PIECE = 2'd0;
  localparam [1:0] KIND_END = 2'd1;

  localparam [1:0] KEY_NEED = 2'd0;
  localparam [1:0] KEY_ASKED = 2'd1;
  localparam [1:0] KEY_ANSWERED = 2'd2;

  // ==========================================================================
  // Jobs, WQE body reads
  // ==========================================================================
  wire             job_valid;
  wire [JOB_W-1:0] job_data;
  wire             pending_room;
  wire             job_issue;
  wire [   WW-1:0] job_wslot;
  wire             data_take = s_job_valid & s_job_ready;

  dn_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_job_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_job_valid),
      .s_ready(s_job_ready),
      .s_data({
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
  assign job_issue = job_valid & pending_room & m_lwrd_ready & ~rst;

  assign job_wslot    = job_data[JOB_W-2-`DN_RX_PID_W-CW-:WW];
  assign m_lwrd_valid = job_valid & pending_room & ~rst;
  assign m_lwrd_data  = job_wslot;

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

  dn_rel_piece u_piece (
      .clk           (clk),
      .rst           (rst),
      .s_job_valid   (pending_valid),
      .s_job_ready   (pending_ready),
      .s_job_atomic  (pending_data[JOB_W-1]),
      .s_job_pid     (pending_data[JOB_W-2-:`DN_RX_PID_W]),
      .s_job_cslot   (pending_data[JOB_W-2-`DN_RX_PID_W-:CW]),
      .s_job_wslot   (pending_data[JOB_W-2-`DN_RX_PID_W-CW-:WW]),
      .s_job_offset  (pending_data[`DN_PD_W+64+25+:32]),
      .s_job_source  (pending_data[`DN_PD_W+64+13+:12]),
      .s_job_length  (pending_data[`DN_PD_W+64+:13]),
      .s_job_pd      (pending_data[64+:`DN_PD_W]),
      .s_job_value   (pending_data[63:0]),
      .s_body_valid  (body_valid),
      .s_body_ready  (body_ready),
      .s_body_data   (body_data),
      .m_piece_valid (piece_valid),
      .m_piece_ready (piece_ready),
      .m_piece_kind  (piece_kind),
      .m_piece_fail  (piece_fail),
      .m_piece_end   (piece_end),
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
  // Piece ring: lkey answers by tag, writes in order
  // ==========================================================================
  reg  [            RW:0] head_reg;
  reg  [            RW:0] tail_reg;
  reg  [             1:0] kind_reg                            [0:RING-1];
  reg                     end_reg                             [0:RING-1];
  reg                     atomic_reg                          [0:RING-1];
  reg  [`DN_RX_PID_W-1:0] pid_reg                             [0:RING-1];
  reg  [          CW-1:0] cslot_reg                           [0:RING-1];
  reg  [          WW-1:0] wslot_reg                           [0:RING-1];
  reg  [            12:0] source_reg                          [0:RING-1];
  reg  [            12:0] length_reg                          [0:RING-1];
  reg  [            63:0] va_reg                              [0:RING-1];
  reg  [   `DN_KEY_W-1:0] lkey_reg                            [0:RING-1];
  reg  [    `DN_PD_W-1:0] pd_reg                              [0:RING-1];
  reg  [            63:0] value_reg                           [0:RING-1];
  reg  [            63:0] pa_reg                              [0:RING-1];
  reg  [             1:0] key_reg                             [0:RING-1];
  reg  [             7:0] status_reg                          [0:RING-1];

  wire [            RW:0] used = tail_reg - head_reg;
  wire                    ring_room = (used != RING);
  wire [          RW-1:0] head = head_reg[RW-1:0];
  wire [          RW-1:0] tail = tail_reg[RW-1:0];
  wire                    ring_push = piece_valid & ring_room;
  wire                    ring_pop;

  assign piece_ready = ring_room;

  // oldest entry still waiting for its lkey request
  reg              ask_valid;
  reg     [RW-1:0] ask_index;
  reg     [RW-1:0] probe;
  reg              ask_held_reg;
  reg     [RW-1:0] ask_held_index_reg;
  integer          step;

  // A request that waits keeps its entry, because a retry answer can put an
  // older entry back in line while the cache is not ready.
  always @* begin
    ask_valid = 1'b0;
    ask_index = head;
    for (step = RING - 1; step >= 0; step = step - 1) begin
      probe = head + step[RW-1:0];
      if ((step < used) && kind_reg[probe] == KIND_PIECE && key_reg[probe] == KEY_NEED) begin
        ask_valid = 1'b1;
        ask_index = probe;
      end
    end
    if (ask_held_reg) begin
      ask_valid = 1'b1;
      ask_index = ask_held_index_reg;
    end
  end

  assign m_lkey_valid = ask_valid & ~rst;
  wire ask_fire = m_lkey_valid & m_lkey_ready;

  always @(posedge clk) begin
    if (rst) begin
      ask_held_reg <= 1'b0;
    end else begin
      ask_held_reg <= m_lkey_valid & ~m_lkey_ready;
    end
    ask_held_index_reg <= ask_index;
  end

  always @* begin
    m_lkey_data                  = {`DN_KREQ_W{1'b0}};
    m_lkey_data[`DN_KREQ_KEY]    = lkey_reg[ask_index];
    m_lkey_data[`DN_KREQ_VA]     = va_reg[ask_index];
    m_lkey_data[`DN_KREQ_LEN]    = {19'd0, length_reg[ask_index]};
    m_lkey_data[`DN_KREQ_ACCESS] = 4'd1 << `DN_ACC_LOCAL_WRITE;
    m_lkey_data[`DN_KREQ_PD]     = pd_reg[ask_index];
    m_lkey_data[`DN_KREQ_TAG]    = {12'd0, ask_index};
    m_lkey_data[`DN_KREQ_REMOTE] = 1'b0;
  end

  // lkey answers
  wire [   2:0] answer_status = s_lkey_rsp_data[`DN_KRSP_STATUS];
  // tags are ring indices
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  15:0] answer_tag = s_lkey_rsp_data[`DN_KRSP_TAG];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RW-1:0] answer_index = answer_tag[RW-1:0];
  wire [  21:0] answer_left = s_lkey_rsp_data[`DN_KRSP_PAGE_LEFT];
  wire          answer_short = (answer_left < {9'd0, length_reg[answer_index]});

  always @(posedge clk) begin
    if (ring_push) begin
      kind_reg[tail]   <= piece_kind;
      end_reg[tail]    <= piece_end;
      atomic_reg[tail] <= piece_atomic;
      pid_reg[tail]    <= piece_pid;
      cslot_reg[tail]  <= piece_cslot;
      wslot_reg[tail]  <= piece_wslot;
      source_reg[tail] <= piece_source;
      length_reg[tail] <= piece_length;
      va_reg[tail]     <= piece_va;
      lkey_reg[tail]   <= piece_lkey;
      pd_reg[tail]     <= piece_pd;
      value_reg[tail]  <= piece_value;
      key_reg[tail]    <= piece_fail ? KEY_ANSWERED : KEY_NEED;
      status_reg[tail] <= piece_fail ? `DN_CQS_LOC_LEN_ERR : `DN_CQS_SUCCESS;
    end
    if (ask_fire) begin
      key_reg[ask_index] <= KEY_ASKED;
    end
    if (s_lkey_rsp_valid) begin
      if (answer_status == `DN_KS_RETRY) begin
        key_reg[answer_index] <= KEY_NEED;
      end else begin
        key_reg[answer_index] <= KEY_ANSWERED;
        pa_reg[answer_index]  <= s_lkey_rsp_data[`DN_KRSP_PA];
        if (answer_status == `DN_KS_HOST_ERR) begin
          status_reg[answer_index] <= `DN_CQS_FATAL_ERR;
        end else if (answer_status != `DN_KS_OK || answer_short) begin
          status_reg[answer_index] <= `DN_CQS_LOC_PROT_ERR;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg <= {(RW + 1) {1'b0}};
      tail_reg <= {(RW + 1) {1'b0}};
    end else begin
      if (ring_push) begin
        tail_reg <= tail_reg + {{RW{1'b0}}, 1'b1};
      end
      if (ring_pop) begin
        head_reg <= head_reg + {{RW{1'b0}}, 1'b1};
      end
    end
  end

  // ==========================================================================
  // Head of the ring
  // ==========================================================================
  // Pieces go to the row writer while earlier ones are still being written.
  // A packet's release waits in the release queue, tagged with the count of
  // pieces loaded before it, until those pieces are done.
  wire             row_ready;
  wire             row_done;
  wire             atomic_busy;
  wire             row_beat_valid;
  wire             atomic_step;
  wire             release_room;
  reg  [SEQ_W-1:0] loaded_reg;
  reg  [SEQ_W-1:0] done_reg;
  wire             row_idle = (loaded_reg == done_reg);
  wire             write_error = s_relwr_rsp_valid & s_relwr_rsp_data[`DN_WRDONE_ERR];
  wire             head_valid = (used != {(RW + 1) {1'b0}});
  wire [      1:0] head_kind = kind_reg[head];
  wire             head_ends_job = end_reg[head];
  wire             head_answered = (key_reg[head] == KEY_ANSWERED);
  wire             head_failed = (status_reg[head] != `DN_CQS_SUCCESS);
  wire             head_piece = head_valid & (head_kind == KIND_PIECE) & head_answered;
  wire             head_room = ~head_ends_job | release_room;
  wire             writer_free = atomic_reg[head] ? row_idle & ~atomic_busy :
                                 row_ready & ~atomic_busy;

  wire             fail_take = head_piece & head_failed & head_room & ~write_error;
  wire             write_take = head_piece & ~head_failed & head_room & writer_free;
  wire             end_take = head_valid & (head_kind == KIND_END) & release_room;

  assign ring_pop = fail_take | write_take | end_take;

  wire row_load = write_take & ~atomic_reg[head];
  wire atomic_load = write_take & atomic_reg[head];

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
  wire [       SEQ_W-1:0] release_seq;
  wire [       SEQ_W-1:0] release_behind = done_reg - release_seq;
  wire                    release_pop = release_valid & ~release_behind[SEQ_W-1];

  dn_fifo #(
      .WIDTH(`DN_RX_PID_W + SEQ_W),
      .DEPTH(RELEASES)
  ) u_release_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(release_push),
      .s_ready(release_room),
      .s_data ({pid_reg[head], loaded_reg + {{(SEQ_W - 1) {1'b0}}, row_load}}),
      .m_valid(release_valid),
      .m_ready(release_pop),
      .m_data ({release_pid, release_seq}),
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Markers skip the pieces. Each waits in its own queue, tagged with the
  // count of data jobs taken before it, until that many jobs have released
  // their packets.
  reg  [JOB_SEQ_W-1:0] jobs_taken_reg;
  reg  [JOB_SEQ_W-1:0] jobs_released_reg;
  wire                 marker_valid;
  wire [JOB_SEQ_W-1:0] marker_seq;
  wire [JOB_SEQ_W-1:0] marker_behind = jobs_released_reg - marker_seq;
  wire                 marker_pop = marker_valid & ~marker_behind[JOB_SEQ_W-1] & ~atomic_busy;

  always @(posedge clk) begin
    if (rst) begin
      jobs_taken_reg    <= {JOB_SEQ_W{1'b0}};
      jobs_released_reg <= {JOB_SEQ_W{1'b0}};
    end else begin
      jobs_taken_reg    <= jobs_taken_reg + {{(JOB_SEQ_W - 1) {1'b0}}, data_take};
      jobs_released_reg <= jobs_released_reg + {{(JOB_SEQ_W - 1) {1'b0}}, release_pop};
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
      atomic_user_reg <= {cslot_reg[head], wslot_reg[head]};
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
      fail_cslot  <= cslot_reg[head];
      fail_wslot  <= wslot_reg[head];
      fail_status <= status_reg[head];
    end
  end

  // ==========================================================================
  // Writers: RX rows, atomic original value
  // ==========================================================================
  wire                    row_beat_ready;
  wire [`DN_WRBEAT_W-1:0] row_beat;
  wire [       TAG_W-1:0] row_beat_user;

  dn_resp_beats #(
      .TAG_W(TAG_W)
  ) u_row_write (
      .clk                  (clk),
      .rst                  (rst),
      .s_piece_valid        (row_load),
      .s_piece_ready        (row_ready),
      .s_piece_tag          ({cslot_reg[head], wslot_reg[head]}),
      .s_piece_pid          (pid_reg[head]),
      .s_piece_source       (source_reg[head]),
      .s_piece_address      (pa_reg[head]),
      .s_piece_length       (length_reg[head]),
      .done_valid           (row_done),
      /* verilator lint_off PINCONNECTEMPTY */
      .done_tag             (),
      /* verilator lint_on PINCONNECTEMPTY */
      .m_rxrd_resp_valid    (m_rxrd_rel_valid),
      .m_rxrd_resp_ready    (m_rxrd_rel_ready),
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

  wire [            63:0] head_value = value_reg[head];
  wire [             2:0] head_skip = source_reg[head][2:0];
  wire [            63:0] head_bytes = head_value >> {head_skip, 3'd0};
  wire [             7:0] head_mask = (8'd1 << length_reg[head][3:0]) - 8'd1;
  wire [             6:0] head_lane = pa_reg[head][6:0];
  wire [             7:0] head_end = {1'b0, head_lane} + {4'd0, length_reg[head][3:0]};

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
      atomic_address_reg <= {pa_reg[head][63:7], 7'd0};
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
