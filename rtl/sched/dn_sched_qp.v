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
    input wire                   s_qperr_valid,
    input wire [`DN_QPERR_W-1:0] s_qperr_data,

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
  localparam WSLOTS = `DN_WSLOTS;
  localparam WSLOT_W = `DN_WSLOT_W;
  localparam CSLOT_W = `DN_CSLOT_W;

  // ==========================================================================
  // Initialization walk
  // ==========================================================================
  reg               init_busy_reg;
  reg [SLOT_AW-1:0] init_addr_reg;
  reg               init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_busy_reg <= 1'b1;
      init_addr_reg <= {SLOT_AW{1'b0}};
      init_done_reg <= 1'b0;
    end else if (init_busy_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == CSLOTS[SLOT_AW-1:0] - 1'b1) begin
        init_busy_reg <= 1'b0;
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // ==========================================================================
  // Operation select
  // ==========================================================================
  // Gathers have a fixed latency, so they win every cycle and never wait on a
  // hazard. Other operations wait one cycle when the operation ahead writes
  // the same slot or any WQE table.
  reg                      p1_valid_reg;
  reg  [    `DN_SOP_W-1:0] p1_kind_reg;
  reg  [      CSLOT_W-1:0] p1_cslot_reg;
  reg                      p1_writes_wqe_reg;

  wire                     wfree_space;
  wire                     wfree_pick_valid;
  wire [      WSLOT_W-1:0] wfree_pick;

  // Fills and QP errors are notices, so they queue here while the pipeline
  // is busy.
  // The queue never fills, which the bound checker asserts on this ready.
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
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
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

  // Fills still queued, oldest first. A gather of a slot whose fill has not
  // reached the state RAM returns the queued fields, because the context
  // cache may evict a slot in the cycles right after filling it.
  localparam FILL_FIELDS_W = `DN_PSN_W + 16 + 32;

  reg  [            1:0] pend_valid_reg;
  reg  [    CSLOT_W-1:0] pend_slot_reg   [0:1];
  reg  [FILL_FIELDS_W-1:0] pend_fields_reg [0:1];

  wire [    CSLOT_W-1:0] fill_in_slot = s_dynfill_data[`DN_DYNFILL_CSLOT];
  // Only the scheduler's own dynamic fields are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            511:0] fill_in_dyn = s_dynfill_data[`DN_DYNFILL_DATA];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FILL_FIELDS_W-1:0] fill_in_fields = {
    fill_in_dyn[`DN_DYN_TOKENS], fill_in_dyn[`DN_DYN_SQ_SEND], fill_in_dyn[`DN_DYN_SQ_PSN]
  };

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg <= 2'b00;
    end else begin
      case ({s_dynfill_valid, fill_take})
        2'b01: begin
          pend_valid_reg     <= {1'b0, pend_valid_reg[1]};
          pend_slot_reg[0]   <= pend_slot_reg[1];
          pend_fields_reg[0] <= pend_fields_reg[1];
        end
        2'b10: begin
          if (!pend_valid_reg[0]) begin
            pend_valid_reg[0]  <= 1'b1;
            pend_slot_reg[0]   <= fill_in_slot;
            pend_fields_reg[0] <= fill_in_fields;
          end else begin
            pend_valid_reg[1]  <= 1'b1;
            pend_slot_reg[1]   <= fill_in_slot;
            pend_fields_reg[1] <= fill_in_fields;
          end
        end
        2'b11: begin
          if (pend_valid_reg[1]) begin
            pend_slot_reg[0]   <= pend_slot_reg[1];
            pend_fields_reg[0] <= pend_fields_reg[1];
            pend_slot_reg[1]   <= fill_in_slot;
            pend_fields_reg[1] <= fill_in_fields;
          end else begin
            pend_slot_reg[0]   <= fill_in_slot;
            pend_fields_reg[0] <= fill_in_fields;
          end
        end
        default: begin
        end
      endcase
    end
  end

  reg                  sel_valid;
  reg  [`DN_SOP_W-1:0] sel_kind;
  reg  [  CSLOT_W-1:0] sel_cslot;
  reg  [  WSLOT_W-1:0] sel_wslot;
  reg                  sel_engine;
  reg                  sel_rcmd;
  reg                  sel_qperr;
  reg                  sel_fill;
  reg                  sel_wqev;
  reg                  sel_wfree;
  reg                  sel_purge;
  wire                 hazard;
  wire                 p0_take;
  wire                 sel_reads_wqe;

  // A dropped WQE or a refetch may queue a notice on wfree, so it waits for
  // room there.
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
  reg               p1_purge_reg;
  wire              purge_ready = purge_valid_reg && !(p1_valid_reg && p1_purge_reg);

  always @(*) begin
    sel_valid  = 1'b0;
    sel_kind   = `DN_SOP_LOAD_QP;
    sel_cslot  = {CSLOT_W{1'b0}};
    sel_wslot  = {WSLOT_W{1'b0}};
    sel_engine = 1'b0;
    sel_rcmd   = 1'b0;
    sel_qperr  = 1'b0;
    sel_fill   = 1'b0;
    sel_wqev   = 1'b0;
    sel_wfree  = 1'b0;
    sel_purge  = 1'b0;
    if (fill_valid) begin
      sel_valid = 1'b1;
      sel_fill  = 1'b1;
      sel_kind  = `DN_SOP_FILL;
      sel_cslot = fill_data[`DN_DYNFILL_CSLOT];
    end else if (qperr_valid) begin
      sel_valid = 1'b1;
      sel_qperr = 1'b1;
      sel_kind  = `DN_SOP_QPERR;
      sel_cslot = qperr_data[`DN_QPERR_CSLOT];
    end else if (op_valid) begin
      sel_valid  = 1'b1;
      sel_engine = 1'b1;
      sel_kind   = op_kind;
      sel_cslot  = op_cslot;
      sel_wslot  = op_wslot;
    end else if (purge_ready) begin
      sel_valid = 1'b1;
      sel_purge = 1'b1;
      sel_kind  = `DN_SOP_RETIRE;
      sel_cslot = purge_cslot_reg;
      sel_wslot = purge_slot_reg;
    end else if (s_rcmd_valid && (!rcmd_notice || (wfree_space && !purge_valid_reg))) begin
      sel_valid = 1'b1;
      sel_rcmd  = 1'b1;
      sel_cslot = s_rcmd_data[`DN_RCMD_CSLOT];
      sel_wslot = s_rcmd_data[`DN_RCMD_WSLOT];
      case (s_rcmd_data[`DN_RCMD_KIND])
        `DN_RCMDK_REWIND:      sel_kind = `DN_SOP_REWIND;
        `DN_RCMDK_ACK_ADVANCE: sel_kind = `DN_SOP_ACK_ADVANCE;
        `DN_RCMDK_RETIRE:      sel_kind = `DN_SOP_RETIRE;
        `DN_RCMDK_PAUSE:       sel_kind = `DN_SOP_PAUSE;
        `DN_RCMDK_RESUME:      sel_kind = `DN_SOP_RESUME;
        `DN_RCMDK_REFETCH:     sel_kind = `DN_SOP_RETIRE;
        default:               sel_kind = `DN_SOP_CREDIT;
      endcase
    end else if (s_wqev_valid) begin
      sel_valid = 1'b1;
      sel_wqev  = 1'b1;
      sel_kind  = `DN_SOP_WQEV;
      sel_cslot = s_wqev_data[`DN_WQEV_CSLOT];
      sel_wslot = s_wqev_data[`DN_WQEV_WSLOT];
    end else if (wfree_pick_valid && wfree_space) begin
      sel_valid = 1'b1;
      sel_wfree = 1'b1;
      sel_kind  = `DN_SOP_LOAD_WQE;
      sel_wslot = wfree_pick;
    end
  end

  // A new WQE clears its successor link in the cycle after its own
  // operation, so two arrivals are never back to back.
  assign sel_reads_wqe = (sel_kind == `DN_SOP_LOAD_WQE) || (sel_kind == `DN_SOP_COMMIT) ||
                         (sel_kind == `DN_SOP_REWIND) || (sel_kind == `DN_SOP_ACK_ADVANCE) ||
                         (sel_kind == `DN_SOP_WQEV);
  assign hazard        = p1_valid_reg &&
                         ((p1_cslot_reg == sel_cslot) || (p1_writes_wqe_reg && sel_reads_wqe));
  // A fill writes its fields without reading the slot, so it needs neither
  // the read port nor the hazard check and is taken in every cycle after
  // initialization. The context cache cannot hold a fill, and this keeps the
  // queue at one entry at most (the checker asserts that it never refuses).
  assign p0_take = init_done_reg && sel_valid &&
                   (sel_fill || (!hazard && !s_dyngather_valid));

  assign fill_take = p0_take && sel_fill;
  assign qperr_take = p0_take && sel_qperr;
  assign op_ready = p0_take && sel_engine;
  assign s_rcmd_ready = p0_take && sel_rcmd;
  assign s_wqev_ready = p0_take && sel_wqev;

  // ==========================================================================
  // State RAMs
  // ==========================================================================
  wire qp_wr_en;
  wire [SLOT_AW-1:0] qp_wr_addr;
  wire [`DN_SQ_W-1:0] qp_wr_data;
  wire [`DN_SQ_W-1:0] qp_rd_data;
  wire qp_rd_en = p0_take || s_dyngather_valid;
  wire [  SLOT_AW-1:0] qp_rd_addr = s_dyngather_valid ? s_dyngather_data[SLOT_AW-1:0] :
                                    sel_cslot[SLOT_AW-1:0];

  dn_ram_1r1w #(
      .DEPTH(CSLOTS),
      .WIDTH(`DN_SQ_W)
  ) u_qp_ram (
      .clk    (clk),
      .wr_en  (qp_wr_en),
      .wr_addr(qp_wr_addr),
      .wr_data(qp_wr_data),
      .rd_en  (qp_rd_en),
      .rd_addr(qp_rd_addr),
      .rd_data(qp_rd_data)
  );

  wire                info_wr_en;
  wire [ WSLOT_W-1:0] info_wr_addr;
  wire [`DN_SW_W-1:0] info_wr_data;
  wire [`DN_SW_W-1:0] info_rd_data;
  wire                first_wr_en;
  wire [ WSLOT_W-1:0] first_wr_addr;
  wire [`DN_SP_W-1:0] first_wr_data;
  wire [`DN_SP_W-1:0] first_rd_data;
  wire                next_wr_en;
  wire [ WSLOT_W-1:0] next_wr_addr;
  wire [`DN_SN_W-1:0] next_wr_data;
  wire [`DN_SN_W-1:0] next_rd_data;

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(`DN_SW_W)
  ) u_info_ram (
      .clk    (clk),
      .wr_en  (info_wr_en),
      .wr_addr(info_wr_addr),
      .wr_data(info_wr_data),
      .rd_en  (p0_take),
      .rd_addr(sel_wslot),
      .rd_data(info_rd_data)
  );

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(`DN_SP_W)
  ) u_first_ram (
      .clk    (clk),
      .wr_en  (first_wr_en),
      .wr_addr(first_wr_addr),
      .wr_data(first_wr_data),
      .rd_en  (p0_take),
      .rd_addr(sel_wslot),
      .rd_data(first_rd_data)
  );

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(`DN_SN_W)
  ) u_next_ram (
      .clk    (clk),
      .wr_en  (next_wr_en),
      .wr_addr(next_wr_addr),
      .wr_data(next_wr_data),
      .rd_en  (p0_take),
      .rd_addr(sel_wslot),
      .rd_data(next_rd_data)
  );

  // ==========================================================================
  // Operation register
  // ==========================================================================
  reg [    WSLOT_W-1:0] p1_wslot_reg;
  reg [            7:0] p1_gen_reg;
  reg [           31:0] p1_offset_reg;
  reg [  `DN_PSN_W-1:0] p1_psn_reg;
  reg                   p1_done_reg;
  reg                   p1_packet_reg;
  reg                   p1_release_reg;
  reg                   p1_set_error_reg;
  reg                   p1_rd_inc_reg;
  reg [            7:0] p1_ack_count_reg;
  reg                   p1_first_write_reg;
  reg                   p1_front_reg;
  reg [  `DN_PSN_W-1:0] p1_last_psn_reg;
  reg [`DN_SCONN_W-1:0] p1_conn_reg;
  reg                   p1_engine_reg;
  reg                   p1_wfree_reg;
  reg                   p1_drop_reg;
  reg                   p1_refetch_reg;
  reg                   p1_fail_reg;
  reg [           15:0] p1_index_reg;
  // Records keep every field, and each operation reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ `DN_WQEV_W-1:0] p1_wqev_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the scheduler's own dynamic fields are read from a fill.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [          511:0] p1_fill_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= p0_take;
    end
  end

  always @(posedge clk) begin
    if (p0_take) begin
      p1_kind_reg        <= sel_kind;
      p1_cslot_reg       <= sel_cslot;
      p1_wslot_reg       <= sel_wslot;
      p1_writes_wqe_reg  <= sel_wqev || (sel_engine && (op_kind == `DN_SOP_COMMIT));
      p1_engine_reg      <= sel_engine;
      p1_wfree_reg       <= sel_wfree;
      p1_drop_reg        <= sel_rcmd && rcmd_drop;
      p1_purge_reg       <= sel_purge;
      p1_refetch_reg     <= sel_rcmd && rcmd_refetch;
      p1_fail_reg        <= s_rcmd_data[`DN_RCMD_FAIL];
      p1_index_reg       <= s_rcmd_data[`DN_RCMD_INDEX];
      p1_gen_reg         <= op_gen;
      p1_offset_reg      <= op_offset;
      p1_psn_reg         <= sel_rcmd ? s_rcmd_data[`DN_RCMD_PSN] : op_psn;
      p1_done_reg        <= op_done;
      p1_packet_reg      <= op_packet;
      p1_release_reg     <= op_release;
      p1_set_error_reg   <= op_set_error;
      p1_rd_inc_reg      <= op_rd_inc;
      p1_ack_count_reg   <= op_ack_count;
      p1_first_write_reg <= op_first_write;
      p1_front_reg       <= sel_engine && op_front;
      p1_last_psn_reg    <= op_last_psn;
      p1_conn_reg        <= op_conn;
      p1_wqev_reg        <= s_wqev_data;
      p1_fill_reg        <= fill_data[`DN_DYNFILL_DATA];
    end
  end

  // ==========================================================================
  // Operation results
  // ==========================================================================
  wire [ `DN_SQ_W-1:0] qp_next;
  wire                 qp_write;
  wire                 push;
  wire                 ok;
  wire                 first_write;
  wire [ `DN_SP_W-1:0] first_data;
  wire                 next_write;
  wire [  WSLOT_W-1:0] next_addr;
  wire                 info_write;
  wire                 use_inc;
  wire                 use_dec;
  wire                 retire_set;
  wire                 park;
  wire                 unpark;

  wire [ `DN_SQ_W-1:0] qp = qp_rd_data;

  dn_sched_qp_next u_next (
      .op_valid      (p1_valid_reg),
      .op_kind       (p1_kind_reg),
      .op_cslot      (p1_cslot_reg),
      .op_wslot      (p1_wslot_reg),
      .op_engine     (p1_engine_reg),
      .op_gen        (p1_gen_reg),
      .op_offset     (p1_offset_reg),
      .op_psn        (p1_psn_reg),
      .op_done       (p1_done_reg),
      .op_packet     (p1_packet_reg),
      .op_release    (p1_release_reg),
      .op_set_error  (p1_set_error_reg),
      .op_rd_inc     (p1_rd_inc_reg),
      .op_ack_count  (p1_ack_count_reg),
      .op_first_write(p1_first_write_reg),
      .op_last_psn   (p1_last_psn_reg),
      .op_conn       (p1_conn_reg),
      .op_wqev       (p1_wqev_reg),
      .op_fill       (p1_fill_reg),
      .op_drop       (p1_drop_reg),
      .op_purge      (p1_purge_reg),
      .op_refetch    (p1_refetch_reg),
      .op_fail       (p1_fail_reg),
      .qp            (qp),
      .first_rec     (first_rd_data),
      .next_rec      (next_rd_data),
      .qp_next       (qp_next),
      .qp_write      (qp_write),
      .push          (push),
      .ok            (ok),
      .first_write   (first_write),
      .first_data    (first_data),
      .next_write    (next_write),
      .next_addr     (next_addr),
      .info_write    (info_write),
      .use_inc       (use_inc),
      .use_dec       (use_dec),
      .retire_set    (retire_set),
      .park          (park),
      .unpark        (unpark),
      .disc_valid    (disc_valid),
      .disc_cslot    (disc_cslot),
      .disc_kind     (disc_kind),
      .disc_psn      (disc_psn),
      .pause_valid   (pause_valid),
      .pause_cslot   (pause_cslot),
      .pause_set     (pause_set)
  );

  // ==========================================================================
  // Slots with WQEs still to send
  // ==========================================================================
  // Reliability releases only a QP that has sent all it was given, so that a
  // response or a timeout is sure to fetch its WQEs again.
  always @(posedge clk) begin
    if (rst || init_busy_reg) begin
      sending <= {CSLOTS{1'b0}};
    end else if (p1_valid_reg && qp_write && (p1_cslot_reg < CSLOTS)) begin
      sending[p1_cslot_reg] <= qp_next[`DN_SQ_CUR_VALID];
    end
  end

  // ==========================================================================
  // Purge walk
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      purge_valid_reg <= 1'b0;
    end else if (p1_valid_reg && p1_purge_reg) begin
      purge_slot_reg <= next_rd_data[`DN_SN_SLOT];
      if (!next_rd_data[`DN_SN_VALID] || !qp[`DN_SQ_LIST_VALID] ||
          (qp[`DN_SQ_TAIL] == p1_wslot_reg)) begin
        purge_valid_reg <= 1'b0;
      end
    end else if (p1_valid_reg && park && qp[`DN_SQ_CUR_VALID]) begin
      purge_valid_reg <= 1'b1;
      purge_cslot_reg <= p1_cslot_reg;
      purge_slot_reg  <= qp[`DN_SQ_CUR];
    end
  end

  // ==========================================================================
  // Writes
  // ==========================================================================
  assign qp_wr_en = init_busy_reg || (p1_valid_reg && qp_write);
  assign qp_wr_addr = init_busy_reg ? init_addr_reg : p1_cslot_reg[SLOT_AW-1:0];
  assign qp_wr_data = init_busy_reg ? {`DN_SQ_W{1'b0}} : qp_next;

  assign info_wr_en = p1_valid_reg && info_write;
  assign info_wr_addr = p1_wslot_reg;
  assign info_wr_data = {
    p1_wqev_reg[`DN_WQEV_FLUSHED],
    p1_wqev_reg[`DN_WQEV_FLAGS],
    p1_wqev_reg[`DN_WQEV_OP],
    p1_wqev_reg[`DN_WQEV_INDEX],
    p1_wqev_reg[`DN_WQEV_QPN]
  };
  assign first_wr_en = p1_valid_reg && first_write;
  assign first_wr_addr = p1_wslot_reg;
  assign first_wr_data = first_data;
  // A new WQE in a slot starts with no successor.
  reg               next_clear_reg;
  reg [WSLOT_W-1:0] next_clear_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      next_clear_reg <= 1'b0;
    end else begin
      next_clear_reg <= p1_valid_reg && (p1_kind_reg == `DN_SOP_WQEV);
    end
    next_clear_slot_reg <= p1_wslot_reg;
  end

  assign next_wr_en   = next_clear_reg || (p1_valid_reg && next_write);
  assign next_wr_addr = next_clear_reg ? next_clear_slot_reg : next_addr;
  assign next_wr_data = next_clear_reg ? {`DN_SN_W{1'b0}} : {1'b1, p1_wslot_reg};

  // ==========================================================================
  // Engine responses
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= p1_valid_reg && p1_engine_reg;
    end
  end

  always @(posedge clk) begin
    rsp_ok    <= ok;
    rsp_qp    <= qp_next;
    rsp_info  <= info_rd_data;
    rsp_first <= first_rd_data;
  end

  // ==========================================================================
  // Gather
  // ==========================================================================
  // Only the scheduler's own dynamic fields are gathered.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DN_SQ_W-1:0] gather_qp_reg;
  reg [`DN_SQ_W-1:0] gather_hit_qp_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [       511:0] gather_data_reg;
  reg                gather_hit_reg;

  // An operation writing the gathered slot in the cycle of the gather read
  // is seen by the read only through this bypass.
  wire gather_in_hit = s_dynfill_valid && (fill_in_slot == s_dyngather_data);
  wire gather_pend_hit1 = pend_valid_reg[1] && (pend_slot_reg[1] == s_dyngather_data);
  wire gather_pend_hit0 = pend_valid_reg[0] && (pend_slot_reg[0] == s_dyngather_data);
  reg                     gather_fill_hit_reg;
  reg [FILL_FIELDS_W-1:0] gather_fill_reg;

  always @(posedge clk) begin
    gather_fill_hit_reg <= gather_in_hit || gather_pend_hit1 || gather_pend_hit0;
    gather_fill_reg     <= gather_in_hit ? fill_in_fields :
                           gather_pend_hit1 ? pend_fields_reg[1] : pend_fields_reg[0];
  end

  always @(posedge clk) begin
    gather_hit_reg    <= p1_valid_reg && qp_write && (p1_cslot_reg == s_dyngather_data);
    gather_hit_qp_reg <= qp_next;
    gather_qp_reg     <= gather_hit_reg ? gather_hit_qp_reg : qp;
    if (gather_fill_hit_reg) begin
      gather_qp_reg[`DN_SQ_PSN]        <= gather_fill_reg[`DN_PSN_W-1:0];
      gather_qp_reg[`DN_SQ_SEND_INDEX] <= gather_fill_reg[`DN_PSN_W+:16];
      gather_qp_reg[`DN_SQ_TOKENS]     <= gather_fill_reg[`DN_PSN_W+16+:32];
    end
    if (rst) begin
      gather_data_reg <= 512'd0;
    end else begin
      gather_data_reg                  <= 512'd0;
      gather_data_reg[`DN_DYN_SQ_PSN]  <= gather_qp_reg[`DN_SQ_PSN];
      gather_data_reg[`DN_DYN_SQ_SEND] <= gather_qp_reg[`DN_SQ_SEND_INDEX];
      gather_data_reg[`DN_DYN_TOKENS]  <= gather_qp_reg[`DN_SQ_TOKENS];
    end
  end

  assign m_gather_data = gather_data_reg;

  // ==========================================================================
  // Slot uses and retirement
  // ==========================================================================
  dn_sched_slots u_slots (
      .clk             (clk),
      .rst             (rst),
      .op_valid        (p1_valid_reg),
      .op_wslot        (p1_wslot_reg),
      .op_arrive       (p1_kind_reg == `DN_SOP_WQEV),
      .op_use_inc      (use_inc),
      .op_use_dec      (use_dec),
      .op_retire       (retire_set),
      .op_free         (p1_wfree_reg),
      .op_qpn          ((park || unpark) ? qp[`DN_SQ_QPN] : info_rd_data[`DN_SW_QPN]),
      .notice_valid    (p1_valid_reg && (park || unpark)),
      .notice_unpark   (unpark),
      .notice_cslot    (p1_cslot_reg),
      .notice_index    (p1_index_reg),
      .notice_may      (p1_drop_reg || p1_refetch_reg),
      .use_dec_valid   (use_dec_valid),
      .use_dec_wslot   (use_dec_wslot),
      .wfree_pick_valid(wfree_pick_valid),
      .wfree_pick      (wfree_pick),
      .wfree_space     (wfree_space),
      .m_wfree_valid   (m_wfree_valid),
      .m_wfree_ready   (m_wfree_ready),
      .m_wfree_data    (m_wfree_data)
  );

  // ==========================================================================
  // Staging rings
  // ==========================================================================
  // A new WQE or a QP sent to the front joins its class's first ring.
  dn_sched_ring #(
      .CSLOTS(CSLOTS)
  ) u_ring (
      .clk           (clk),
      .rst           (rst),
      .push_valid    (p1_valid_reg && push),
      .push_front    ((p1_kind_reg == `DN_SOP_WQEV) || p1_front_reg),
      .push_class    (qp_next[`DN_SQ_CLASS]),
      .push_cslot    (p1_cslot_reg),
      .ring_valid    (ring_valid),
      .ring_head     (ring_head),
      .ring_wake     (ring_wake),
      .ring_pop      (ring_pop),
      .ring_pop_class(ring_pop_class),
      .class_room    (class_room)
  );

endmodule
