// ----------------------------------------------------------------------------
// tb.sv
// WQE prefetcher unit test against ring and doorbell models
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
`include "dn_defs.vh"

module tb;
  import dn_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int QPS = 160;
  localparam int TIMEOUT = 40000;
  localparam int CLASS_MAX = 384;
  localparam logic [63:0] RING_BASE = 64'h0000_0100_0000_0000;

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.5625 clk = ~clk;

  logic [    `DN_CFG_W-1:0] cfg = '0;
  wire                      init_done;
  logic                     s_act_valid;
  wire                      s_act_ready;
  logic [    `DN_ACT_W-1:0] s_act_data;
  wire                      m_actreq_valid;
  logic                     m_actreq_ready;
  wire  [ `DN_ACTREQ_W-1:0] m_actreq_data;
  wire                      m_wctx_valid;
  logic                     m_wctx_ready;
  wire  [ `DN_CTXREQ_W-1:0] m_wctx_data;
  logic                     s_wctx_rsp_valid;
  logic [ `DN_CTXRSP_W-1:0] s_wctx_rsp_data;
  wire                      m_wunpin_valid;
  wire  [  `DN_UNPIN_W-1:0] m_wunpin_data;
  logic                     s_dynfill_valid;
  logic [`DN_DYNFILL_W-1:0] s_dynfill_data;
  logic                     s_dyngather_valid;
  logic [  `DN_CSLOT_W-1:0] s_dyngather_data;
  wire  [`DN_QPC_DYN_W-1:0] m_gather_data;
  logic                     s_qperr_valid;
  logic [  `DN_QPERR_W-1:0] s_qperr_data;
  wire                      m_wqev_valid;
  logic                     m_wqev_ready;
  wire  [   `DN_WQEV_W-1:0] m_wqev_data;
  logic                     s_swrd_valid;
  wire                      s_swrd_ready;
  logic [  `DN_WSLOT_W-1:0] s_swrd_data;
  wire                      m_swrd_rsp_valid;
  wire  [    `DN_WQE_W-1:0] m_swrd_rsp_data;
  logic                     s_lwrd_valid;
  wire                      s_lwrd_ready;
  logic [  `DN_WSLOT_W-1:0] s_lwrd_data;
  wire                      m_lwrd_rsp_valid;
  wire  [    `DN_WQE_W-1:0] m_lwrd_rsp_data;
  logic                     s_wfree_valid;
  wire                      s_wfree_ready;
  logic [  `DN_WFREE_W-1:0] s_wfree_data;
  wire                      m_wqerd_valid;
  logic                     m_wqerd_ready;
  wire  [  `DN_RDREQ_W-1:0] m_wqerd_data;
  logic                     s_wqerd_rsp_valid;
  logic [  `DN_RDDAT_W-1:0] s_wqerd_rsp_data;
  wire  [`DN_NUM_CLASS-1:0] slot_short;
  wire                      m_touch_valid;
  wire  [   `DN_KREQ_W-1:0] m_touch_data;

  dn_wqe dut (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done),
      .s_act_valid      (s_act_valid),
      .s_act_ready      (s_act_ready),
      .s_act_data       (s_act_data),
      .m_actreq_valid   (m_actreq_valid),
      .m_actreq_ready   (m_actreq_ready),
      .m_actreq_data    (m_actreq_data),
      .m_wctx_valid     (m_wctx_valid),
      .m_wctx_ready     (m_wctx_ready),
      .m_wctx_data      (m_wctx_data),
      .s_wctx_rsp_valid (s_wctx_rsp_valid),
      .s_wctx_rsp_data  (s_wctx_rsp_data),
      .m_wunpin_valid   (m_wunpin_valid),
      .m_wunpin_data    (m_wunpin_data),
      .s_dynfill_valid  (s_dynfill_valid),
      .s_dynfill_data   (s_dynfill_data),
      .s_dyngather_valid(s_dyngather_valid),
      .s_dyngather_data (s_dyngather_data),
      .m_gather_data    (m_gather_data),
      .s_qperr_valid    (s_qperr_valid),
      .s_qperr_data     (s_qperr_data),
      .m_wqev_valid     (m_wqev_valid),
      .m_wqev_ready     (m_wqev_ready),
      .m_wqev_data      (m_wqev_data),
      .s_swrd_valid     (s_swrd_valid),
      .s_swrd_ready     (s_swrd_ready),
      .s_swrd_data      (s_swrd_data),
      .m_swrd_rsp_valid (m_swrd_rsp_valid),
      .m_swrd_rsp_data  (m_swrd_rsp_data),
      .s_lwrd_valid     (s_lwrd_valid),
      .s_lwrd_ready     (s_lwrd_ready),
      .s_lwrd_data      (s_lwrd_data),
      .m_lwrd_rsp_valid (m_lwrd_rsp_valid),
      .m_lwrd_rsp_data  (m_lwrd_rsp_data),
      .s_wfree_valid    (s_wfree_valid),
      .s_wfree_ready    (s_wfree_ready),
      .s_wfree_data     (s_wfree_data),
      .m_wqerd_valid    (m_wqerd_valid),
      .m_wqerd_ready    (m_wqerd_ready),
      .m_wqerd_data     (m_wqerd_data),
      .s_wqerd_rsp_valid(s_wqerd_rsp_valid),
      .s_wqerd_rsp_data (s_wqerd_rsp_data),
      .m_touch_valid    (m_touch_valid),
      .m_touch_data     (m_touch_data),
      .slot_short       (slot_short)
  );

  bind dn_wqe dn_wqe_chk u_chk (
      .*,
      .fetch_valid(u_fetch.fe_valid_reg),
      .spare_valid(u_fetch.spare_valid),
      .free_use_zero(use_f == 9'd0),
      .class_use({
        class_use_reg[7],
        class_use_reg[6],
        class_use_reg[5],
        class_use_reg[4],
        class_use_reg[3],
        class_use_reg[2],
        class_use_reg[1],
        class_use_reg[0]
      })
  );

  // ==========================================================================
  // Model state
  // ==========================================================================
  dn_rand rng;
  int     errors = 0;
  longint cycle = 0;

  typedef struct {
    int          cslot;
    int          cls;
    int          budget;
    int          depth;
    int          log_size;
    logic [63:0] base;
    int          pi;
    int          next_announce;
    int          freed;
    int          fetch_start;
    bit          active;
    bit          in_error;
    bit          sends;
    longint      error_cycle;
    int          held;
    int          retry_pct;
  } qp_t;
  qp_t qp[QPS];
  int cslot_qp[`DN_CSLOTS];
  int long_pins[`DN_CSLOTS];
  bit slot_busy[`DN_WSLOTS];
  int slot_qp[`DN_WSLOTS];
  int slot_index[`DN_WSLOTS];
  int class_held[8];
  int total_held = 0;
  longint fetch_cycle[int];

  int announced = 0;
  int flushed_seen = 0;
  int sets_seen = 0;
  int budget_clears = 0;
  int pi_clears = 0;
  int idle_clears = 0;
  int held_answers = 0;
  int retries_sent = 0;
  int gathers_done = 0;
  int body_checks = 0;

  // park phase
  int park_q = -1;
  bit parked = 1'b0;
  longint park_cycle = 0;
  int stale_seen = 0;
  int park_held[$];
  logic [`DN_WFREE_W-1:0] notices[$];

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $error("[%0d] %s", cycle, text);
  endfunction

  function automatic logic [`DN_WQE_W-1:0] wqe_body(int q, int index);
    logic [`DN_WQE_W-1:0] body = '0;
    body[`DN_WQE_OP]    = 8'((q + index) % 7);
    body[`DN_WQE_FLAGS] = 8'((q * 3 + index) % 8);
    body[`DN_WQE_IMM]   = {16'(q), 16'(index)};
    body[`DN_WQE_RADDR] = {32'(index * 977), 32'(q)};
    body[1023:960]      = {32'(q), 32'(index)};
    // first SGE, pairs of WQEs share a key and buffer
    body[`DN_WQE_NUM_SGE] = 8'((q + index / 3) % 3);
    body[`DN_WQE_SGE_BASE+:128] = {
      32'(q * 4096 + index / 2),
      32'((index % 5 == 4) ? 0 : 64 * (index % 7) + 1),
      64'h0000_0300_0000_0000 + (64'(q) << 24) + 64'(index / 2) * 64'h1_0000 + 64'(index % 2) * 64
    };
    return body;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Doorbell manager model
  // ==========================================================================
  typedef struct {
    longint                  due;
    logic [`DN_ACTREQ_W-1:0] data;
  } actreq_t;
  actreq_t actreqs           [$];
  int      act_pointer = 0;
  int      actreq_delay = 20;
  bit      doorbells = 1'b0;
  int      post_pct = 30;
  int      post_qps = QPS;

  always @(posedge clk) begin
    if (rst) begin
      s_act_valid    <= 1'b0;
      m_actreq_ready <= 1'b0;
      actreqs.delete();
    end else begin
      // active bit requests land late, in order
      if (m_actreq_valid && m_actreq_ready) begin
        actreq_t item;
        item.due  = cycle + rng.range(1, actreq_delay);
        item.data = m_actreq_data;
        actreqs.push_back(item);
      end
      m_actreq_ready <= rng.percent(70);
      if (actreqs.size() != 0 && actreqs[0].due <= cycle) begin
        automatic logic [`DN_ACTREQ_W-1:0] req = actreqs[0].data;
        automatic int q = int'(req[`DN_ACTREQ_QPN]);
        void'(actreqs.pop_front());
        case (req[`DN_ACTREQ_OP])
          `DN_ACTOP_CLEAR_IF_PI: begin
            pi_clears++;
            if (int'(req[`DN_ACTREQ_PI]) == (qp[q].pi & 16'hffff)) qp[q].active = 1'b0;
          end
          `DN_ACTOP_CLEAR_BUDGET: begin
            budget_clears++;
            qp[q].active = 1'b0;
          end
          `DN_ACTOP_SET: begin
            sets_seen++;
            qp[q].active = 1'b1;
          end
          `DN_ACTOP_CLEAR_IDLE: begin
            idle_clears++;
            if (int'(req[`DN_ACTREQ_PI]) == (qp[q].pi & 16'hffff) && !qp[q].sends) begin
              qp[q].active = 1'b0;
            end
          end
          default: fail("unknown active request");
        endcase
      end

      // posts
      if (doorbells && rng.percent(post_pct)) begin
        automatic int q = rng.below(post_qps);
        if (qp[q].pi - qp[q].freed < (1 << qp[q].log_size) - 1) begin
          qp[q].pi++;
          qp[q].active = 1'b1;
        end
      end

      // active QPs in round-robin order
      if (!s_act_valid || s_act_ready) begin
        s_act_valid <= 1'b0;
        for (int k = 0; k < QPS; k++) begin
          automatic int q = (act_pointer + k) % QPS;
          if (qp[q].active) begin
            s_act_valid <= 1'b1;
            s_act_data  <= {16'(qp[q].pi), 14'(q)};
            act_pointer = q + 1;
            break;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Context cache model
  // ==========================================================================
  typedef struct {
    longint                  due;
    logic [`DN_CTXREQ_W-1:0] req;
  } ctx_t;
  ctx_t ctxs[$];
  int   ctx_delay_max = 30;

  always @(posedge clk) begin
    s_wctx_rsp_valid <= 1'b0;
    if (rst) begin
      ctxs.delete();
      m_wctx_ready <= 1'b0;
    end else begin
      if (m_wctx_valid && m_wctx_ready) begin
        ctx_t item;
        item.due = cycle + rng.range(3, ctx_delay_max);
        item.req = m_wctx_data;
        if (m_wctx_data[`DN_CTXREQ_PIN] != `DN_PIN_LONG) fail("prefetcher pin is not long");
        ctxs.push_back(item);
      end
      m_wctx_ready <= rng.percent(75);
      if (ctxs.size() != 0) begin
        automatic int pick = rng.below(ctxs.size());
        if (ctxs[pick].due <= cycle) begin
          automatic logic [`DN_CTXRSP_W-1:0] rsp = '0;
          automatic logic [`DN_QPC_CONN_W-1:0] conn = '0;
          automatic int q = int'(ctxs[pick].req[`DN_CTXREQ_QPN]);
          rsp[`DN_CTXRSP_TAG] = ctxs[pick].req[`DN_CTXREQ_TAG];
          rsp[`DN_CTXRSP_QPN] = 14'(q);
          if (q >= QPS) begin
            rsp[`DN_CTXRSP_STATUS] = `DN_CTXS_NO_QP;
          end else if (rng.percent(qp[q].retry_pct)) begin
            rsp[`DN_CTXRSP_STATUS] = `DN_CTXS_RETRY;
            retries_sent++;
          end else begin
            rsp[`DN_CTXRSP_STATUS]    = `DN_CTXS_OK;
            rsp[`DN_CTXRSP_CSLOT]     = 11'(qp[q].cslot);
            rsp[`DN_CTXRSP_STATE]     = qp[q].in_error ? `DN_QPS_ERROR :
                                        qp[q].sends ? `DN_QPS_RTS :
                                        q[0] ? `DN_QPS_RTR : `DN_QPS_INIT;
            if (!qp[q].in_error && !qp[q].sends) held_answers++;
            conn[`DN_QPC_SQ_BASE]     = qp[q].base;
            conn[`DN_QPC_SQ_LOG]      = 4'(qp[q].log_size);
            conn[`DN_QPC_CLASS]       = 3'(qp[q].cls);
            conn[`DN_QPC_PREFETCH]    = 4'(qp[q].depth);
            conn[`DN_QPC_SLOT_BUDGET] = 8'(qp[q].budget);
            rsp[`DN_CTXRSP_CONN]      = conn;
            long_pins[qp[q].cslot]++;
          end
          s_wctx_rsp_valid <= 1'b1;
          s_wctx_rsp_data  <= rsp;
          ctxs.delete(pick);
        end
      end
      if (m_wunpin_valid) begin
        automatic int slot = int'(m_wunpin_data[`DN_UNPIN_CSLOT]);
        if (m_wunpin_data[`DN_UNPIN_PIN] != `DN_PIN_LONG) fail("unpin is not long");
        if (long_pins[slot] == 0) fail($sformatf("unpin of slot %0d without a pin", slot));
        else long_pins[slot]--;
      end
    end
  end

  // ==========================================================================
  // Host ring model
  // ==========================================================================
  typedef struct {
    longint due;
    int     q;
    int     index;
    int     beats;
    int     sent;
    int     user;
  } burst_t;
  burst_t bursts              [$];
  int     read_delay_max = 60;

  always @(posedge clk) begin
    s_wqerd_rsp_valid <= 1'b0;
    if (rst) begin
      bursts.delete();
      m_wqerd_ready <= 1'b0;
    end else begin
      if (m_wqerd_valid && m_wqerd_ready) begin
        automatic logic [63:0] addr = m_wqerd_data[`DN_RDREQ_ADDR];
        automatic int beats = int'(m_wqerd_data[`DN_RDREQ_BEATS]);
        automatic int q = int'((addr - RING_BASE) >> 20);
        automatic burst_t item;
        automatic int slot;
        if (q < 0 || q >= QPS) begin
          fail($sformatf("WQE read outside the rings 0x%0h", addr));
        end else begin
          slot = int'((addr - qp[q].base) >> 7);
          if (addr[6:0] != 0) fail("unaligned WQE read");
          if (beats < 1 || beats > 4) fail("burst length");
          if ((addr >> 9) != ((addr + 128 * beats - 1) >> 9)) fail("burst crosses 512 bytes");
          if (slot + beats > (1 << qp[q].log_size)) fail("burst runs past the ring end");
          if (!qp[q].sends && !qp[q].in_error) fail($sformatf("QP %0d fetched outside RTS", q));
          // the index is the one after everything already fetched for this QP
          item.q     = q;
          item.index = qp[q].fetch_start;
          if ((item.index & ((1 << qp[q].log_size) - 1)) != slot) begin
            fail($sformatf("QP %0d fetch at ring slot %0d, expected index %0d", q, slot, item.index
                 ));
          end
          if (q == park_q && parked && cycle > park_cycle + 2) begin
            fail($sformatf("QP %0d fetched while parked", q));
          end
          qp[q].fetch_start += beats;
          if (qp[q].fetch_start - qp[q].pi > 0) fail($sformatf("QP %0d fetched past its PI", q));
          for (int b = 0; b < beats; b++) fetch_cycle[q*65536+((item.index+b)&16'hffff)] = cycle;
          item.beats = beats;
          item.sent  = 0;
          item.user  = int'(m_wqerd_data[`DN_RDREQ_USER]);
          item.due   = cycle + rng.range(5, read_delay_max);
          bursts.push_back(item);
        end
      end
      m_wqerd_ready <= rng.percent(80);
      if (bursts.size() != 0) begin
        automatic int pick = rng.below(bursts.size());
        if (bursts[pick].due <= cycle) begin
          automatic logic [`DN_RDDAT_W-1:0] beat = '0;
          automatic int index = bursts[pick].index + bursts[pick].sent;
          beat[`DN_RDDAT_DATA] = wqe_body(bursts[pick].q, index & 16'hffff);
          beat[`DN_RDDAT_BEAT] = 2'(bursts[pick].sent);
          beat[`DN_RDDAT_LAST] = bursts[pick].sent == bursts[pick].beats - 1;
          beat[`DN_RDDAT_USER] = 24'(bursts[pick].user);
          s_wqerd_rsp_valid <= 1'b1;
          s_wqerd_rsp_data  <= beat;
          bursts[pick].sent++;
          if (bursts[pick].sent == bursts[pick].beats) bursts.delete(pick);
        end
      end
    end
  end

  // ==========================================================================
  // Key touches
  // ==========================================================================
  // A landed SEND or WRITE with a first SGE of some length is touched in the
  // next cycle, unless its key and 64 KB window repeat the last touch's.
  int                      touches_seen = 0;
  bit                      touch_due = 1'b0;
  logic [`DN_KREQ_W-1:0]   touch_want;
  bit                      touch_last_valid = 1'b0;
  logic [31:0]             touch_last_key;
  logic [47:0]             touch_last_window;

  always @(posedge clk) begin
    if (rst) begin
      touch_due        = 1'b0;
      touch_last_valid = 1'b0;
    end else begin
      if (m_touch_valid !== touch_due) begin
        fail($sformatf("key touch %0b, want %0b", m_touch_valid, touch_due));
      end else if (touch_due) begin
        touches_seen++;
        if (m_touch_data !== touch_want) fail("key touch carries the wrong key, address or length");
      end
      touch_due = 1'b0;
      if (s_wqerd_rsp_valid) begin
        automatic logic [`DN_WQE_W-1:0] body = s_wqerd_rsp_data[`DN_RDDAT_DATA];
        automatic logic [127:0] sge = body[`DN_WQE_SGE_BASE+:128];
        automatic logic [3:0] op = body[3:0];
        if ((op == `DN_WOP_SEND || op == `DN_WOP_SEND_IMM || op == `DN_WOP_WRITE ||
             op == `DN_WOP_WRITE_IMM) && body[`DN_WQE_NUM_SGE] != 0 && sge[`DN_SGE_LEN] != 0 &&
            !(touch_last_valid && touch_last_key == sge[`DN_SGE_LKEY] &&
              touch_last_window == sge[63:16])) begin
          touch_due                   = 1'b1;
          touch_want                  = '0;
          touch_want[`DN_KREQ_KEY]    = sge[`DN_SGE_LKEY];
          touch_want[`DN_KREQ_VA]     = sge[`DN_SGE_ADDR];
          touch_want[`DN_KREQ_LEN]    = sge[`DN_SGE_LEN];
          touch_last_valid            = 1'b1;
          touch_last_key              = sge[`DN_SGE_LKEY];
          touch_last_window           = sge[63:16];
        end
      end
    end
  end

  // ==========================================================================
  // Scheduler model
  // ==========================================================================
  typedef struct {
    longint due;
    int     slot;
  } release_t;
  release_t frees              [$];
  int       hold_min = 5;
  int       hold_max = 80;
  int       body_slot_pipe     [3];
  bit       body_pipe          [3];
  bit       hold_class0 = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      m_wqev_ready  <= 1'b0;
      s_wfree_valid <= 1'b0;
      s_swrd_valid  <= 1'b0;
      s_lwrd_valid  <= 1'b0;
      frees.delete();
      body_pipe[0] = 1'b0;
      body_pipe[1] = 1'b0;
      body_pipe[2] = 1'b0;
    end else begin
      if (m_wqev_valid && m_wqev_ready) begin
        automatic logic [`DN_WQEV_W-1:0] ev = m_wqev_data;
        automatic int q = int'(ev[`DN_WQEV_QPN]);
        automatic int slot = int'(ev[`DN_WQEV_WSLOT]);
        automatic int index = int'(ev[`DN_WQEV_INDEX]);
        automatic logic [`DN_WQE_W-1:0] body = wqe_body(q, index);
        automatic
        longint
        fetched = fetch_cycle.exists(
            q * 65536 + index
        ) ? fetch_cycle[q*65536+index] : -1;
        announced++;
        if (q >= QPS) begin
          fail("announcement for an unknown QP");
        end else if (ev[`DN_WQEV_STALE]) begin
          automatic release_t item;
          stale_seen++;
          if (q != park_q || !parked) fail($sformatf("QP %0d WQE announced stale", q));
          if (slot_busy[slot]) fail($sformatf("slot %0d announced twice", slot));
          slot_busy[slot]  = 1'b1;
          slot_qp[slot]    = q;
          slot_index[slot] = index;
          qp[q].held++;
          class_held[qp[q].cls]++;
          total_held++;
          item.due  = cycle + rng.range(hold_min, hold_max);
          item.slot = slot;
          frees.push_back(item);
        end else begin
          if (q == park_q && parked) fail($sformatf("QP %0d announced while parked", q));
          if (index != (qp[q].next_announce & 16'hffff)) begin
            fail($sformatf("QP %0d announced index %0d, expected %0d", q, index, qp[q].next_announce
                 ));
          end
          qp[q].next_announce++;
          if (int'(ev[`DN_WQEV_CSLOT]) != qp[q].cslot) fail("announcement slot");
          if (ev[`DN_WQEV_OP] != body[`DN_WQE_OP] || ev[`DN_WQEV_FLAGS] != body[10:8] ||
              int'(ev[`DN_WQEV_CLASS]) != qp[q].cls) begin
            fail($sformatf("QP %0d index %0d announcement fields", q, index));
          end
          if (slot_busy[slot]) fail($sformatf("slot %0d announced twice", slot));
          if (long_pins[qp[q].cslot] == 0) fail($sformatf("QP %0d holds slots without a pin", q));
          if (ev[`DN_WQEV_FLUSHED]) flushed_seen++;
          if (qp[q].in_error && fetched > qp[q].error_cycle + 1 && !ev[`DN_WQEV_FLUSHED]) begin
            fail($sformatf("QP %0d index %0d fetched in ERROR is not flushed", q, index));
          end
          if (!qp[q].in_error && ev[`DN_WQEV_FLUSHED]) fail("flushed WQE of a healthy QP");
          slot_busy[slot]  = 1'b1;
          slot_qp[slot]    = q;
          slot_index[slot] = index;
          qp[q].held++;
          class_held[qp[q].cls]++;
          total_held++;
          if (qp[q].held > (qp[q].budget == 0 ? 1 : qp[q].budget))
            fail($sformatf("QP %0d over budget", q));
          if (class_held[qp[q].cls] > CLASS_MAX) fail("class over its share");
          if (q == park_q) begin
            park_held.push_back(slot);
          end else if (!(hold_class0 && qp[q].cls == 0)) begin
            automatic release_t item;
            item.due  = cycle + rng.range(hold_min, hold_max);
            item.slot = slot;
            frees.push_back(item);
          end
        end
      end
      m_wqev_ready <= rng.percent(80);

      // bodies read back through both ports
      if (!body_pipe[2] && (m_swrd_rsp_valid || m_lwrd_rsp_valid)) begin
        fail($sformatf("body read response without a request: send %0b, reliability %0b",
                       m_swrd_rsp_valid, m_lwrd_rsp_valid));
      end
      if (body_pipe[2]) begin
        automatic int slot = body_slot_pipe[2];
        if (!m_swrd_rsp_valid || !m_lwrd_rsp_valid) begin
          fail("body read response missing");
        end else if (slot_busy[slot]) begin
          automatic logic [`DN_WQE_W-1:0] body = wqe_body(slot_qp[slot], slot_index[slot]);
          body_checks++;
          if (m_swrd_rsp_data !== body || m_lwrd_rsp_data !== body) begin
            fail($sformatf(
                 "slot %0d body of QP %0d index %0d", slot, slot_qp[slot], slot_index[slot]));
          end
        end
      end
      body_pipe[2] = body_pipe[1];
      body_slot_pipe[2] = body_slot_pipe[1];
      body_pipe[1] = body_pipe[0];
      body_slot_pipe[1] = body_slot_pipe[0];
      body_pipe[0] = 1'b0;
      s_swrd_valid <= 1'b0;
      s_lwrd_valid <= 1'b0;
      if (rng.percent(50)) begin
        automatic int slot = rng.below(`DN_WSLOTS);
        if (slot_busy[slot]) begin
          s_swrd_valid <= 1'b1;
          s_lwrd_valid <= 1'b1;
          s_swrd_data  <= 9'(slot);
          s_lwrd_data  <= 9'(slot);
          body_pipe[0] = 1'b1;
          body_slot_pipe[0] = slot;
        end
      end

      // frees once nothing uses the slot
      if (!s_wfree_valid || s_wfree_ready) begin
        s_wfree_valid <= 1'b0;
        if (notices.size() != 0) begin
          s_wfree_valid <= 1'b1;
          s_wfree_data  <= notices.pop_front();
        end else if (frees.size() != 0) begin
          automatic int pick = rng.below(frees.size() < 4 ? frees.size() : 4);
          if (frees[pick].due <= cycle) begin
            automatic int slot = frees[pick].slot;
            automatic int q = slot_qp[slot];
            frees.delete(pick);
            s_wfree_valid <= 1'b1;
            s_wfree_data  <= {14'(q), 9'(slot)};
            slot_busy[slot] = 1'b0;
            qp[q].held--;
            qp[q].freed++;
            class_held[qp[q].cls]--;
            total_held--;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Dynamic half fill and gather
  // ==========================================================================
  int gather_q = -1;
  int gather_wait = 0;

  task automatic fill_slots();
    for (int q = 0; q < QPS; q++) begin
      automatic logic [`DN_QPC_DYN_W-1:0] dyn = '0;
      dyn[`DN_DYN_SQ_FETCH] = 16'(qp[q].next_announce);
      qp[q].fetch_start = qp[q].next_announce;
      @(posedge clk);
      s_dynfill_valid <= 1'b1;
      s_dynfill_data  <= {dyn, 11'(qp[q].cslot)};
    end
    @(posedge clk);
    s_dynfill_valid <= 1'b0;
  endtask

  // an idle QP's fetch index goes out and comes back as on an eviction
  bit gather_enable = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      s_dyngather_valid <= 1'b0;
      gather_q = -1;
    end else begin
      s_dyngather_valid <= 1'b0;
      if (gather_q >= 0) begin
        gather_wait++;
        if (gather_wait == `DN_DYN_GATHER_LAT + 1) begin
          if (int'(m_gather_data[`DN_DYN_SQ_FETCH]) != (qp[gather_q].fetch_start & 16'hffff)) begin
            fail($sformatf(
                 "gathered fetch index of QP %0d is %0d, model %0d",
                 gather_q,
                 m_gather_data[`DN_DYN_SQ_FETCH],
                 qp[gather_q].fetch_start
                 ));
          end
          if ((m_gather_data & ~({`DN_QPC_DYN_W{1'b0}} |{16'hffff, 64'h0})) != '0) begin
            fail("gather returned bits outside the fetch index");
          end
          gathers_done++;
          gather_q = -1;
        end
      end else if (gather_enable && rng.percent(5)) begin
        automatic int q = rng.below(QPS);
        if (long_pins[qp[q].cslot] == 0 && qp[q].held == 0 && ctxs.size() == 0) begin
          s_dyngather_valid <= 1'b1;
          s_dyngather_data  <= 11'(qp[q].cslot);
          gather_q = q;
          gather_wait = 0;
        end
      end
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic setup_qps(input int class0_share);
    for (int q = 0; q < QPS; q++) begin
      qp[q].cslot           = (q * 7) % `DN_CSLOTS;
      qp[q].cls             = rng.percent(class0_share) ? 0 : int'(rng.range(1, 7));
      qp[q].budget          = int'(rng.range(1, 8));
      qp[q].depth           = int'(rng.range(0, 15));
      qp[q].log_size        = int'(rng.range(2, 6));
      qp[q].base            = RING_BASE + (64'(q) << 20) + (64'(rng.below(8)) << 7);
      qp[q].pi              = 65530 + int'(rng.below(4));
      qp[q].next_announce   = qp[q].pi;
      qp[q].freed           = qp[q].pi;
      qp[q].fetch_start     = qp[q].pi;
      qp[q].active          = 1'b0;
      qp[q].in_error        = 1'b0;
      qp[q].sends           = 1'b1;
      qp[q].held            = 0;
      qp[q].retry_pct       = rng.percent(10) ? 30 : 0;
      cslot_qp[qp[q].cslot] = q;
    end
  endtask

  task automatic drain();
    int waited = 0;
    int pending;
    doorbells = 1'b0;
    do begin
      repeat (100) @(posedge clk);
      waited += 100;
      pending = 0;
      for (int q = 0; q < QPS; q++) begin
        if (qp[q].next_announce != qp[q].pi || qp[q].held != 0) pending++;
      end
    end while (pending != 0 && waited < TIMEOUT);
    if (pending != 0) begin
      for (int q = 0; q < QPS && q < 400; q++) begin
        if (qp[q].next_announce != qp[q].pi) begin
          fail($sformatf(
               "QP %0d stuck: pi %0d announced %0d held %0d active %0d",
               q,
               qp[q].pi,
               qp[q].next_announce,
               qp[q].held,
               qp[q].active
               ));
        end
      end
    end
    repeat (100) @(posedge clk);
    for (int s = 0; s < `DN_CSLOTS; s++) begin
      if (long_pins[s] != 0)
        fail($sformatf("slot %0d still pinned %0d times when idle", s, long_pins[s]));
    end
  endtask

  task automatic error_qp(input int q);
    @(posedge clk);
    qp[q].in_error    = 1'b1;
    qp[q].error_cycle = cycle;
    s_qperr_valid <= 1'b1;
    s_qperr_data  <= {11'(qp[q].cslot), 14'(q)};
    @(posedge clk);
    s_qperr_valid <= 1'b0;
  endtask

  task automatic send_notice(input logic [1:0] kind, input int q, input int index);
    logic [`DN_WFREE_W-1:0] notice = '0;
    notice[`DN_WFREE_KIND]  = kind;
    notice[`DN_WFREE_QPN]   = 14'(q);
    notice[`DN_WFREE_CSLOT] = 11'(qp[q].cslot);
    notice[`DN_WFREE_INDEX] = 16'(index);
    notices.push_back(notice);
    while (notices.size() != 0 || !(s_wfree_valid && s_wfree_ready)) @(posedge clk);
  endtask

  // A parked QP fetches nothing and keeps its long pin while its slots are
  // freed. Fetches in flight at the park come back stale, and the unpark
  // fetches again from the index it names.
  task automatic park_phase(input int q);
    int resume;
    park_q        = q;
    qp[q].budget  = 8;
    qp[q].depth   = 4;
    qp[q].log_size = 6;
    resume        = qp[q].next_announce;
    qp[q].pi += 4;
    qp[q].active = 1'b1;
    repeat (1500) @(posedge clk);
    if (park_held.size() != 4) fail($sformatf("QP %0d holds %0d WQEs before the park", q,
                                              park_held.size()));
    qp[q].pi += 4;
    qp[q].active = 1'b1;
    repeat (rng.range(0, 40)) @(posedge clk);
    send_notice(`DN_WFREEK_PARK, q, 0);
    repeat (3) @(posedge clk);
    park_cycle = cycle;
    parked = 1'b1;
    qp[q].pi += 2;
    qp[q].active = 1'b1;
    repeat (1500) @(posedge clk);
    if (qp[q].active) fail($sformatf("parked QP %0d still active", q));
    while (park_held.size() != 0) begin
      automatic release_t item;
      item.due  = cycle + rng.range(1, 20);
      item.slot = park_held.pop_front();
      frees.push_back(item);
    end
    repeat (500) @(posedge clk);
    if (qp[q].held != 0) fail($sformatf("parked QP %0d still holds %0d slots", q, qp[q].held));
    if (long_pins[qp[q].cslot] != 1) begin
      fail($sformatf("parked QP %0d holds %0d long pins, expected 1", q, long_pins[qp[q].cslot]));
    end
    park_q = -1;
    parked = 1'b0;
    qp[q].fetch_start   = resume;
    qp[q].next_announce = resume;
    qp[q].freed         = resume;
    send_notice(`DN_WFREEK_UNPARK, q, resume);
    drain();
    $display("park done: stale %0d, errors %0d", stale_seen, errors);
  endtask

  // the act stream is presented in the first cycle after reset
  task automatic leave_reset();
    rst <= 1'b0;
    @(posedge clk);
    if (s_act_ready || s_wfree_ready) fail("accepted in the first cycle after reset");
    while (!init_done) @(posedge clk);
  endtask

  initial begin
    automatic int seed = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom() % 1000000);
    rng = new(seed);
    s_dynfill_valid = 1'b0;
    s_qperr_valid = 1'b0;
    for (int s = 0; s < `DN_CSLOTS; s++) long_pins[s] = 0;
    for (int s = 0; s < `DN_WSLOTS; s++) slot_busy[s] = 1'b0;
    for (int c = 0; c < 8; c++) class_held[c] = 0;
    setup_qps(20);
    for (int q = 0; q < 8; q++) qp[q].active = 1'b1;
    repeat (5) @(posedge clk);
    leave_reset();
    fill_slots();

    // many QPs, budgets, bursts and ring wrap under backpressure
    doorbells = 1'b1;
    gather_enable = 1'b1;
    repeat (20000) @(posedge clk);
    drain();
    $display("traffic done: announced %0d sets %0d budget clears %0d errors %0d", announced,
             sets_seen, budget_clears, errors);

    // fast frees behind late clears: the budget-full wakeup race
    for (int q = 0; q < QPS; q++) begin
      qp[q].budget = 1 + (q % 2);
      qp[q].depth  = 4;
    end
    hold_min = 1;
    hold_max = 4;
    actreq_delay = 60;
    post_pct = 60;
    doorbells = 1'b1;
    repeat (20000) @(posedge clk);
    drain();
    $display("race done: announced %0d sets %0d budget clears %0d errors %0d", announced,
             sets_seen, budget_clears, errors);

    // Two QPs posted to at a high rate keep several visits each in flight,
    // answered out of order, so a visit can carry an older producer index
    // than the fetch index already reached.
    for (int q = 0; q < 2; q++) begin
      qp[q].budget = 8;
      qp[q].depth  = 15;
    end
    post_qps = 2;
    post_pct = 80;
    ctx_delay_max = 120;
    doorbells = 1'b1;
    repeat (8000) @(posedge clk);
    drain();
    post_qps = QPS;
    post_pct = 60;
    ctx_delay_max = 30;
    $display("stale visits done: announced %0d pi clears %0d errors %0d", announced, pi_clears,
             errors);

    // QPs outside RTS fetch nothing and stop being visited, and their posts
    // are fetched once they enter RTS, which sets their active bits
    for (int q = 0; q < QPS; q += 4) qp[q].sends = 1'b0;
    doorbells = 1'b1;
    repeat (6000) @(posedge clk);
    doorbells = 1'b0;
    repeat (3000) @(posedge clk);
    begin
      automatic int answers_before = held_answers;
      automatic int kept = 0;
      repeat (2000) @(posedge clk);
      if (held_answers != answers_before)
        fail($sformatf("%0d visits to QPs outside RTS with nothing new posted",
                       held_answers - answers_before));
      for (int q = 0; q < QPS; q += 4) begin
        if (qp[q].active) fail($sformatf("QP %0d outside RTS is still active", q));
        if (qp[q].pi != qp[q].next_announce) kept++;
        qp[q].sends  = 1'b1;
        qp[q].active = 1'b1;
      end
      if (kept == 0) fail("no QP outside RTS was left with a post");
      drain();
      $display("outside RTS done: %0d QPs kept posts, %0d answers, %0d idle clears, errors %0d",
               kept, held_answers, idle_clears, errors);
    end

    // QPs in ERROR keep being served, later posts included
    hold_min = 5;
    hold_max = 80;
    actreq_delay = 20;
    doorbells = 1'b1;
    repeat (2000) @(posedge clk);
    for (int q = 0; q < 10; q++) error_qp(q * 13);
    repeat (8000) @(posedge clk);
    drain();
    $display("error done: flushed %0d errors %0d", flushed_seen, errors);

    // one class stuck on a dead peer leaves other classes their slots
    for (int q = 0; q < QPS; q++) begin
      qp[q].in_error = 1'b0;
      qp[q].budget   = 4;
      qp[q].depth    = 4;
      qp[q].cls      = (q < 150) ? 0 : 1;
    end
    gather_enable = 1'b0;
    repeat (200) @(posedge clk);
    hold_class0 = 1'b1;
    for (int q = 0; q < 150; q++) begin
      qp[q].pi += 4;
      qp[q].active = 1'b1;
    end
    repeat (6000) @(posedge clk);
    if (class_held[0] > CLASS_MAX) fail("class 0 above its share");
    if (class_held[0] < CLASS_MAX - 8)
      fail($sformatf("class 0 holds only %0d slots", class_held[0]));
    for (int q = 150; q < QPS; q++) begin
      qp[q].pi += 3;
      qp[q].active = 1'b1;
    end
    repeat (3000) @(posedge clk);
    for (int q = 150; q < QPS; q++) begin
      if (qp[q].next_announce != qp[q].pi) fail($sformatf("class 1 QP %0d starved by class 0", q));
    end
    if (slot_short != 8'h01) fail($sformatf("classes short of slots %02h, expected 01", slot_short));
    $display("isolation done: class 0 holds %0d, errors %0d", class_held[0], errors);

    // release class 0 and reset in mid-traffic
    hold_class0 = 1'b0;
    for (int s = 0; s < `DN_WSLOTS; s++) begin
      if (slot_busy[s]) begin
        automatic release_t item;
        item.due  = cycle + rng.range(1, 50);
        item.slot = s;
        frees.push_back(item);
      end
    end
    doorbells = 1'b1;
    repeat (3000) @(posedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    doorbells = 1'b0;
    for (int q = 0; q < QPS; q++) begin
      qp[q].freed  = qp[q].next_announce;
      qp[q].held   = 0;
      qp[q].active = qp[q].pi != qp[q].next_announce;
    end
    for (int s = 0; s < `DN_CSLOTS; s++) long_pins[s] = 0;
    for (int s = 0; s < `DN_WSLOTS; s++) slot_busy[s] = 1'b0;
    for (int c = 0; c < 8; c++) class_held[c] = 0;
    total_held = 0;
    leave_reset();
    fill_slots();
    doorbells = 1'b1;
    gather_enable = 1'b1;
    repeat (10000) @(posedge clk);
    drain();
    park_phase(5);

    $display(
        "announced %0d flushed %0d sets %0d budget clears %0d pi clears %0d retries %0d gathers %0d bodies %0d touches %0d",
        announced, flushed_seen, sets_seen, budget_clears, pi_clears, retries_sent, gathers_done,
        body_checks, touches_seen);
    if (touches_seen == 0) fail("no key touch was sent");
    if (errors != 0) $error("FAIL: %0d errors", errors);
    else $display("PASS");
    $finish;
  end

endmodule
