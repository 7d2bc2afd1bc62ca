// ----------------------------------------------------------------------------
// dn_sched_qp.v
// Per-slot send state, WQE lists and staging rings
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_qp #(
    parameter CSLOTS = `DN_CSLOTS
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // fetched WQEs
    input  wire                  s_wqev_valid,
    output wire                  s_wqev_ready,
    input  wire [`DN_WQEV_W-1:0] s_wqev_data,

    // reliability commands
    input  wire                  s_rcmd_valid,
    output wire                  s_rcmd_ready,
    // The slot names the QP, so the QPN of a command is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_RCMD_W-1:0] s_rcmd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // QP errors
    input  wire                   s_qperr_valid,
    input  wire [`DN_QPERR_W-1:0] s_qperr_data,
    output wire                   qperr_room,

    // dynamic context fields
    input  wire                     s_dynfill_valid,
    input  wire [`DN_DYNFILL_W-1:0] s_dynfill_data,
    input  wire                     s_dyngather_valid,
    input  wire [  `DN_CSLOT_W-1:0] s_dyngather_data,
    output wire [            511:0] m_gather_data,

    // WQE slots freed
    output wire                   m_wfree_valid,
    input  wire                   m_wfree_ready,
    output wire [`DN_WFREE_W-1:0] m_wfree_data,

    // state operations from the staging engine
    input  wire                   op_valid,
    output wire                   op_ready,
    input  wire [  `DN_SOP_W-1:0] op_kind,
    input  wire [`DN_CSLOT_W-1:0] op_cslot,
    input  wire [`DN_WSLOT_W-1:0] op_wslot,
    input  wire [            7:0] op_gen,
    input  wire [           31:0] op_offset,
    input  wire [  `DN_PSN_W-1:0] op_psn,
    input  wire                   op_done,
    input  wire                   op_packet,
    input  wire                   op_release,
    input  wire                   op_set_error,
    input  wire                   op_rd_inc,
    input  wire [            7:0] op_ack_count,
    input  wire                   op_first_write,
    input  wire                   op_front,
    input  wire [  `DN_PSN_W-1:0] op_last_psn,
    input  wire [`DN_SCONN_W-1:0] op_conn,
    output reg                    rsp_valid,
    output reg                    rsp_ok,
    output reg  [   `DN_SQ_W-1:0] rsp_qp,
    output reg  [   `DN_SW_W-1:0] rsp_info,
    output reg  [   `DN_SP_W-1:0] rsp_first,

    // staging rings, one per request class
    output wire [            `DN_NUM_CLASS-1:0] ring_valid,
    output wire [`DN_NUM_CLASS*`DN_CSLOT_W-1:0] ring_head,
    output wire [            `DN_NUM_CLASS-1:0] ring_wake,
    input  wire                                 ring_pop,
    input  wire [                          2:0] ring_pop_class,
    input  wire [            `DN_NUM_CLASS-1:0] class_room,

    // packet uses of a WQE slot ended
    input wire                   use_dec_valid,
    input wire [`DN_WSLOT_W-1:0] use_dec_wslot,

    // packet table commands
    output wire                   disc_valid,
    output wire [`DN_CSLOT_W-1:0] disc_cslot,
    output wire                   disc_kind,
    output wire [  `DN_PSN_W-1:0] disc_psn,
    output wire                   pause_valid,
    output wire [`DN_CSLOT_W-1:0] pause_cslot,
    output wire                   pause_set,

    // slots whose QP has WQEs still to send
    output reg  [CSLOTS-1:0] sending
);

  function integer clog2;
    input integer value;
    begin
      clog2 = 1;
      while ((1 << clog2) < value) begin
        clog2 = clog2 + 1;
      end
    end
  endfunction

  localparam SLOT_AW = clog2(CSLOTS);
  localparam WSLOT_W = `DN_WSLOT_W;
  localparam CSLOT_W = `DN_CSLOT_W;

  // The per-slot records are split into banks by the low slot bits, and each
  // of the three lanes below takes one operation a cycle on any bank that
  // the other lanes leave free.
  localparam BANKS = 4;
  localparam BANK_W = 2;
  localparam ROWS = CSLOTS / BANKS;
  localparam ROW_AW = SLOT_AW - BANK_W;

  // ==========================================================================
  // Initialization walk
  // ==========================================================================
  reg              init_busy_reg;
  reg [ROW_AW-1:0] init_addr_reg;
  reg              init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_busy_reg <= 1'b1;
      init_addr_reg <= {ROW_AW{1'b0}};
      init_done_reg <= 1'b0;
    end else if (init_busy_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == ROWS[ROW_AW-1:0] - 1'b1) begin
        init_busy_reg <= 1'b0;
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // ==========================================================================
  // Notices
  // ==========================================================================
  // The fill queue never fills, which the bound checker asserts on its ready.
  // The completion engine sends a QP error only while the error queue has
  // room, because the command lane may take longer than the notice spacing.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     fill_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     fill_valid;
  wire [`DN_DYNFILL_W-1:0] fill_data;
  wire                     fill_take;
  wire                     qperr_valid;
  // The slot names the QP, so the QPN of an error is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  `DN_QPERR_W-1:0] qperr_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     qperr_take;

  dn_fifo #(
      .WIDTH(`DN_DYNFILL_W),
      .DEPTH(2)
  ) u_fill_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_dynfill_valid),
      .s_ready(fill_ready),
      .s_data (s_dynfill_data),
      .m_valid(fill_valid),
      .m_ready(fill_take),
      .m_data (fill_data),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  dn_fifo #(
      .WIDTH(`DN_QPERR_W),
      .DEPTH(2)
  ) u_qperr_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_qperr_valid),
      .s_ready(qperr_room),
      .s_data (s_qperr_data),
      .m_valid(qperr_valid),
      .m_ready(qperr_take),
      .m_data (qperr_data),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // ==========================================================================
  // Lane requests
  // ==========================================================================
  // The engine lane takes the staging engine's operations, the command lane
  // fills, QP errors and reliability commands, and the arrival lane new WQEs.
  reg                  r_valid;
  reg  [`DN_SOP_W-1:0] r_kind;
  reg  [  CSLOT_W-1:0] r_cslot;
  reg  [  WSLOT_W-1:0] r_wslot;
  reg                  r_fill;
  reg                  r_qperr;
  reg                  r_rcmd;
  reg                  r_purge;

  // A dropped WQE or a refetch may queue a notice on wfree, so it waits for
  // room there.
  wire notice_space;
  wire rcmd_drop = s_rcmd_data[`DN_RCMD_DROP] &&
                   (s_rcmd_data[`DN_RCMD_KIND] == `DN_RCMDK_RETIRE);
  wire rcmd_refetch = s_rcmd_data[`DN_RCMD_KIND] == `DN_RCMDK_REFETCH;
  wire rcmd_notice = rcmd_drop || rcmd_refetch;

  // Purge after a release
  // WQEs that had not started when their QP was released have no range in
  // reliability, so its drops do not reach them. The first drop walks the
  // list from the current WQE to the tail, one WQE every two cycles, and
  // retires those whose first packet was never staged. Their refetch brings
  // them back, and reliability drops the others.
  reg               purge_valid_reg;
  reg [CSLOT_W-1:0] purge_cslot_reg;
  reg [WSLOT_W-1:0] purge_slot_reg;
  reg               r1_purge_reg;
  reg               r1_purge_busy_reg;
  wire              purge_ready = purge_valid_reg && !r1_purge_busy_reg;

  always @(*) begin
    r_valid = 1'b0;
    r_kind  = `DN_SOP_FILL;
    r_cslot = {CSLOT_W{1'b0}};
    r_wslot = {WSLOT_W{1'b0}};
    r_fill  = 1'b0;
    r_qperr = 1'b0;
    r_rcmd  = 1'b0;
    r_purge = 1'b0;
    if (fill_valid) begin
      r_valid = 1'b1;
      r_fill  = 1'b1;
      r_cslot = fill_data[`DN_DYNFILL_CSLOT];
    end else if (qperr_valid) begin
      r_valid = 1'b1;
      r_qperr = 1'b1;
      r_kind  = `DN_SOP_QPERR;
      r_cslot = qperr_data[`DN_QPERR_CSLOT];
    end else if (purge_ready) begin
      r_valid = 1'b1;
      r_purge = 1'b1;
      r_kind  = `DN_SOP_RETIRE;
      r_cslot = purge_cslot_reg;
      r_wslot = purge_slot_reg;
    end else if (s_rcmd_valid && (!rcmd_notice || (notice_space && !purge_valid_reg))) begin
      r_valid = 1'b1;
      r_rcmd  = 1'b1;
      r_cslot = s_rcmd_data[`DN_RCMD_CSLOT];
      r_wslot = s_rcmd_data[`DN_RCMD_WSLOT];
      case (s_rcmd_data[`DN_RCMD_KIND])
        `DN_RCMDK_REWIND:      r_kind = `DN_SOP_REWIND;
        `DN_RCMDK_ACK_ADVANCE: r_kind = `DN_SOP_ACK_ADVANCE;
        `DN_RCMDK_RETIRE:      r_kind = `DN_SOP_RETIRE;
        `DN_RCMDK_PAUSE:       r_kind = `DN_SOP_PAUSE;
        `DN_RCMDK_RESUME:      r_kind = `DN_SOP_RESUME;
        `DN_RCMDK_REFETCH:     r_kind = `DN_SOP_RETIRE;
        default:               r_kind = `DN_SOP_CREDIT;
      endcase
    end
  end

  wire [CSLOT_W-1:0] w_cslot = s_wqev_data[`DN_WQEV_CSLOT];
  wire [WSLOT_W-1:0] w_wslot = s_wqev_data[`DN_WQEV_WSLOT];

  // banks and rows
  wire [ BANK_W-1:0] r_bank = r_cslot[BANK_W-1:0];
  wire [ BANK_W-1:0] e_bank = op_cslot[BANK_W-1:0];
  wire [ BANK_W-1:0] w_bank = w_cslot[BANK_W-1:0];
  wire [ BANK_W-1:0] gather_bank = s_dyngather_data[BANK_W-1:0];
  wire [ ROW_AW-1:0] r_row = r_cslot[SLOT_AW-1:BANK_W];
  wire [ ROW_AW-1:0] e_row = op_cslot[SLOT_AW-1:BANK_W];
  wire [ ROW_AW-1:0] w_row = w_cslot[SLOT_AW-1:BANK_W];
  wire [ ROW_AW-1:0] gather_row = s_dyngather_data[SLOT_AW-1:BANK_W];

  // ==========================================================================
  // Lane registers
  // ==========================================================================
  reg                  r1_valid_reg;
  reg  [`DN_SOP_W-1:0] r1_kind_reg;
  reg  [  CSLOT_W-1:0] r1_cslot_reg;
  reg  [  WSLOT_W-1:0] r1_wslot_reg;
  reg                  e1_valid_reg;
  reg  [`DN_SOP_W-1:0] e1_kind_reg;
  reg  [  CSLOT_W-1:0] e1_cslot_reg;
  reg  [  WSLOT_W-1:0] e1_wslot_reg;
  reg                  w1_valid_reg;
  reg  [  CSLOT_W-1:0] w1_cslot_reg;
  reg  [  WSLOT_W-1:0] w1_wslot_reg;

  // ==========================================================================
  // Hazards
  // ==========================================================================
  // Records are forwarded from the lanes ahead, so an operation waits only
  // on the WQE tables. A new WQE links the old tail of its own QP, and a
  // commit writes the range of its own slot. Links and slot records are read
  // only by their own QP, so other QPs pass.
  function reads_next;
    input [`DN_SOP_W-1:0] kind;
    begin
      reads_next = (kind == `DN_SOP_COMMIT) || (kind == `DN_SOP_REWIND) ||
                   (kind == `DN_SOP_ACK_ADVANCE) || (kind == `DN_SOP_RETIRE);
    end
  endfunction

  function reads_slot;
    input [`DN_SOP_W-1:0] kind;
    begin
      reads_slot = (kind == `DN_SOP_LOAD_WQE) || (kind == `DN_SOP_COMMIT) ||
                   (kind == `DN_SOP_REWIND) || (kind == `DN_SOP_ACK_ADVANCE) ||
                   (kind == `DN_SOP_RETIRE);
    end
  endfunction

  wire e1_range_write = e1_valid_reg && (e1_kind_reg == `DN_SOP_COMMIT);

  wire r_hazard = (reads_next(r_kind) && w1_valid_reg && (w1_cslot_reg == r_cslot)) ||
                  (reads_slot(r_kind) &&
                   ((e1_range_write && (e1_wslot_reg == r_wslot)) ||
                    (w1_valid_reg && (w1_wslot_reg == r_wslot))));
  wire e_hazard = (reads_next(op_kind) && w1_valid_reg && (w1_cslot_reg == op_cslot)) ||
                  (reads_slot(op_kind) &&
                   ((e1_range_write && (e1_wslot_reg == op_wslot)) ||
                    (w1_valid_reg && (w1_wslot_reg == op_wslot))));

  // ==========================================================================
  // Grants
  // ==========================================================================
  // One operation a bank, fills first and then the engine lane, which
  // carries half of a packet's operations. A fill writes its fields
  // without reading the slot, so it needs neither the read port nor the
  // hazard check and is taken in every cycle after initialization. The
  // context cache cannot hold a fill, and this keeps the queue at one entry
  // at most (the checker asserts that it never refuses). Gathers have a fixed
  // latency, so they take their bank's read port first.
  wire push_room;
  wire fill_grant = init_done_reg && r_fill;
  wire e_grant = init_done_reg && op_valid && !e_hazard && push_room &&
                 !(s_dyngather_valid && (gather_bank == e_bank)) && !(fill_grant && (r_bank == e_bank));
  wire r_grant = fill_grant ||
                 (init_done_reg && r_valid && !r_hazard && push_room &&
                  !(s_dyngather_valid && (gather_bank == r_bank)) && !(e_grant && (e_bank == r_bank)));
  wire w_grant = init_done_reg && s_wqev_valid && push_room &&
                 !(s_dyngather_valid && (gather_bank == w_bank)) && !(r_grant && (r_bank == w_bank)) &&
                 !(e_grant && (e_bank == w_bank));

  assign fill_take    = r_grant && r_fill;
  assign qperr_take   = r_grant && r_qperr;
  assign s_rcmd_ready = r_grant && r_rcmd;
  assign op_ready     = e_grant;
  assign s_wqev_ready = w_grant;

  // ==========================================================================
  // Operation registers
  // ==========================================================================
  reg [  `DN_PSN_W-1:0] r1_psn_reg;
  reg                   r1_drop_reg;
  reg                   r1_refetch_reg;
  reg                   r1_fail_reg;
  reg                   r1_rgen_reg;
  reg [           15:0] r1_index_reg;
  // Only the scheduler's own dynamic fields are read from a fill.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [          511:0] r1_fill_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [            7:0] e1_gen_reg;
  reg [           31:0] e1_offset_reg;
  reg [  `DN_PSN_W-1:0] e1_psn_reg;
  reg                   e1_done_reg;
  reg                   e1_packet_reg;
  reg                   e1_release_reg;
  reg                   e1_set_error_reg;
  reg                   e1_rd_inc_reg;
  reg [            7:0] e1_ack_count_reg;
  reg                   e1_first_write_reg;
  reg                   e1_front_reg;
  reg [  `DN_PSN_W-1:0] e1_last_psn_reg;
  reg [`DN_SCONN_W-1:0] e1_conn_reg;
  // Records keep every field, and each operation reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ `DN_WQEV_W-1:0] w1_wqev_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
      e1_valid_reg <= 1'b0;
      w1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= r_grant;
      e1_valid_reg <= e_grant;
      w1_valid_reg <= w_grant;
    end
  end

  always @(posedge clk) begin
    if (r_grant) begin
      r1_kind_reg  <= r_kind;
      r1_cslot_reg <= r_cslot;
      r1_wslot_reg <= r_wslot;
      r1_psn_reg   <= s_rcmd_data[`DN_RCMD_PSN];
      r1_drop_reg    <= r_rcmd && rcmd_drop;
      r1_refetch_reg <= r_rcmd && rcmd_refetch;
      r1_purge_reg   <= r_purge;
      r1_fail_reg    <= s_rcmd_data[`DN_RCMD_FAIL];
      r1_rgen_reg    <= s_rcmd_data[`DN_RCMD_RGEN];
      r1_index_reg   <= s_rcmd_data[`DN_RCMD_INDEX];
      r1_fill_reg  <= fill_data[`DN_DYNFILL_DATA];
    end
    if (e_grant) begin
      e1_kind_reg        <= op_kind;
      e1_cslot_reg       <= op_cslot;
      e1_wslot_reg       <= op_wslot;
      e1_gen_reg         <= op_gen;
      e1_offset_reg      <= op_offset;
      e1_psn_reg         <= op_psn;
      e1_done_reg        <= op_done;
      e1_packet_reg      <= op_packet;
      e1_release_reg     <= op_release;
      e1_set_error_reg   <= op_set_error;
      e1_rd_inc_reg      <= op_rd_inc;
      e1_ack_count_reg   <= op_ack_count;
      e1_first_write_reg <= op_first_write;
      e1_front_reg       <= op_front;
      e1_last_psn_reg    <= op_last_psn;
      e1_conn_reg        <= op_conn;
    end
    if (w_grant) begin
      w1_cslot_reg <= w_cslot;
      w1_wslot_reg <= w_wslot;
      w1_wqev_reg  <= s_wqev_data;
    end
  end

  // ==========================================================================
  // State banks
  // ==========================================================================
  wire [`DN_SQ_W-1:0] r_qp_next;
  wire                r_qp_write;
  wire [`DN_SQ_W-1:0] e_qp_next;
  wire                e_qp_write;
  wire [`DN_SQ_W-1:0] w_qp_next;
  wire                w_qp_write;
  wire [`DN_SQ_W-1:0] r_qp;
  wire [`DN_SQ_W-1:0] e_qp;
  wire [`DN_SQ_W-1:0] w_qp;
  wire [`DN_SQ_W-1:0] gather_bank_qp;

  wire                r1_write = r1_valid_reg && r_qp_write;
  wire                e1_write = e1_valid_reg && e_qp_write;
  wire                w1_write = w1_valid_reg && w_qp_write;

  dn_sched_qp_banks #(
      .BANKS (BANKS),
      .BANK_W(BANK_W),
      .ROWS  (ROWS),
      .ROW_AW(ROW_AW)
  ) u_banks (
      .clk         (clk),
      .rst         (rst),
      .init_busy   (init_busy_reg),
      .init_addr   (init_addr_reg),
      .gather_valid(s_dyngather_valid),
      .gather_slot (s_dyngather_data),
      .gather_bank (gather_bank),
      .gather_row  (gather_row),
      .gather_qp   (gather_bank_qp),
      .r_grant     (r_grant),
      .r_fill      (r_fill),
      .r_cslot     (r_cslot),
      .r_bank      (r_bank),
      .r_row       (r_row),
      .e_grant     (e_grant),
      .e_cslot     (op_cslot),
      .e_bank      (e_bank),
      .e_row       (e_row),
      .w_grant     (w_grant),
      .w_cslot     (w_cslot),
      .w_bank      (w_bank),
      .w_row       (w_row),
      .r1_write    (r1_write),
      .r1_cslot    (r1_cslot_reg),
      .r_qp_next   (r_qp_next),
      .e1_write    (e1_write),
      .e1_cslot    (e1_cslot_reg),
      .e_qp_next   (e_qp_next),
      .w1_write    (w1_write),
      .w1_cslot    (w1_cslot_reg),
      .w_qp_next   (w_qp_next),
      .r_qp        (r_qp),
      .e_qp        (e_qp),
      .w_qp        (w_qp)
  );

  // ==========================================================================
  // WQE tables
  // ==========================================================================
  wire                e_first_write;
  // The valid bit of a written range is always set, and it is kept in flops.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_SP_W-1:0] e_first_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                w_next_write;
  wire [ WSLOT_W-1:0] w_next_addr;
  wire [`DN_SW_W-1:0] info_rd_data;
  wire [`DN_SP_W-1:0] e_first_rec;
  wire [`DN_SP_W-1:0] r_first_rec;
  wire [`DN_SN_W-1:0] e_next_rec;
  wire [`DN_SN_W-1:0] r_next_rec;

  dn_sched_qp_tables u_tables (
      .clk         (clk),
      .rst         (rst),
      .arrive_valid(w1_valid_reg),
      .arrive_wslot(w1_wslot_reg),
      .arrive_info ({
        w1_wqev_reg[`DN_WQEV_FLUSHED],
        w1_wqev_reg[`DN_WQEV_FLAGS],
        w1_wqev_reg[`DN_WQEV_OP],
        w1_wqev_reg[`DN_WQEV_INDEX],
        w1_wqev_reg[`DN_WQEV_QPN]
      }),
      .link_valid  (w1_valid_reg && w_next_write),
      .link_wslot  (w_next_addr),
      .range_valid (e1_valid_reg && e_first_write),
      .range_wslot (e1_wslot_reg),
      .range_data  (e_first_data[`DN_SP_W-2:0]),
      .e_rd_en     (e_grant),
      .e_rd_wslot  (op_wslot),
      .e_wslot     (e1_wslot_reg),
      .e_info      (info_rd_data),
      .e_first_rec (e_first_rec),
      .e_next_rec  (e_next_rec),
      .r_rd_en     (r_grant),
      .r_rd_wslot  (r_wslot),
      .r_wslot     (r1_wslot_reg),
      .r_first_rec (r_first_rec),
      .r_next_rec  (r_next_rec)
  );

  // ==========================================================================
  // Operation results
  // ==========================================================================
  wire e_push;
  wire e_ok;
  wire e_use_inc;
  wire e_use_dec;
  wire r_push;
  wire r_retire;
  wire r_park;
  wire r_unpark;
  wire w_stale;
  wire w_push;

  dn_sched_qp_lanes u_lanes (
      .e1_valid      (e1_valid_reg),
      .e1_kind       (e1_kind_reg),
      .e1_cslot      (e1_cslot_reg),
      .e1_wslot      (e1_wslot_reg),
      .e1_gen        (e1_gen_reg),
      .e1_offset     (e1_offset_reg),
      .e1_psn        (e1_psn_reg),
      .e1_done       (e1_done_reg),
      .e1_packet     (e1_packet_reg),
      .e1_release    (e1_release_reg),
      .e1_set_error  (e1_set_error_reg),
      .e1_rd_inc     (e1_rd_inc_reg),
      .e1_ack_count  (e1_ack_count_reg),
      .e1_first_write(e1_first_write_reg),
      .e1_last_psn   (e1_last_psn_reg),
      .e1_conn       (e1_conn_reg),
      .e_sq_index    (info_rd_data[`DN_SW_INDEX]),
      .e_qp          (e_qp),
      .e_first_rec   (e_first_rec),
      .e_next_rec    (e_next_rec),
      .e_qp_next     (e_qp_next),
      .e_qp_write    (e_qp_write),
      .e_push        (e_push),
      .e_ok          (e_ok),
      .e_first_write (e_first_write),
      .e_first_data  (e_first_data),
      .e_use_inc     (e_use_inc),
      .e_use_dec     (e_use_dec),
      .r1_valid      (r1_valid_reg),
      .r1_kind       (r1_kind_reg),
      .r1_cslot      (r1_cslot_reg),
      .r1_wslot      (r1_wslot_reg),
      .r1_psn        (r1_psn_reg),
      .r1_fill       (r1_fill_reg),
      .r1_drop       (r1_drop_reg),
      .r1_purge      (r1_purge_reg),
      .r1_refetch    (r1_refetch_reg),
      .r1_fail       (r1_fail_reg),
      .r1_rgen       (r1_rgen_reg),
      .r1_index      (r1_index_reg),
      .r_qp          (r_qp),
      .r_first_rec   (r_first_rec),
      .r_next_rec    (r_next_rec),
      .r_qp_next     (r_qp_next),
      .r_qp_write    (r_qp_write),
      .r_push        (r_push),
      .r_retire      (r_retire),
      .r_park        (r_park),
      .r_unpark      (r_unpark),
      .disc_valid    (disc_valid),
      .disc_cslot    (disc_cslot),
      .disc_kind     (disc_kind),
      .disc_psn      (disc_psn),
      .pause_valid   (pause_valid),
      .pause_cslot   (pause_cslot),
      .pause_set     (pause_set),
      .w1_valid      (w1_valid_reg),
      .w1_cslot      (w1_cslot_reg),
      .w1_wslot      (w1_wslot_reg),
      .w1_wqev       (w1_wqev_reg),
      .w_qp          (w_qp),
      .w_qp_next     (w_qp_next),
      .w_qp_write    (w_qp_write),
      .w_push        (w_push),
      .w_next_write  (w_next_write),
      .w_next_addr   (w_next_addr),
      .w_stale       (w_stale)
  );

  // ==========================================================================
  // Engine responses
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= e1_valid_reg;
    end
  end

  always @(posedge clk) begin
    rsp_ok    <= e_ok;
    rsp_qp    <= e_qp_next;
    rsp_info  <= info_rd_data;
    rsp_first <= e_first_rec;
  end

  // ==========================================================================
  // Gather
  // ==========================================================================
  dn_sched_qp_gather u_gather (
      .clk             (clk),
      .rst             (rst),
      .s_dynfill_data  (s_dynfill_data),
      .s_dynfill_valid (s_dynfill_valid),
      .fill_take       (fill_take),
      .s_dyngather_data(s_dyngather_data),
      .bank_qp         (gather_bank_qp),
      .m_gather_data   (m_gather_data)
  );

  // ==========================================================================
  // Slots with WQEs still to send
  // ==========================================================================
  // Reliability releases only a QP that has sent all it was given, so that a
  // response or a timeout is sure to fetch its WQEs again. The lanes in the
  // second stage hold different slots.
  always @(posedge clk) begin
    if (rst || init_busy_reg) begin
      sending <= {CSLOTS{1'b0}};
    end else begin
      if (r1_write && (r1_cslot_reg < CSLOTS)) begin
        sending[r1_cslot_reg] <= r_qp_next[`DN_SQ_CUR_VALID];
      end
      if (e1_write && (e1_cslot_reg < CSLOTS)) begin
        sending[e1_cslot_reg] <= e_qp_next[`DN_SQ_CUR_VALID];
      end
      if (w1_write && (w1_cslot_reg < CSLOTS)) begin
        sending[w1_cslot_reg] <= w_qp_next[`DN_SQ_CUR_VALID];
      end
    end
  end

  // ==========================================================================
  // Purge walk
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      r1_purge_busy_reg <= 1'b0;
    end else begin
      r1_purge_busy_reg <= r_grant && r_purge;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      purge_valid_reg <= 1'b0;
    end else if (r1_valid_reg && r1_purge_reg) begin
      purge_slot_reg <= r_next_rec[`DN_SN_SLOT];
      if (!r_next_rec[`DN_SN_VALID] || !r_qp[`DN_SQ_LIST_VALID] ||
          (r_qp[`DN_SQ_TAIL] == r1_wslot_reg)) begin
        purge_valid_reg <= 1'b0;
      end
    end else if (r1_valid_reg && r_park && r_qp[`DN_SQ_CUR_VALID]) begin
      purge_valid_reg <= 1'b1;
      purge_cslot_reg <= r1_cslot_reg;
      purge_slot_reg  <= r_qp[`DN_SQ_CUR];
    end
  end

  // ==========================================================================
  // Slot uses and retirement
  // ==========================================================================
  dn_sched_slots u_slots (
      .clk          (clk),
      .rst          (rst),
      .arrive_valid (w1_valid_reg),
      .arrive_wslot (w1_wslot_reg),
      .arrive_qpn   (w1_wqev_reg[`DN_WQEV_QPN]),
      .use_valid    (e1_valid_reg),
      .use_wslot    (e1_wslot_reg),
      .use_inc      (e_use_inc),
      .use_dec      (e_use_dec),
      .retire_valid (r1_valid_reg && r_retire),
      .retire_wslot (r1_wslot_reg),
      .stale_valid  (w1_valid_reg && w_stale),
      .notice_valid (r1_valid_reg && (r_park || r_unpark)),
      .notice_unpark(r_unpark),
      .notice_cslot (r1_cslot_reg),
      .notice_index (r1_index_reg),
      .notice_qpn   (r_qp[`DN_SQ_QPN]),
      .notice_space (notice_space),
      .use_dec_valid(use_dec_valid),
      .use_dec_wslot(use_dec_wslot),
      .m_wfree_valid(m_wfree_valid),
      .m_wfree_ready(m_wfree_ready),
      .m_wfree_data (m_wfree_data)
  );

  // ==========================================================================
  // Ring pushes
  // ==========================================================================
  // A new WQE or a QP sent to the front joins its class's first ring.
  wire                   ring_push_valid;
  wire                   ring_push_front;
  wire [            2:0] ring_push_class;
  wire [    CSLOT_W-1:0] ring_push_cslot;

  dn_sched_qp_push u_push (
      .clk    (clk),
      .rst    (rst),
      .a_valid(r1_valid_reg && r_push),
      .a_front(1'b0),
      .a_class(r_qp_next[`DN_SQ_CLASS]),
      .a_cslot(r1_cslot_reg),
      .b_valid(e1_valid_reg && e_push),
      .b_front(e1_front_reg),
      .b_class(e_qp_next[`DN_SQ_CLASS]),
      .b_cslot(e1_cslot_reg),
      .c_valid(w1_valid_reg && w_push),
      .c_front(1'b1),
      .c_class(w_qp_next[`DN_SQ_CLASS]),
      .c_cslot(w1_cslot_reg),
      .room   (push_room),
      .m_valid(ring_push_valid),
      .m_front(ring_push_front),
      .m_class(ring_push_class),
      .m_cslot(ring_push_cslot)
  );

  // ==========================================================================
  // Staging rings
  // ==========================================================================
  dn_sched_ring #(
      .CSLOTS(CSLOTS)
  ) u_ring (
      .clk           (clk),
      .rst           (rst),
      .push_valid    (ring_push_valid),
      .push_front    (ring_push_front),
      .push_class    (ring_push_class),
      .push_cslot    (ring_push_cslot),
      .ring_valid    (ring_valid),
      .ring_head     (ring_head),
      .ring_wake     (ring_wake),
      .ring_pop      (ring_pop),
      .ring_pop_class(ring_pop_class),
      .class_room    (class_room)
  );

endmodule
