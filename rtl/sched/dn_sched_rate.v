// ----------------------------------------------------------------------------
// dn_sched_rate.v
// Per-QP token bucket rate limiters and their wake wheel
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_sched_rate #(
    parameter CSLOTS = `DN_CSLOTS
) (
    input wire clk,
    input wire rst,
    // Only the timer tick is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire init_done,

    // staging rings, seen by staging only at heads that may send
    input  wire [            `DN_NUM_CLASS-1:0] s_ring_valid,
    input  wire [`DN_NUM_CLASS*`DN_CSLOT_W-1:0] s_ring_head,
    output wire [            `DN_NUM_CLASS-1:0] m_ring_valid,
    input  wire                                 stage_pop,
    input  wire [                          2:0] stage_pop_class,
    output wire                                 ring_pop,
    output wire [                          2:0] ring_pop_class,

    // packets committed by staging
    input wire                   charge_valid,
    input wire [`DN_CSLOT_W-1:0] charge_cslot,
    input wire [           12:0] charge_pay,
    input wire [            7:0] charge_opcode,

    // connection segments read by staging
    input wire                    s_sctx_rsp_valid,
    // Only the status, the slot, the flags and the rate are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`DN_CTXRSP_W-1:0] s_sctx_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // dynamic context fields
    input  wire                     s_dynfill_valid,
    // Only the slot and the tokens are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_DYNFILL_W-1:0] s_dynfill_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     s_dyngather_valid,
    input  wire [  `DN_CSLOT_W-1:0] s_dyngather_data,
    output wire [             31:0] m_gather_tokens,

    // QP errors
    input  wire                   s_qperr_valid,
    // The slot names the QP, so the QPN is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`DN_QPERR_W-1:0] s_qperr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   qperr_room,

    // QPs to put back in their rings
    output wire                   m_wake_valid,
    input  wire                   m_wake_ready,
    output wire [`DN_CSLOT_W-1:0] m_wake_cslot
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

  // ==========================================================================
  // Sizes, record fields and events
  // ==========================================================================
  localparam SLOT_AW = clog2(CSLOTS);
  localparam CSLOT_W = `DN_CSLOT_W;
  localparam NCLASS = `DN_NUM_CLASS;
  localparam TOKENS_W = 28;
  localparam STAMP_W = 24;
  localparam RATE_W = 16;
  localparam ELAPSED_W = 7;
  localparam DEFICIT_W = 16;
  localparam BUCKETS = 256;
  localparam WAKE_DEPTH = 4;
  localparam NOTICE_DEPTH = 4;

  localparam REC_W = TOKENS_W + STAMP_W + RATE_W + 1;
  localparam REC_TOKENS = 0;
  localparam REC_STAMP = TOKENS_W;
  localparam REC_RATE = TOKENS_W + STAMP_W;
  localparam REC_IPV6 = TOKENS_W + STAMP_W + RATE_W;

  localparam [2:0] EV_GATHER = 3'd0;
  localparam [2:0] EV_FILL = 3'd1;
  localparam [2:0] EV_CONN = 3'd2;
  localparam [2:0] EV_QPERR = 3'd3;
  localparam [2:0] EV_CHARGE = 3'd4;
  localparam [2:0] EV_FIRE = 3'd5;

  localparam [6:0] IPV4_HDR_END = `DN_ETH_HDR_BYTES + `DN_IPV4_HDR_BYTES + `DN_UDP_HDR_BYTES +
                                  `DN_BTH_BYTES;
  localparam [6:0] IPV6_HDR_END = `DN_ETH_HDR_BYTES + `DN_IPV6_HDR_BYTES + `DN_UDP_HDR_BYTES +
                                  `DN_BTH_BYTES;

  // extension header bytes of a request opcode
  function [5:0] ext_bytes;
    input [7:0] opcode;
    begin
      case (opcode)
        `DN_OP_SEND_LAST_IMM, `DN_OP_SEND_ONLY_IMM, `DN_OP_WRITE_LAST_IMM:
        ext_bytes = `DN_IMMDT_BYTES;
        `DN_OP_WRITE_FIRST, `DN_OP_WRITE_ONLY, `DN_OP_READ_REQ: ext_bytes = `DN_RETH_BYTES;
        `DN_OP_WRITE_ONLY_IMM: ext_bytes = `DN_RETH_BYTES + `DN_IMMDT_BYTES;
        `DN_OP_CMP_SWAP, `DN_OP_FETCH_ADD: ext_bytes = `DN_ATOMICETH_BYTES;
        default: ext_bytes = 6'd0;
      endcase
    end
  endfunction

  // ==========================================================================
  // Initialization walk
  // ==========================================================================
  reg               init_busy_reg;
  reg [SLOT_AW-1:0] init_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_busy_reg <= 1'b1;
      init_addr_reg <= {SLOT_AW{1'b0}};
    end else if (init_busy_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == CSLOTS[SLOT_AW-1:0] - 1'b1) begin
        init_busy_reg <= 1'b0;
      end
    end
  end

  assign init_done = !init_busy_reg;

  // ==========================================================================
  // Timer tick
  // ==========================================================================
  reg  [       15:0] tick_count_reg;
  reg  [STAMP_W-1:0] now_reg;
  wire [       15:0] tick_period = cfg[`DN_CFG_TIMER_TICK];
  wire               tick = (tick_count_reg + 16'd1 >= tick_period);

  always @(posedge clk) begin
    if (rst) begin
      tick_count_reg <= 16'd0;
      now_reg        <= {STAMP_W{1'b0}};
    end else if (tick) begin
      tick_count_reg <= 16'd0;
      now_reg        <= now_reg + 1'b1;
    end else begin
      tick_count_reg <= tick_count_reg + 16'd1;
    end
  end

  // ==========================================================================
  // Per-slot flags
  // ==========================================================================
  // A limited QP is stopped from the commit of a packet until its tokens are
  // found positive again. A stopped QP that reaches the head of its ring is
  // taken off the ring and held here, still queued, until its wake.
  localparam FLAGS_N = 1 << CSLOT_W;

  reg     [ CSLOTS-1:0] limited_reg;
  reg     [ CSLOTS-1:0] stop_reg;
  reg     [ CSLOTS-1:0] held_reg;
  wire    [FLAGS_N-1:0] limited_padded = {{(FLAGS_N - CSLOTS) {1'b0}}, limited_reg};
  wire    [FLAGS_N-1:0] stop_padded = {{(FLAGS_N - CSLOTS) {1'b0}}, stop_reg};
  wire    [FLAGS_N-1:0] held_padded = {{(FLAGS_N - CSLOTS) {1'b0}}, held_reg};

  // ==========================================================================
  // Ring heads
  // ==========================================================================
  // The commit answer and the QP's return to its ring land in one cycle, so
  // a charge of the head in that cycle stops it before the flag is written.
  wire                  charge_limited = charge_valid && limited_padded[charge_cslot];
  wire    [ NCLASS-1:0] head_stop;
  reg                   hold_any;
  reg     [        2:0] hold_class;
  integer               c;

  genvar g;

  generate
    for (g = 0; g < NCLASS; g = g + 1) begin : g_head
      wire [CSLOT_W-1:0] slot = s_ring_head[g*CSLOT_W+:CSLOT_W];
      assign head_stop[g] = s_ring_valid[g] &&
                            (stop_padded[slot] || (charge_limited && (charge_cslot == slot)));
    end
  endgenerate

  always @(*) begin
    hold_any   = 1'b0;
    hold_class = 3'd0;
    for (c = NCLASS - 1; c >= 0; c = c - 1) begin
      if (head_stop[c]) begin
        hold_any   = 1'b1;
        hold_class = c[2:0];
      end
    end
  end

  wire               hold_pop = hold_any && !stage_pop;
  wire [CSLOT_W-1:0] hold_slot = s_ring_head[hold_class*CSLOT_W+:CSLOT_W];

  assign m_ring_valid   = s_ring_valid & ~head_stop;
  assign ring_pop       = stage_pop || hold_pop;
  assign ring_pop_class = stage_pop ? stage_pop_class : hold_class;

  // ==========================================================================
  // Notices
  // ==========================================================================
  // charges of limited QPs
  localparam CHARGE_W = CSLOT_W + 13 + 8;

  wire                charge_out_valid;
  wire                charge_take;
  wire [CHARGE_W-1:0] charge_out;

  dn_fifo #(
      .WIDTH(CHARGE_W),
      .DEPTH(NOTICE_DEPTH)
  ) u_charge_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(charge_limited),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data ({charge_opcode, charge_pay, charge_cslot}),
      .m_valid(charge_out_valid),
      .m_ready(charge_take),
      .m_data (charge_out),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // connection settings, limited only with the flag and a rate
  localparam CONN_W = CSLOT_W + RATE_W + 1;

  // Only the connection segment's flags and rate are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DN_QPC_CONN_W-1:0] conn = s_sctx_rsp_data[`DN_CTXRSP_CONN];
  wire [7:0] conn_flags = conn[`DN_QPC_FLAGS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire conn_ipv6 = conn_flags[`DN_QPCF_IPV6];
  wire [ RATE_W-1:0] conn_rate = conn_flags[`DN_QPCF_RATE_LIMIT] ? conn[`DN_QPC_RATE] : {RATE_W{1'b0}};
  wire conn_in_valid = s_sctx_rsp_valid && (s_sctx_rsp_data[`DN_CTXRSP_STATUS] == `DN_CTXS_OK);
  wire conn_out_valid;
  wire conn_take;
  wire [CONN_W-1:0] conn_out;

  dn_fifo #(
      .WIDTH(CONN_W),
      .DEPTH(NOTICE_DEPTH)
  ) u_conn_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(conn_in_valid),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data ({conn_ipv6, conn_rate, s_sctx_rsp_data[`DN_CTXRSP_CSLOT]}),
      .m_valid(conn_out_valid),
      .m_ready(conn_take),
      .m_data (conn_out),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // QP errors release a held QP at once. The completion engine sends one
  // only while this queue has room.
  wire               qperr_out_valid;
  wire               qperr_take;
  wire [CSLOT_W-1:0] qperr_out;

  dn_fifo #(
      .WIDTH(CSLOT_W),
      .DEPTH(NOTICE_DEPTH)
  ) u_qperr_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_qperr_valid),
      .s_ready(qperr_room),
      .s_data (s_qperr_data[`DN_QPERR_CSLOT]),
      .m_valid(qperr_out_valid),
      .m_ready(qperr_take),
      .m_data (qperr_out),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // Fills wait in two registers that a gather can see, because the context
  // cache may evict a slot in the cycles right after filling it.
  wire [CSLOT_W-1:0] fill_in_slot = s_dynfill_data[`DN_DYNFILL_CSLOT];
  // Only the tokens are read from the dynamic half.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      511:0] fill_in_dyn = s_dynfill_data[`DN_DYNFILL_DATA];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       31:0] fill_in_tokens = fill_in_dyn[`DN_DYN_TOKENS];
  reg  [        1:0] pend_valid_reg;
  reg  [CSLOT_W-1:0] pend_slot_reg                                    [0:1];
  reg  [       31:0] pend_tokens_reg                                  [0:1];
  wire               fill_take;

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg <= 2'b00;
    end else begin
      case ({
        s_dynfill_valid, fill_take
      })
        2'b01: begin
          pend_valid_reg     <= {1'b0, pend_valid_reg[1]};
          pend_slot_reg[0]   <= pend_slot_reg[1];
          pend_tokens_reg[0] <= pend_tokens_reg[1];
        end
        2'b10: begin
          if (!pend_valid_reg[0]) begin
            pend_valid_reg[0]  <= 1'b1;
            pend_slot_reg[0]   <= fill_in_slot;
            pend_tokens_reg[0] <= fill_in_tokens;
          end else begin
            pend_valid_reg[1]  <= 1'b1;
            pend_slot_reg[1]   <= fill_in_slot;
            pend_tokens_reg[1] <= fill_in_tokens;
          end
        end
        2'b11: begin
          if (pend_valid_reg[1]) begin
            pend_slot_reg[0]   <= pend_slot_reg[1];
            pend_tokens_reg[0] <= pend_tokens_reg[1];
            pend_slot_reg[1]   <= fill_in_slot;
            pend_tokens_reg[1] <= fill_in_tokens;
          end else begin
            pend_slot_reg[0]   <= fill_in_slot;
            pend_tokens_reg[0] <= fill_in_tokens;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Wake wheel
  // ==========================================================================
  wire               fire_valid;
  wire               fire_take;
  wire [CSLOT_W-1:0] fire_slot;
  reg                wait_valid_reg;
  reg  [CSLOT_W-1:0] wait_slot_reg;
  wire [        7:0] wait_ticks;

  // The wheel registers the insert and takes its bucket from its own time.
  dn_rel_wheel #(
      .SLOTS  (CSLOTS),
      .BUCKETS(BUCKETS),
      .DELAY_W(9)
  ) u_wheel (
      .clk         (clk),
      .rst         (rst),
      .tick        (tick),
      .insert_valid(wait_valid_reg),
      .insert_slot (wait_slot_reg[SLOT_AW-1:0]),
      .insert_delay({1'b0, wait_ticks}),
      .m_fire_valid(fire_valid),
      .m_fire_ready(fire_take),
      .m_fire_slot (fire_slot[SLOT_AW-1:0])
  );

  generate
    if (SLOT_AW < CSLOT_W) begin : g_fire_pad
      assign fire_slot[CSLOT_W-1:SLOT_AW] = {(CSLOT_W - SLOT_AW) {1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Event select
  // ==========================================================================
  // Gathers have a fixed latency, so they win every cycle. Other events wait
  // while an event of the same slot is still on its way to the record, and
  // while the wake queue could not take what the events in flight may send.
  reg                  p1_valid_reg;
  reg  [          2:0] p1_kind_reg;
  reg  [  CSLOT_W-1:0] p1_slot_reg;
  reg                  p2_valid_reg;
  reg  [          2:0] p2_kind_reg;
  reg  [  CSLOT_W-1:0] p2_slot_reg;
  reg  [         12:0] p1_pay_reg;
  reg  [          7:0] p1_opcode_reg;
  reg  [   RATE_W-1:0] p1_conn_rate_reg;
  reg                  p1_conn_ipv6_reg;
  reg                  fill1_valid_reg;
  reg  [  CSLOT_W-1:0] fill1_slot_reg;
  reg  [         31:0] p1_fill_reg;
  reg                  p1_override_reg;
  reg  [         31:0] p1_override_tokens_reg;
  reg  [ TOKENS_W-1:0] p2_tokens_reg;
  reg  [   RATE_W-1:0] p2_rate_reg;
  reg                  p2_ipv6_reg;
  reg  [ELAPSED_W-1:0] p2_elapsed_reg;
  reg  [         13:0] p2_frame_reg;
  reg  [   RATE_W-1:0] p2_conn_rate_reg;
  reg                  p2_conn_ipv6_reg;
  reg                  fill2_valid_reg;
  reg  [  CSLOT_W-1:0] fill2_slot_reg;
  reg  [         31:0] p2_fill_reg;
  reg                  p2_override_reg;
  reg  [         31:0] p2_override_tokens_reg;
  wire [          2:0] wake_count;

  reg                  sel_valid;
  reg                  sel_recheck;
  reg                  recheck_valid_reg;
  reg  [  CSLOT_W-1:0] recheck_slot_reg;
  reg  [          2:0] sel_kind;
  reg  [  CSLOT_W-1:0] sel_slot;

  always @(*) begin
    sel_valid   = 1'b1;
    sel_kind    = EV_FIRE;
    sel_slot    = fire_slot;
    sel_recheck = 1'b0;
    if (pend_valid_reg[0]) begin
      sel_kind = EV_FILL;
      sel_slot = pend_slot_reg[0];
    end else if (conn_out_valid) begin
      sel_kind = EV_CONN;
      sel_slot = conn_out[CSLOT_W-1:0];
    end else if (qperr_out_valid) begin
      sel_kind = EV_QPERR;
      sel_slot = qperr_out;
    end else if (charge_out_valid) begin
      sel_kind = EV_CHARGE;
      sel_slot = charge_out[CSLOT_W-1:0];
    end else if (recheck_valid_reg) begin
      sel_kind    = EV_FIRE;
      sel_slot    = recheck_slot_reg;
      sel_recheck = 1'b1;
    end else if (!fire_valid) begin
      sel_valid = 1'b0;
    end
  end

  wire inflight_p1 = p1_valid_reg && (p1_kind_reg != EV_GATHER);
  wire inflight_p2 = p2_valid_reg && (p2_kind_reg != EV_GATHER);
  wire hazard = (inflight_p1 && (p1_slot_reg == sel_slot)) ||
                (inflight_p2 && (p2_slot_reg == sel_slot)) ||
                (fill1_valid_reg && (fill1_slot_reg == sel_slot)) ||
                (fill2_valid_reg && (fill2_slot_reg == sel_slot));
  wire wake_room = ({1'b0, wake_count} + {2'b00, inflight_p1} + {2'b00, inflight_p2}) <
                   WAKE_DEPTH[3:0];
  wire p0_take = !init_busy_reg && sel_valid && (sel_kind != EV_FILL) && !hazard && wake_room &&
                 !s_dyngather_valid;

  // Fills go down a lane of their own and are taken in every cycle, because
  // the context cache cannot hold one. A fill writes the record without
  // reading it, and no event starts in its cycle, so its write in stage 2
  // never meets another.
  assign fill_take   = !init_busy_reg && pend_valid_reg[0];
  assign conn_take   = p0_take && (sel_kind == EV_CONN);
  assign qperr_take  = p0_take && (sel_kind == EV_QPERR);
  assign charge_take = p0_take && (sel_kind == EV_CHARGE);
  assign fire_take   = p0_take && (sel_kind == EV_FIRE) && !sel_recheck;
  wire recheck_take = p0_take && sel_recheck;

  // A gather of a slot whose fill has not reached the record yet returns
  // the fill's tokens, newest fill first.
  wire gather_in_hit = s_dynfill_valid && (fill_in_slot == s_dyngather_data);
  wire gather_pend1_hit = pend_valid_reg[1] && (pend_slot_reg[1] == s_dyngather_data);
  wire gather_pend0_hit = pend_valid_reg[0] && (pend_slot_reg[0] == s_dyngather_data);
  wire gather_p1_hit = fill1_valid_reg && (fill1_slot_reg == s_dyngather_data);
  wire gather_p2_hit = fill2_valid_reg && (fill2_slot_reg == s_dyngather_data);

  // ==========================================================================
  // Records
  // ==========================================================================
  wire rec_wr_en;
  wire [REC_W-1:0] rec_wr_data;
  wire [REC_W-1:0] rec_rd_data;
  wire [CSLOT_W-1:0] rec_wr_slot = fill2_valid_reg ? fill2_slot_reg : p2_slot_reg;
  wire rec_rd_en = s_dyngather_valid || p0_take;
  wire [CSLOT_W-1:0] rec_rd_slot = s_dyngather_valid ? s_dyngather_data : sel_slot;

  dn_ram_1r1w #(
      .DEPTH(CSLOTS),
      .WIDTH(REC_W)
  ) u_rec_ram (
      .clk    (clk),
      .wr_en  (rec_wr_en),
      .wr_addr(init_busy_reg ? init_addr_reg : rec_wr_slot[SLOT_AW-1:0]),
      .wr_data(init_busy_reg ? {REC_W{1'b0}} : rec_wr_data),
      .rd_en  (rec_rd_en),
      .rd_addr(rec_rd_slot[SLOT_AW-1:0]),
      .rd_data(rec_rd_data)
  );

  // ==========================================================================
  // Stage 1: record read, elapsed ticks, frame length
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= p0_take || s_dyngather_valid;
    end
  end

  // fill lane
  always @(posedge clk) begin
    if (rst) begin
      fill1_valid_reg <= 1'b0;
      fill2_valid_reg <= 1'b0;
    end else begin
      fill1_valid_reg <= fill_take;
      fill2_valid_reg <= fill1_valid_reg;
    end
    fill1_slot_reg <= pend_slot_reg[0];
    fill2_slot_reg <= fill1_slot_reg;
  end

  always @(posedge clk) begin
    p1_kind_reg <= s_dyngather_valid ? EV_GATHER : sel_kind;
    p1_slot_reg <= rec_rd_slot;
    p1_pay_reg <= charge_out[CSLOT_W+:13];
    p1_opcode_reg <= charge_out[CSLOT_W+13+:8];
    p1_conn_rate_reg <= conn_out[CSLOT_W+:RATE_W];
    p1_conn_ipv6_reg <= conn_out[CSLOT_W+RATE_W];
    p1_fill_reg <= pend_tokens_reg[0];
    p1_override_reg        <= gather_in_hit || gather_pend1_hit || gather_pend0_hit ||
                              gather_p1_hit || gather_p2_hit;
    p1_override_tokens_reg <= gather_in_hit ? fill_in_tokens :
                              gather_pend1_hit ? pend_tokens_reg[1] :
                              gather_pend0_hit ? pend_tokens_reg[0] :
                              gather_p1_hit ? p1_fill_reg : p2_fill_reg;
  end

  wire [TOKENS_W-1:0] rd_tokens = rec_rd_data[REC_TOKENS+:TOKENS_W];
  wire [STAMP_W-1:0] rd_stamp = rec_rd_data[REC_STAMP+:STAMP_W];
  wire [RATE_W-1:0] rd_rate = rec_rd_data[REC_RATE+:RATE_W];
  wire rd_ipv6 = rec_rd_data[REC_IPV6];
  wire [STAMP_W-1:0] elapsed = now_reg - rd_stamp;
  wire [ELAPSED_W-1:0] elapsed_clamped = (elapsed > {{(STAMP_W - ELAPSED_W) {1'b0}}, {ELAPSED_W{1'b1}}}) ?
                                         {ELAPSED_W{1'b1}} : elapsed[ELAPSED_W-1:0];
  wire [1:0] pad = 2'd0 - p1_pay_reg[1:0];
  wire [13:0] frame_bytes = {7'd0, rd_ipv6 ? IPV6_HDR_END : IPV4_HDR_END} + {8'd0, ext_bytes(
      p1_opcode_reg
  )} + {1'b0, p1_pay_reg} + {12'd0, pad} + `DN_ICRC_BYTES;

  // ==========================================================================
  // Stage 2: refill, charge and decision
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      p2_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid_reg;
    end
  end

  always @(posedge clk) begin
    p2_kind_reg            <= p1_kind_reg;
    p2_slot_reg            <= p1_slot_reg;
    p2_tokens_reg          <= rd_tokens;
    p2_rate_reg            <= rd_rate;
    p2_ipv6_reg            <= rd_ipv6;
    p2_elapsed_reg         <= elapsed_clamped;
    p2_frame_reg           <= frame_bytes;
    p2_conn_rate_reg       <= p1_conn_rate_reg;
    p2_conn_ipv6_reg       <= p1_conn_ipv6_reg;
    p2_fill_reg            <= p1_fill_reg;
    p2_override_reg        <= p1_override_reg;
    p2_override_tokens_reg <= p1_override_tokens_reg;
  end

  // Tokens are refilled by the ticks since the record was written, up to 16
  // ticks' worth. A QP without a rate keeps its count as it is. Counts are
  // two's complement.
  localparam SUM_W = TOKENS_W + 2;

  wire [28:0] gain = {7'd0, p2_rate_reg, 6'd0} * {22'd0, p2_elapsed_reg};
  wire [25:0] cap = {p2_rate_reg, 10'd0};
  wire [SUM_W-1:0] sum = {{2{p2_tokens_reg[TOKENS_W-1]}}, p2_tokens_reg} + {1'b0, gain};
  wire limited_now = (p2_rate_reg != {RATE_W{1'b0}});
  wire over_cap = limited_now && !sum[SUM_W-1] && (sum[SUM_W-2:0] > {3'd0, cap});
  wire [TOKENS_W-1:0] tokens_now = over_cap ? {2'd0, cap} : sum[TOKENS_W-1:0];
  wire [TOKENS_W-1:0] tokens_charged = tokens_now - {14'd0, p2_frame_reg};
  wire [TOKENS_W-1:0] tokens_after = (p2_kind_reg == EV_CHARGE) ? tokens_charged : tokens_now;
  wire positive = !tokens_after[TOKENS_W-1] && (tokens_after != {TOKENS_W{1'b0}});

  // fill tokens saturated to the record width
  wire fill_high = !p2_fill_reg[31] && (p2_fill_reg[30:TOKENS_W-1] != {(32 - TOKENS_W) {1'b0}});
  wire fill_low = p2_fill_reg[31] && (p2_fill_reg[30:TOKENS_W-1] != {(32 - TOKENS_W) {1'b1}});
  wire [TOKENS_W-1:0] fill_tokens = fill_high ? {1'b0, {(TOKENS_W - 1) {1'b1}}} :
                                    fill_low ? {1'b1, {(TOKENS_W - 1) {1'b0}}} :
                                    p2_fill_reg[TOKENS_W-1:0];

  // A QP released in the cycle in which its head is popped is left held
  // without a stop and is checked again at once, as if its wheel bucket had
  // come round, which releases it. This keeps the pop off the wake queue's
  // and the flags' timing paths. A second such QP while one waits goes on
  // the wheel for the next tick.
  wire p2_stopped = stop_padded[p2_slot_reg];
  wire p2_held = held_padded[p2_slot_reg];
  wire coincide = hold_pop && (hold_slot == p2_slot_reg);
  reg release_now;
  reg park_now;
  reg write_now;
  reg [REC_W-1:0] write_data;

  always @(*) begin
    release_now = 1'b0;
    park_now    = 1'b0;
    write_now   = 1'b0;
    write_data  = {p2_ipv6_reg, p2_rate_reg, now_reg, tokens_after};
    if (p2_valid_reg) begin
      case (p2_kind_reg)
        EV_CONN: begin
          write_now  = 1'b1;
          write_data = {p2_conn_ipv6_reg, p2_conn_rate_reg, now_reg, tokens_now};
        end
        EV_QPERR: begin
          release_now = p2_stopped;
        end
        EV_CHARGE: begin
          write_now   = limited_now;
          release_now = !limited_now || positive;
          park_now    = limited_now && !positive;
        end
        EV_FIRE: begin
          write_now   = p2_stopped && limited_now;
          release_now = (p2_stopped && (!limited_now || positive)) || (!p2_stopped && p2_held);
          park_now    = p2_stopped && limited_now && !positive;
        end
        default: begin
        end
      endcase
    end
  end

  assign rec_wr_en   = init_busy_reg || write_now || fill2_valid_reg;
  assign rec_wr_data = fill2_valid_reg ? {1'b0, {RATE_W{1'b0}}, now_reg, fill_tokens} : write_data;

  // ==========================================================================
  // Flags
  // ==========================================================================
  // Later lines win, so a charge in the cycle of a release stops the QP
  // again, and a pop in the cycle of a release leaves the QP held.
  reg [CSLOTS-1:0] limited_next;
  reg [CSLOTS-1:0] stop_next;
  reg [CSLOTS-1:0] held_next;

  always @(*) begin
    limited_next = limited_reg;
    stop_next    = stop_reg;
    held_next    = held_reg;
    if (fill2_valid_reg) begin
      limited_next[fill2_slot_reg] = 1'b0;
      stop_next[fill2_slot_reg]    = 1'b0;
      held_next[fill2_slot_reg]    = 1'b0;
    end
    if (p2_valid_reg && (p2_kind_reg == EV_CONN)) begin
      limited_next[p2_slot_reg] = (p2_conn_rate_reg != {RATE_W{1'b0}});
    end
    if (release_now) begin
      stop_next[p2_slot_reg] = 1'b0;
      held_next[p2_slot_reg] = 1'b0;
    end
    if (hold_pop) begin
      held_next[hold_slot] = 1'b1;
    end
    if (charge_limited) begin
      stop_next[charge_cslot] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      limited_reg <= {CSLOTS{1'b0}};
      stop_reg    <= {CSLOTS{1'b0}};
      held_reg    <= {CSLOTS{1'b0}};
    end else begin
      limited_reg <= limited_next;
      stop_reg    <= stop_next;
      held_reg    <= held_next;
    end
  end

  // ==========================================================================
  // Gathers
  // ==========================================================================
  reg [31:0] gather_tokens_reg;

  always @(posedge clk) begin
    if (rst) begin
      gather_tokens_reg <= 32'd0;
    end else begin
      gather_tokens_reg <= p2_override_reg ? p2_override_tokens_reg :
                           {{(32 - TOKENS_W) {tokens_now[TOKENS_W-1]}}, tokens_now};
    end
  end

  assign m_gather_tokens = gather_tokens_reg;

  // ==========================================================================
  // Wake queue
  // ==========================================================================
  dn_fifo #(
      .WIDTH(CSLOT_W),
      .DEPTH(WAKE_DEPTH)
  ) u_wake_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(release_now && p2_held),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (p2_slot_reg),
      .m_valid(m_wake_valid),
      .m_ready(m_wake_ready),
      .m_data (m_wake_cslot),
      .count  (wake_count)
  );

  // ==========================================================================
  // Stage 3: wake time
  // ==========================================================================
  // The wait is rounded up with the rate cut to its leading power of two,
  // so a QP never wakes before its tokens turn positive. Waking late costs
  // nothing, because the tokens go on filling meanwhile and even the longest
  // wait stays under the 16-tick burst.
  reg     [DEFICIT_W-1:0] deficit_reg;
  reg     [          4:0] shift_reg;
  reg     [          4:0] rate_msb;
  integer                 b;

  always @(*) begin
    rate_msb = 5'd0;
    for (b = 0; b < RATE_W; b = b + 1) begin
      if (p2_rate_reg[b]) begin
        rate_msb = b[4:0];
      end
    end
  end

  wire [TOKENS_W-1:0] shortfall = {{(TOKENS_W - 1) {1'b0}}, 1'b1} - tokens_after;

  wire                recheck_free = !recheck_valid_reg || recheck_take;

  always @(posedge clk) begin
    if (rst) begin
      recheck_valid_reg <= 1'b0;
    end else if (release_now && coincide && recheck_free) begin
      recheck_valid_reg <= 1'b1;
      recheck_slot_reg  <= p2_slot_reg;
    end else if (recheck_take) begin
      recheck_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wait_valid_reg <= 1'b0;
    end else begin
      wait_valid_reg <= park_now || (release_now && coincide && !recheck_free);
    end
    wait_slot_reg <= p2_slot_reg;
    shift_reg <= rate_msb + 5'd6;
    deficit_reg   <= positive ? {DEFICIT_W{1'b0}} :
                     (shortfall[TOKENS_W-1:DEFICIT_W] != {(TOKENS_W - DEFICIT_W) {1'b0}}) ?
                     {DEFICIT_W{1'b1}} : shortfall[DEFICIT_W-1:0];
  end

  // ticks to wait, one to 255
  localparam ROUND_W = DEFICIT_W + 22;
  localparam [ROUND_W-1:0] LAST_WAIT = BUCKETS - 1;
  localparam [ROUND_W-1:0] ONE = 1;

  wire [ROUND_W-1:0] rounded = ({22'd0, deficit_reg} + (ONE << shift_reg) - ONE) >> shift_reg;
  assign wait_ticks = (rounded > LAST_WAIT) ? LAST_WAIT[7:0] :
                                  (rounded == {ROUND_W{1'b0}}) ? 8'd1 : rounded[7:0];

endmodule
