// ----------------------------------------------------------------------------
// tb.sv
// Context cache unit test against a QP table model
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
`include "dn_defs.vh"

module tb;
  import dn_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int CLIENTS = 4;
  localparam int CLI_WCTX = 0;
  localparam int CLI_SCTX = 1;
  localparam int CLI_CCTX = 2;
  localparam int CLI_RCTX = 3;
  localparam int POOL_SETS = 6;
  localparam int POOL_PER_SET = 16;
  localparam int POOL = POOL_SETS * POOL_PER_SET;
  localparam int TIMEOUT = 20000;
  localparam logic [63:0] QPC_BASE = 64'h0000_0040_0000_0000;

  int unsigned pool_sets[POOL_SETS] = '{3, 77, 200, 255, 0, 128};

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.5625 clk = ~clk;

  logic [     `DN_CFG_W-1:0] cfg;
  wire                       init_done;
  logic                      s_cmd_valid;
  logic [     `DN_CMD_W-1:0] s_cmd_data;
  wire                       cmd_done;
  wire  [               7:0] cmd_status;

  logic                      cli_valid         [CLIENTS];
  logic [  `DN_CTXREQ_W-1:0] cli_data          [CLIENTS];
  wire                       cli_ready         [CLIENTS];
  wire                       rsp_valid         [CLIENTS];
  wire  [  `DN_CTXRSP_W-1:0] rsp_data          [CLIENTS];

  logic                      unpin_valid       [      5];
  logic [   `DN_UNPIN_W-1:0] unpin_data        [      5];

  logic                      s_bconn_valid;
  wire                       s_bconn_ready;
  logic [   `DN_CSLOT_W-1:0] s_bconn_data;
  wire                       m_bconn_rsp_valid;
  wire  [`DN_QPC_CONN_W-1:0] m_bconn_rsp_data;
  logic                      s_rconn_valid;
  wire                       s_rconn_ready;
  logic [   `DN_CSLOT_W-1:0] s_rconn_data;
  wire                       m_rconn_rsp_valid;
  wire  [`DN_QPC_CONN_W-1:0] m_rconn_rsp_data;
  wire                       m_dynfill_valid;
  wire  [ `DN_DYNFILL_W-1:0] m_dynfill_data;
  wire                       m_dyngather_valid;
  wire  [   `DN_CSLOT_W-1:0] m_dyngather_data;
  logic [ `DN_QPC_DYN_W-1:0] s_gather_data;
  logic [     `DN_CSLOT_W:0] commit_held = '0;
  logic                      s_qpst_valid;
  wire                       s_qpst_ready;
  logic [    `DN_QPST_W-1:0] s_qpst_data;
  wire                       m_ctxrd_valid;
  logic                      m_ctxrd_ready;
  wire  [   `DN_RDREQ_W-1:0] m_ctxrd_data;
  logic                      s_ctxrd_rsp_valid;
  logic [   `DN_RDDAT_W-1:0] s_ctxrd_rsp_data;
  wire                       m_ctxwr_valid;
  logic                      m_ctxwr_ready;
  wire  [  `DN_WRBEAT_W-1:0] m_ctxwr_data;
  logic                      s_ctxwr_rsp_valid;
  logic [  `DN_WRDONE_W-1:0] s_ctxwr_rsp_data;

  dn_qpc dut (
      .clk              (clk),
      .rst              (rst),
      .cfg              (cfg),
      .init_done        (init_done),
      .s_cmd_valid      (s_cmd_valid),
      .s_cmd_data       (s_cmd_data),
      .cmd_done         (cmd_done),
      .cmd_status       (cmd_status),
      .s_wctx_valid     (cli_valid[CLI_WCTX]),
      .s_wctx_ready     (cli_ready[CLI_WCTX]),
      .s_wctx_data      (cli_data[CLI_WCTX]),
      .m_wctx_rsp_valid (rsp_valid[CLI_WCTX]),
      .m_wctx_rsp_data  (rsp_data[CLI_WCTX]),
      .s_sctx_valid     (cli_valid[CLI_SCTX]),
      .s_sctx_ready     (cli_ready[CLI_SCTX]),
      .s_sctx_data      (cli_data[CLI_SCTX]),
      .m_sctx_rsp_valid (rsp_valid[CLI_SCTX]),
      .m_sctx_rsp_data  (rsp_data[CLI_SCTX]),
      .s_cctx_valid     (cli_valid[CLI_CCTX]),
      .s_cctx_ready     (cli_ready[CLI_CCTX]),
      .s_cctx_data      (cli_data[CLI_CCTX]),
      .m_cctx_rsp_valid (rsp_valid[CLI_CCTX]),
      .m_cctx_rsp_data  (rsp_data[CLI_CCTX]),
      .s_rctx_valid     (cli_valid[CLI_RCTX]),
      .s_rctx_ready     (cli_ready[CLI_RCTX]),
      .s_rctx_data      (cli_data[CLI_RCTX]),
      .m_rctx_rsp_valid (rsp_valid[CLI_RCTX]),
      .m_rctx_rsp_data  (rsp_data[CLI_RCTX]),
      .s_wunpin_valid   (unpin_valid[0]),
      .s_wunpin_data    (unpin_data[0]),
      .s_bunpin_valid   (unpin_valid[1]),
      .s_bunpin_data    (unpin_data[1]),
      .s_xunpin_valid   (unpin_valid[2]),
      .s_xunpin_data    (unpin_data[2]),
      .s_punpin_valid   (unpin_valid[3]),
      .s_punpin_data    (unpin_data[3]),
      .s_cunpin_valid   (unpin_valid[4]),
      .s_cunpin_data    (unpin_data[4]),
      .s_bconn_valid    (s_bconn_valid),
      .s_bconn_ready    (s_bconn_ready),
      .s_bconn_data     (s_bconn_data),
      .m_bconn_rsp_valid(m_bconn_rsp_valid),
      .m_bconn_rsp_data (m_bconn_rsp_data),
      .s_rconn_valid    (s_rconn_valid),
      .s_rconn_ready    (s_rconn_ready),
      .s_rconn_data     (s_rconn_data),
      .m_rconn_rsp_valid(m_rconn_rsp_valid),
      .m_rconn_rsp_data (m_rconn_rsp_data),
      .m_dynfill_valid  (m_dynfill_valid),
      .m_dynfill_data   (m_dynfill_data),
      .m_dyngather_valid(m_dyngather_valid),
      .m_dyngather_data (m_dyngather_data),
      .s_gather_data    (s_gather_data),
      .commit_held      (commit_held),
      .s_qpst_valid     (s_qpst_valid),
      .s_qpst_ready     (s_qpst_ready),
      .s_qpst_data      (s_qpst_data),
      .m_ctxrd_valid    (m_ctxrd_valid),
      .m_ctxrd_ready    (m_ctxrd_ready),
      .m_ctxrd_data     (m_ctxrd_data),
      .s_ctxrd_rsp_valid(s_ctxrd_rsp_valid),
      .s_ctxrd_rsp_data (s_ctxrd_rsp_data),
      .m_ctxwr_valid    (m_ctxwr_valid),
      .m_ctxwr_ready    (m_ctxwr_ready),
      .m_ctxwr_data     (m_ctxwr_data),
      .s_ctxwr_rsp_valid(s_ctxwr_rsp_valid),
      .s_ctxwr_rsp_data (s_ctxwr_rsp_data)
  );

  bind dn_qpc dn_qpc_chk u_chk (.*);

  // ==========================================================================
  // Reference model state
  // ==========================================================================
  dn_rand                      rng;
  int                          errors = 0;
  longint                      cycle = 0;

  logic   [     `DN_QPC_W-1:0] host_line  [int];
  logic   [`DN_QPC_CONN_W-1:0] qp_conn    [int];
  logic   [ `DN_QPC_DYN_W-1:0] qp_dyn     [int];
  bit                          qp_valid   [int];
  int                          pool_qpn   [      POOL];

  // owners of the dynamic half, by slot
  logic   [ `DN_QPC_DYN_W-1:0] slot_dyn   [`DN_CSLOTS];
  int                          slot_qpn   [`DN_CSLOTS];
  int                          short_pins [`DN_CSLOTS];
  int                          long_pins  [`DN_CSLOTS];

  // outstanding lookups, by client and tag
  typedef struct {
    bit     busy;
    int     qpn;
    int     pin;
    bit     auto_release;
    longint issued;
  } request_t;
  request_t outstanding        [CLIENTS] [256];
  int       answer_status      [CLIENTS] [256];
  int       answer_slot        [CLIENTS] [256];
  int       reads_of           [int];
  int       outstanding_count  [CLIENTS];

  // statistics
  int       ok_count           [CLIENTS];
  int       retry_count        [CLIENTS];
  int       noqp_count = 0;
  int       writes_seen = 0;
  int       fills_seen = 0;
  int       wb_served = 0;
  int       merged_misses = 0;
  int       destroy_races = 0;
  int       kept_ways_runs = 0;

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $error("[%0d] %s", cycle, text);
  endfunction

  function automatic int qpn_of_dyn(logic [`DN_QPC_DYN_W-1:0] dyn);
    return int'(dyn[`DN_DYN_WR_RKEY] & 32'h3fff);
  endfunction

  function automatic logic [`DN_QPC_DYN_W-1:0] state_mask();
    logic [`DN_QPC_DYN_W-1:0] mask = '0;
    mask[`DN_DYN_STATE] = '1;
    return mask;
  endfunction

  // ==========================================================================
  // Host table model
  // ==========================================================================
  typedef struct {
    longint due;
    int     qpn;
    int     user;
  } host_read_t;
  typedef struct {
    longint                   due;
    int                       qpn;
    logic [`DN_QPC_DYN_W-1:0] dyn;
    int                       user;
  } host_write_t;

  host_read_t reads[$];
  host_write_t writes[$];
  logic [`DN_QPC_DYN_W-1:0] expected_writes[$];
  int read_ready_pct = 80;
  int write_ready_pct = 80;
  int write_latency = 20;
  bit host_hold = 1'b0;
  bit fail_write[int];
  bit write_failed[int];
  int failed_writes = 0;

  function automatic logic [`DN_QPC_W-1:0] new_line(int qpn, int state);
    logic [`DN_QPC_W-1:0] line;
    for (int w = 0; w < 32; w++) line[32*w+:32] = 32'(rng.next64());
    line[`DN_QPC_SQ_LOG]             = 4'd6;
    line[`DN_QPC_CLASS]              = 3'(qpn % 8);
    line[`DN_QPC_W-1:`DN_QPC_CONN_W] = '0;
    line[`DN_QPC_CONN_W+0+:24]       = 24'(rng.next64());
    line[`DN_QPC_CONN_W+256+:24]     = 24'(rng.next64());
    line[`DN_QPC_CONN_W+280+:3]      = 3'(state);
    line[`DN_QPC_CONN_W+480+:32]     = 32'(qpn);
    return line;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) begin
      $error("FAIL: watchdog at cycle %0d, errors %0d", cycle, errors);
      $finish;
    end
  end

  // reads
  always @(posedge clk) begin
    s_ctxrd_rsp_valid <= 1'b0;
    if (rst) begin
      reads.delete();
      m_ctxrd_ready <= 1'b0;
    end else begin
      if (m_ctxrd_valid && m_ctxrd_ready) begin
        host_read_t read;
        automatic logic [63:0] addr = m_ctxrd_data[`DN_RDREQ_ADDR];
        if (addr[6:0] != 0 || addr < QPC_BASE || m_ctxrd_data[`DN_RDREQ_BEATS] != 3'd1) begin
          fail($sformatf("bad context read 0x%0h", addr));
        end
        read.qpn = int'((addr - QPC_BASE) >> 7);
        reads_of[read.qpn] = reads_of.exists(read.qpn) ? reads_of[read.qpn] + 1 : 1;
        read.user = int'(m_ctxrd_data[`DN_RDREQ_USER]);
        read.due = cycle + rng.range(8, 60);
        reads.push_back(read);
      end
      m_ctxrd_ready <= rng.percent(read_ready_pct);
      if (reads.size() != 0 && !host_hold) begin
        automatic int pick = rng.below(reads.size());
        if (reads[pick].due <= cycle) begin
          automatic logic [`DN_RDDAT_W-1:0] beat = '0;
          automatic int qpn = reads[pick].qpn;
          if (!host_line.exists(qpn)) host_line[qpn] = new_line(qpn, `DN_QPS_RESET);
          beat[`DN_RDDAT_DATA] = host_line[qpn];
          beat[`DN_RDDAT_LAST] = 1'b1;
          beat[`DN_RDDAT_USER] = 24'(reads[pick].user);
          s_ctxrd_rsp_valid <= 1'b1;
          s_ctxrd_rsp_data  <= beat;
          reads.delete(pick);
        end
      end
    end
  end

  // writes, applied and answered in issue order
  always @(posedge clk) begin
    s_ctxwr_rsp_valid <= 1'b0;
    if (rst) begin
      writes.delete();
      m_ctxwr_ready <= 1'b0;
    end else begin
      if (m_ctxwr_valid && m_ctxwr_ready) begin
        host_write_t write;
        automatic logic [63:0] addr = m_ctxwr_data[`DN_WRBEAT_ADDR];
        automatic logic [127:0] strb = m_ctxwr_data[`DN_WRBEAT_STRB];
        writes_seen++;
        if (strb != {{64{1'b1}}, {64{1'b0}}}) fail($sformatf("write strobes %h", strb));
        if (addr[6:0] != 0 || m_ctxwr_data[`DN_WRBEAT_BEATS] != 3'd1 ||
            !m_ctxwr_data[`DN_WRBEAT_LAST]) begin
          fail("bad context write beat");
        end
        write.qpn  = int'((addr - QPC_BASE) >> 7);
        write.dyn  = m_ctxwr_data[`DN_QPC_W-1:`DN_QPC_CONN_W];
        write.user = int'(m_ctxwr_data[`DN_WRBEAT_USER]);
        write.due  = cycle + write_latency + rng.below(8);
        if (expected_writes.size() == 0) begin
          fail("write-back without an eviction");
        end else begin
          automatic logic [`DN_QPC_DYN_W-1:0] expect_dyn = expected_writes.pop_front();
          if (write.dyn !== expect_dyn) begin
            fail($sformatf(
                 "write-back of QP %0d carries %h, gathered %h",
                 write.qpn,
                 write.dyn[63:0],
                 expect_dyn[63:0]
                 ));
          end
          if (qpn_of_dyn(write.dyn) != write.qpn) fail("write-back to the wrong line");
        end
        writes.push_back(write);
      end
      m_ctxwr_ready <= rng.percent(write_ready_pct);
      if (writes.size() != 0 && writes[0].due <= cycle) begin
        automatic logic [`DN_QPC_W-1:0] line = host_line[writes[0].qpn];
        automatic bit failing = fail_write.exists(writes[0].qpn);
        line[`DN_QPC_W-1:`DN_QPC_CONN_W] = writes[0].dyn;
        if (!failing) host_line[writes[0].qpn] = line;
        else begin
          failed_writes++;
          write_failed[writes[0].qpn] = 1'b1;
        end
        s_ctxwr_rsp_valid <= 1'b1;
        s_ctxwr_rsp_data  <= `DN_WRDONE_W'(writes[0].user);
        s_ctxwr_rsp_data[`DN_WRDONE_ERR] <= failing;
        void'(writes.pop_front());
      end
    end
  end

  // ==========================================================================
  // Owners of the dynamic half
  // ==========================================================================
  logic                     gather_pipe_valid    [3];
  logic [`DN_QPC_DYN_W-1:0] gather_pipe_data     [3];
  bit                       modify_gather = 1'b0;
  int                       held_watch_slot = -1;
  int                       held_watch_gathers = 0;

  always @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < `DN_CSLOTS; s++) begin
        slot_qpn[s]   = -1;
        short_pins[s] = 0;
        long_pins[s]  = 0;
      end
      for (int k = 0; k < 3; k++) gather_pipe_valid[k] <= 1'b0;
      expected_writes.delete();
    end else begin
      if (m_dynfill_valid) begin
        automatic int slot = int'(m_dynfill_data[`DN_DYNFILL_CSLOT]);
        automatic logic [`DN_QPC_DYN_W-1:0] dyn = m_dynfill_data[`DN_DYNFILL_DATA];
        automatic int qpn = qpn_of_dyn(dyn);
        fills_seen++;
        if (!qp_dyn.exists(qpn)) begin
          fail($sformatf("fill of unknown QP %0d", qpn));
        end else if ((dyn & ~state_mask()) !== (qp_dyn[qpn] & ~state_mask())) begin
          fail($sformatf(
               "fill of QP %0d slot %0d has %h, model %h", qpn, slot, dyn[63:0], qp_dyn[qpn][63:0]
               ));
        end
        if (short_pins[slot] != 0 || long_pins[slot] != 0) begin
          fail($sformatf("fill into pinned slot %0d", slot));
        end
        slot_dyn[slot] = dyn;
        slot_qpn[slot] = qpn;
      end
      gather_pipe_valid[0] <= m_dyngather_valid;
      if (m_dyngather_valid) begin
        automatic int slot = int'(m_dyngather_data);
        automatic logic [`DN_QPC_DYN_W-1:0] dyn = slot_dyn[slot];
        gather_pipe_data[0] <= dyn & ~state_mask();
        if (commit_held[`DN_CSLOT_W] && commit_held[`DN_CSLOT_W-1:0] == 11'(slot)) begin
          fail($sformatf("gather of slot %0d while its commit write is held", slot));
        end
        if (slot == held_watch_slot) held_watch_gathers++;
        if (short_pins[slot] != 0 || long_pins[slot] != 0) begin
          if (!modify_gather) fail($sformatf("gather of pinned slot %0d", slot));
        end
        if (!modify_gather) begin
          if (slot_qpn[slot] < 0) fail($sformatf("gather of empty slot %0d", slot));
          else
            expected_writes.push_back(
                (dyn & ~state_mask()) | (qp_dyn[slot_qpn[slot]] & state_mask()));
          slot_qpn[slot] = -1;
        end
      end
      for (int k = 1; k < 3; k++) begin
        gather_pipe_valid[k] <= gather_pipe_valid[k-1];
        gather_pipe_data[k]  <= gather_pipe_data[k-1];
      end
    end
  end

  assign s_gather_data = gather_pipe_valid[2] ? gather_pipe_data[2] : '0;

  // dynamic state moves on while a QP is pinned
  bit mutate_enable = 1'b0;

  always @(posedge clk) begin
    if (!rst && mutate_enable && rng.percent(20)) begin
      automatic int slot = rng.below(`DN_CSLOTS);
      if ((short_pins[slot] != 0 || long_pins[slot] != 0) && slot_qpn[slot] >= 0) begin
        automatic int qpn = slot_qpn[slot];
        slot_dyn[slot][`DN_DYN_SQ_PSN] = slot_dyn[slot][`DN_DYN_SQ_PSN] + 1;
        qp_dyn[qpn] = (slot_dyn[slot] & ~state_mask()) | (qp_dyn[qpn] & state_mask());
      end
    end
  end

  // ==========================================================================
  // Lookup clients
  // ==========================================================================
  bit traffic = 1'b0;
  int valid_pct = 50;
  int long_pct = 30;
  int stray_pct = 2;
  int hold_min = 5;
  int hold_max = 60;

  typedef struct {
    longint due;
    int     slot;
    int     pin;
  } unpin_t;
  unpin_t unpins            [      5]                    [$];
  int     first_client = -1;
  bit     directed          [CLIENTS] = '{default: 1'b0};

  function automatic int channel_of(int client);
    case (client)
      CLI_WCTX: return 0;
      CLI_SCTX: return 1;
      CLI_CCTX: return 4;
      default:  return rng.percent(50) ? 2 : 3;
    endcase
  endfunction

  function automatic int free_tag(int client);
    for (int t = 0; t < 256; t++) if (!outstanding[client][t].busy) return t;
    return -1;
  endfunction

  function automatic void check_response(int client, logic [`DN_CTXRSP_W-1:0] rsp);
    int tag = int'(rsp[`DN_CTXRSP_TAG]);
    int qpn = int'(rsp[`DN_CTXRSP_QPN]);
    int slot = int'(rsp[`DN_CTXRSP_CSLOT]);
    int status = int'(rsp[`DN_CTXRSP_STATUS]);
    request_t req = outstanding[client][tag];
    if (!req.busy) begin
      fail($sformatf("client %0d response for idle tag %0d", client, tag));
      return;
    end
    outstanding[client][tag].busy = 1'b0;
    outstanding_count[client]--;
    answer_status[client][tag] = status;
    answer_slot[client][tag]   = slot;
    if (qpn != req.qpn) fail($sformatf("response QPN %0d for request of %0d", qpn, req.qpn));
    if (!qp_valid.exists(req.qpn) || !qp_valid[req.qpn]) begin
      if (status != `DN_CTXS_NO_QP)
        fail($sformatf("QP %0d never created answered %0d", qpn, status));
      noqp_count++;
      return;
    end
    if (status == `DN_CTXS_NO_QP) begin
      fail($sformatf("created QP %0d answered NO_QP", qpn));
    end else if (status == `DN_CTXS_RETRY) begin
      retry_count[client]++;
    end else begin
      automatic int set_ways_long = 0;
      ok_count[client]++;
      if (req.pin != `DN_PIN_NONE && slot_qpn[slot] != qpn) begin
        fail($sformatf("QP %0d answered with slot %0d holding QP %0d", qpn, slot, slot_qpn[slot]));
      end
      if (rsp[`DN_CTXRSP_CONN] !== qp_conn[qpn]) fail($sformatf("QP %0d connection segment", qpn));
      if (rsp[`DN_CTXRSP_STATE] !== qp_dyn[qpn][`DN_DYN_STATE]) begin
        fail($sformatf(
             "QP %0d state %0d, model %0d", qpn, rsp[`DN_CTXRSP_STATE], qp_dyn[qpn][`DN_DYN_STATE]
             ));
      end
      // every pinned use moves the QP's dynamic state on, so each line
      // evicted later is dirty
      if (req.pin != `DN_PIN_NONE && mutate_enable && slot_qpn[slot] == qpn) begin
        slot_dyn[slot][`DN_DYN_SQ_PSN] = slot_dyn[slot][`DN_DYN_SQ_PSN] + 1;
        qp_dyn[qpn] = (slot_dyn[slot] & ~state_mask()) | (qp_dyn[qpn] & state_mask());
      end
      if (req.pin == `DN_PIN_SHORT) short_pins[slot]++;
      if (req.pin == `DN_PIN_LONG) long_pins[slot]++;
      if (slot < 1024) begin
        for (int w = 0; w < 4; w++) if (long_pins[(slot&~3)+w] != 0) set_ways_long++;
        if (set_ways_long > 3)
          fail($sformatf("set %0d has %0d long-pinned ways", slot / 4, set_ways_long));
      end
      if (req.pin != `DN_PIN_NONE && req.auto_release) begin
        unpin_t release_pin;
        automatic int hold = rng.range(hold_min, hold_max);
        release_pin.due  = cycle + hold;
        release_pin.slot = slot;
        release_pin.pin  = req.pin;
        unpins[channel_of(client)].push_back(release_pin);
      end
    end
  endfunction

  always @(posedge clk) begin
    for (int u = 0; u < 5; u++) unpin_valid[u] <= 1'b0;
    if (rst) begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (c != first_client) begin
          cli_valid[c] <= 1'b0;
          outstanding_count[c] = 0;
          for (int t = 0; t < 256; t++) outstanding[c][t].busy = 1'b0;
        end
      end
      for (int u = 0; u < 5; u++) unpins[u].delete();
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (rsp_valid[c]) check_response(c, rsp_data[c]);
      end
      for (int c = 0; c < CLIENTS; c++) begin
        for (int t = 0; t < 256; t++) begin
          if (outstanding[c][t].busy && cycle - outstanding[c][t].issued > TIMEOUT) begin
            fail($sformatf("client %0d tag %0d QP %0d unanswered", c, t, outstanding[c][t].qpn));
            outstanding[c][t].busy = 1'b0;
            outstanding_count[c]--;
          end
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (!directed[c] && (!cli_valid[c] || cli_ready[c])) begin
          automatic int tag = free_tag(c);
          cli_valid[c] <= 1'b0;
          if (traffic && tag >= 0 && outstanding_count[c] < 24 && rng.percent(valid_pct)) begin
            automatic logic [`DN_CTXREQ_W-1:0] req = '0;
            automatic
            int
            qpn = rng.percent(
                stray_pct
            ) ? int'(rng.below(
                16384
            )) : pool_qpn[rng.below(
                POOL
            )];
            automatic
            int
            pin = (c == CLI_WCTX) ? (rng.percent(
                long_pct
            ) ? `DN_PIN_LONG : `DN_PIN_SHORT) : (rng.percent(
                10
            ) ? `DN_PIN_NONE : `DN_PIN_SHORT);
            req[`DN_CTXREQ_QPN] = 14'(qpn);
            req[`DN_CTXREQ_PIN] = 2'(pin);
            req[`DN_CTXREQ_TAG] = 8'(tag);
            outstanding[c][tag].busy   = 1'b1;
            outstanding[c][tag].qpn    = qpn;
            outstanding[c][tag].pin    = pin;
            outstanding[c][tag].auto_release = 1'b1;
            outstanding[c][tag].issued = cycle;
            outstanding_count[c]++;
            cli_valid[c] <= 1'b1;
            cli_data[c]  <= req;
          end
        end
      end
      for (int u = 0; u < 5; u++) begin
        if (unpins[u].size() != 0 && unpins[u][0].due <= cycle) begin
          automatic unpin_t release_pin = unpins[u].pop_front();
          unpin_valid[u] <= 1'b1;
          unpin_data[u]  <= {2'(release_pin.pin), 11'(release_pin.slot)};
          if (release_pin.pin == `DN_PIN_SHORT) short_pins[release_pin.slot]--;
          else long_pins[release_pin.slot]--;
        end
      end
    end
  end

  // ==========================================================================
  // Connection reads
  // ==========================================================================
  int bconn_slot_pipe[3];
  bit bconn_pipe[3];
  int conn_checks = 0;
  int directed_bconn = -1;

  always @(posedge clk) begin
    if (rst) begin
      s_bconn_valid <= 1'b0;
      s_rconn_valid <= 1'b0;
      bconn_pipe[0] = 1'b0;
      bconn_pipe[1] = 1'b0;
      bconn_pipe[2] = 1'b0;
    end else begin
      if (bconn_pipe[2] != m_bconn_rsp_valid) fail("bconn latency");
      if (bconn_pipe[2] && m_bconn_rsp_valid) begin
        automatic int slot = bconn_slot_pipe[2];
        if (slot_qpn[slot] >= 0 && (long_pins[slot] != 0 || short_pins[slot] != 0)) begin
          conn_checks++;
          if (m_bconn_rsp_data !== qp_conn[slot_qpn[slot]]) fail($sformatf("bconn slot %0d", slot));
        end
      end
      bconn_pipe[2] = bconn_pipe[1];
      bconn_slot_pipe[2] = bconn_slot_pipe[1];
      bconn_pipe[1] = bconn_pipe[0];
      bconn_slot_pipe[1] = bconn_slot_pipe[0];
      bconn_pipe[0] = 1'b0;
      s_bconn_valid <= 1'b0;
      s_rconn_valid <= rng.percent(30);
      s_rconn_data  <= 11'(rng.below(`DN_CSLOTS));
      if (directed_bconn >= 0) begin
        s_bconn_valid <= 1'b1;
        s_bconn_data  <= 11'(directed_bconn);
        bconn_pipe[0] = 1'b1;
        bconn_slot_pipe[0] = directed_bconn;
        directed_bconn = -1;
      end else if (traffic && rng.percent(40)) begin
        automatic int slot = rng.below(`DN_CSLOTS);
        if (long_pins[slot] != 0 || short_pins[slot] != 0) begin
          s_bconn_valid <= 1'b1;
          s_bconn_data  <= 11'(slot);
          bconn_pipe[0] = 1'b1;
          bconn_slot_pipe[0] = slot;
        end
      end
    end
  end

  // ==========================================================================
  // Commands and state changes
  // ==========================================================================
  task automatic command(input int op, input int arg0, input int arg1, input int arg2,
                         input int arg3, output int status);
    logic [`DN_CMD_W-1:0] word = '0;
    longint start = cycle;
    word[`DN_CMD_OP]   = 4'(op);
    word[`DN_CMD_ARG0] = 32'(arg0);
    word[`DN_CMD_ARG1] = 32'(arg1);
    word[`DN_CMD_ARG2] = 32'(arg2);
    word[`DN_CMD_ARG3] = 32'(arg3);
    @(posedge clk);
    s_cmd_valid <= 1'b1;
    s_cmd_data  <= word;
    @(posedge clk);
    s_cmd_valid <= 1'b0;
    while (!cmd_done) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        fail($sformatf("command %0d on %0d never done", op, arg0));
        status = -1;
        return;
      end
    end
    status = int'(cmd_status);
  endtask

  task automatic create_qp(input int qpn);
    int status;
    if (!host_line.exists(qpn)) host_line[qpn] = new_line(qpn, `DN_QPS_RTS);
    qp_conn[qpn]  = host_line[qpn][`DN_QPC_CONN_W-1:0];
    qp_dyn[qpn]   = host_line[qpn][`DN_QPC_W-1:`DN_QPC_CONN_W];
    qp_valid[qpn] = 1'b1;
    command(`DN_CMD_QP_CREATE, qpn, 0, 0, 0, status);
    if (status != `DN_CMDS_OK) fail($sformatf("create %0d status %0d", qpn, status));
  endtask

  task automatic destroy_qp(input int qpn);
    int status;
    int tries = 0;
    do begin
      command(`DN_CMD_QP_DESTROY, qpn, 0, 0, 0, status);
      tries++;
      if (status == `DN_CMDS_BUSY) repeat (50) @(posedge clk);
    end while (status == `DN_CMDS_BUSY && tries < 100);
    if (status != `DN_CMDS_OK) fail($sformatf("destroy %0d status %0d", qpn, status));
    qp_valid[qpn] = 1'b0;
  endtask

  task automatic lookup(input int client, input int qpn, input int pin, output int status,
                        output int slot);
    int tag = free_tag(client);
    logic [`DN_CTXREQ_W-1:0] req = '0;
    longint start = cycle;
    req[`DN_CTXREQ_QPN] = 14'(qpn);
    req[`DN_CTXREQ_PIN] = 2'(pin);
    req[`DN_CTXREQ_TAG] = 8'(tag);
    outstanding[client][tag].busy   = 1'b1;
    outstanding[client][tag].qpn    = qpn;
    outstanding[client][tag].pin    = pin;
    outstanding[client][tag].auto_release = 1'b0;
    outstanding[client][tag].issued = cycle;
    outstanding_count[client]++;
    directed[client] = 1'b1;
    cli_valid[client] <= 1'b1;
    cli_data[client]  <= req;
    @(posedge clk);
    while (!cli_ready[client]) @(posedge clk);
    cli_valid[client] <= 1'b0;
    @(posedge clk);
    directed[client] = 1'b0;
    status = -1;
    slot = -1;
    while (status < 0) begin
      if (rsp_valid[client] && rsp_data[client][`DN_CTXRSP_TAG] == 8'(tag)) begin
        status = int'(rsp_data[client][`DN_CTXRSP_STATUS]);
        slot   = int'(rsp_data[client][`DN_CTXRSP_CSLOT]);
      end
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        fail("directed lookup timed out");
        return;
      end
    end
  endtask

  // a directed lookup that returns once it is taken
  task automatic issue(input int client, input int qpn, input int pin, output int tag);
    logic [`DN_CTXREQ_W-1:0] req = '0;
    tag = free_tag(client);
    req[`DN_CTXREQ_QPN] = 14'(qpn);
    req[`DN_CTXREQ_PIN] = 2'(pin);
    req[`DN_CTXREQ_TAG] = 8'(tag);
    outstanding[client][tag].busy = 1'b1;
    outstanding[client][tag].qpn = qpn;
    outstanding[client][tag].pin = pin;
    outstanding[client][tag].auto_release = 1'b0;
    outstanding[client][tag].issued = cycle;
    outstanding_count[client]++;
    directed[client] = 1'b1;
    cli_valid[client] <= 1'b1;
    cli_data[client]  <= req;
    @(posedge clk);
    while (!cli_ready[client]) @(posedge clk);
    cli_valid[client] <= 1'b0;
    @(posedge clk);
    directed[client] = 1'b0;
  endtask

  function automatic bit resident(int qpn);
    for (int s = 0; s < `DN_CSLOTS; s++) if (slot_qpn[s] == qpn) return 1'b1;
    return 1'b0;
  endfunction

  // a hit is answered while a miss waits, and three requests for one missing
  // QP share one host read
  task automatic phase_hit_under_miss();
    int status;
    int slot;
    int set = pool_sets[4];
    int victim = set + 256 * 40;
    int hit_qpn = pool_qpn[0];
    int tags[4];
    int reads_before;
    int tries = 0;
    create_qp(victim);
    while (resident(
        victim
    ) && tries < 16) begin
      tries++;
      create_qp(set + 256 * (40 + tries));
    end
    if (resident(victim)) fail("could not evict the miss test QP");
    lookup(CLI_SCTX, hit_qpn, `DN_PIN_SHORT, status, slot);
    release_pin(1, slot, `DN_PIN_SHORT);
    reads_before = reads_of.exists(victim) ? reads_of[victim] : 0;

    host_hold = 1'b1;
    issue(CLI_SCTX, victim, `DN_PIN_SHORT, tags[0]);
    issue(CLI_CCTX, victim, `DN_PIN_SHORT, tags[1]);
    issue(CLI_RCTX, victim, `DN_PIN_SHORT, tags[2]);
    issue(CLI_SCTX, hit_qpn, `DN_PIN_SHORT, tags[3]);
    repeat (20) @(posedge clk);
    if (outstanding[CLI_SCTX][tags[3]].busy) fail("hit did not pass the miss");
    if (!outstanding[CLI_SCTX][tags[0]].busy) fail("miss answered while the host was held");
    host_hold = 1'b0;
    repeat (200) @(posedge clk);
    for (int k = 0; k < 3; k++) begin
      automatic int client = (k == 0) ? CLI_SCTX : (k == 1) ? CLI_CCTX : CLI_RCTX;
      if (outstanding[client][tags[k]].busy || answer_status[client][tags[k]] != `DN_CTXS_OK) begin
        fail($sformatf("merged miss %0d not answered", k));
      end else begin
        release_pin(k == 0 ? 1 : k == 1 ? 4 : 2, answer_slot[client][tags[k]], `DN_PIN_SHORT);
      end
    end
    release_pin(1, answer_slot[CLI_SCTX][tags[3]], `DN_PIN_SHORT);
    if (reads_of[victim] != reads_before + 1) begin
      fail($sformatf("merged misses made %0d host reads", reads_of[victim] - reads_before));
    end
    merged_misses++;
  endtask

  // A transmit-side destroy and a receive-side miss that must evict meet in
  // one full set of dirty lines, and every line that leaves the set is found
  // in host memory and reads back after a refill
  task automatic destroy_beside_miss(input int set, output bit receive_victim);
    int status;
    int slot;
    int tag;
    int newcomer = set;
    int doomed = set + 256;
    int lines[4];
    bit gone[4];
    logic [`DN_QPC_DYN_W-1:0] expect_dyn[4];
    logic [`DN_CMD_W-1:0] word = '0;
    logic [`DN_CTXREQ_W-1:0] req = '0;
    longint start;
    receive_victim = 1'b0;

    // newcomer created, then pushed out
    create_qp(newcomer);
    for (int k = 0; k < 4; k++) begin
      lines[k] = set + 256 * (k + 1);
      create_qp(lines[k]);
    end
    if (resident(newcomer)) begin
      fail($sformatf("set %0d kept QP %0d", set, newcomer));
      return;
    end

    // dirty lines
    for (int k = 0; k < 4; k++) begin
      lookup(CLI_SCTX, lines[k], `DN_PIN_SHORT, status, slot);
      if (status != `DN_CTXS_OK || slot >= 1024 || slot / 4 != set) begin
        fail($sformatf("QP %0d not in a way of set %0d", lines[k], set));
        return;
      end
      slot_dyn[slot][`DN_DYN_SQ_PSN] = slot_dyn[slot][`DN_DYN_SQ_PSN] + 24'(k + 1);
      slot_dyn[slot][`DN_DYN_EPSN] = slot_dyn[slot][`DN_DYN_EPSN] + 24'd1;
      qp_dyn[lines[k]] = (slot_dyn[slot] & ~state_mask()) | (qp_dyn[lines[k]] & state_mask());
      expect_dyn[k] = qp_dyn[lines[k]];
      if (host_line[lines[k]][`DN_QPC_W-1:`DN_QPC_CONN_W] === expect_dyn[k]) begin
        fail($sformatf("QP %0d is not dirty", lines[k]));
      end
      release_pin(1, slot, `DN_PIN_SHORT);
    end
    repeat (10) @(posedge clk);

    // destroy and receive lookup in one cycle
    word[`DN_CMD_OP] = `DN_CMD_QP_DESTROY;
    word[`DN_CMD_ARG0] = 32'(doomed);
    tag = free_tag(CLI_RCTX);
    req[`DN_CTXREQ_QPN] = 14'(newcomer);
    req[`DN_CTXREQ_PIN] = `DN_PIN_SHORT;
    req[`DN_CTXREQ_TAG] = 8'(tag);
    outstanding[CLI_RCTX][tag].busy = 1'b1;
    outstanding[CLI_RCTX][tag].qpn = newcomer;
    outstanding[CLI_RCTX][tag].pin = `DN_PIN_SHORT;
    outstanding[CLI_RCTX][tag].auto_release = 1'b0;
    outstanding[CLI_RCTX][tag].issued = cycle;
    outstanding_count[CLI_RCTX]++;
    directed[CLI_RCTX] = 1'b1;
    start = cycle;
    @(posedge clk);
    s_cmd_valid <= 1'b1;
    s_cmd_data  <= word;
    @(posedge clk);
    s_cmd_valid <= 1'b0;
    cli_valid[CLI_RCTX] <= 1'b1;
    cli_data[CLI_RCTX] <= req;
    @(posedge clk);
    if (!cli_ready[CLI_RCTX]) fail("receive lookup not taken beside the destroy");
    while (!cli_ready[CLI_RCTX]) @(posedge clk);
    cli_valid[CLI_RCTX] <= 1'b0;
    @(posedge clk);
    directed[CLI_RCTX] = 1'b0;

    // both answered
    while (!cmd_done) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        fail($sformatf("destroy of QP %0d never done", doomed));
        return;
      end
    end
    if (cmd_status != `DN_CMDS_OK) fail($sformatf("destroy %0d status %0d", doomed, cmd_status));
    qp_valid[doomed] = 1'b0;
    while (outstanding[CLI_RCTX][tag].busy) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) begin
        fail($sformatf("receive lookup of QP %0d never answered", newcomer));
        return;
      end
    end
    status = answer_status[CLI_RCTX][tag];
    if (status != `DN_CTXS_OK) begin
      fail($sformatf("receive lookup of QP %0d status %0d", newcomer, status));
    end else begin
      release_pin(2, answer_slot[CLI_RCTX][tag], `DN_PIN_SHORT);
    end

    // write-backs landed
    while ((expected_writes.size() != 0 || writes.size() != 0) && cycle - start < TIMEOUT) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    // every line that left is in host memory
    for (int k = 0; k < 4; k++) begin
      gone[k] = (lines[k] == doomed) || !resident(lines[k]);
      if (gone[k] && lines[k] != doomed) receive_victim = 1'b1;
      if (gone[k] && host_line[lines[k]][`DN_QPC_W-1:`DN_QPC_CONN_W] !== expect_dyn[k]) begin
        fail($sformatf(
             "QP %0d left set %0d, host has %h, expected %h",
             lines[k],
             set,
             host_line[lines[k]][`DN_QPC_CONN_W+:64],
             expect_dyn[k][63:0]
             ));
      end
    end

    // refill reads back
    for (int k = 0; k < 4; k++) begin
      if (gone[k] && lines[k] != doomed) begin
        lookup(CLI_SCTX, lines[k], `DN_PIN_SHORT, status, slot);
        if (status != `DN_CTXS_OK) begin
          fail($sformatf("refill of QP %0d status %0d", lines[k], status));
        end else begin
          if ((slot_dyn[slot] & ~state_mask()) !== (expect_dyn[k] & ~state_mask())) begin
            fail($sformatf(
                 "refill of QP %0d reads %h, expected %h",
                 lines[k],
                 slot_dyn[slot][63:0],
                 expect_dyn[k][63:0]
                 ));
          end
          release_pin(1, slot, `DN_PIN_SHORT);
        end
      end
    end
    lookup(CLI_CCTX, doomed, `DN_PIN_NONE, status, slot);
    if (status != `DN_CTXS_NO_QP) fail($sformatf("destroyed QP %0d still answers", doomed));
  endtask

  // The two sides take turns on a tie. Only a round the receive side wins
  // evicts a line besides the destroyed one, so exactly one round does.
  task automatic phase_destroy_beside_miss();
    bit receive_victim[2];
    destroy_beside_miss(42, receive_victim[0]);
    destroy_beside_miss(43, receive_victim[1]);
    if (receive_victim[0] == receive_victim[1]) begin
      fail("destroy beside a miss did not take both orders of the tie");
    end
    destroy_races++;
  endtask

  // Four receive lookups fill the ways of one set and are then held in the
  // cache, so no lookup of their QPs ever hits the filled ways. Long pins hold
  // every overflow entry. New QPs of the set must still be served once the
  // keep on the filled ways lapses.
  task automatic phase_kept_ways();
    localparam int KEEP_LIMIT = 2048;
    int status;
    int slot;
    int set = 99;
    int held_tags[4];
    int long_slot[$];
    int short_slot[$];
    int long_qpn;
    longint start;

    for (int k = 0; k < 10; k++) create_qp(set + 256 * k);

    // overflow full, 13 entries by long pins and three by short ones
    for (int k = 0; k < 16; k++) begin
      long_qpn = pool_sets[1] + 256 * k;
      lookup(CLI_WCTX, long_qpn, `DN_PIN_LONG, status, slot);
      if (status != `DN_CTXS_OK) fail($sformatf("long pin of QP %0d refused", long_qpn));
      else long_slot.push_back(slot);
    end
    for (int k = 16; k < 20; k++) begin
      long_qpn = pool_sets[1] + 256 * k;
      lookup(CLI_SCTX, long_qpn, `DN_PIN_SHORT, status, slot);
      if (status != `DN_CTXS_OK) fail($sformatf("short pin of QP %0d refused", long_qpn));
      else short_slot.push_back(slot);
    end

    // filled ways whose lookups never replay
    force dut.rx_replay_valid = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (resident(set + 256 * k)) fail($sformatf("QP %0d still on chip", set + 256 * k));
      issue(CLI_RCTX, set + 256 * k, `DN_PIN_SHORT, held_tags[k]);
    end
    repeat (200) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      if (!resident(set + 256 * k))
        fail($sformatf("held lookup of QP %0d not filled", set + 256 * k));
    end

    // new QPs of the set are served
    start = cycle;
    for (int k = 8; k < 10; k++) begin
      status = `DN_CTXS_RETRY;
      while (status == `DN_CTXS_RETRY && cycle - start < KEEP_LIMIT + 500) begin
        lookup(CLI_SCTX, set + 256 * k, `DN_PIN_SHORT, status, slot);
        if (status == `DN_CTXS_RETRY) repeat (20) @(posedge clk);
      end
      if (status != `DN_CTXS_OK) begin
        fail($sformatf(
             "set %0d with kept ways did not serve QP %0d in %0d cycles",
             set,
             set + 256 * k,
             cycle - start
             ));
      end else begin
        if (slot >= 1024) fail($sformatf("QP %0d served from the overflow", set + 256 * k));
        $display("set %0d with kept ways served QP %0d after %0d cycles", set, set + 256 * k,
                 cycle - start);
        release_pin(1, slot, `DN_PIN_SHORT);
      end
    end

    // the held lookups are answered once they replay
    release dut.rx_replay_valid;
    start = cycle;
    for (int k = 0; k < 4; k++) begin
      while (outstanding[CLI_RCTX][held_tags[k]].busy && cycle - start < TIMEOUT) @(posedge clk);
      if (outstanding[CLI_RCTX][held_tags[k]].busy || answer_status[CLI_RCTX][held_tags[k]] !=
          `DN_CTXS_OK) begin
        fail($sformatf("held lookup of QP %0d not answered", set + 256 * k));
      end else begin
        release_pin(2, answer_slot[CLI_RCTX][held_tags[k]], `DN_PIN_SHORT);
      end
    end
    foreach (long_slot[k]) release_pin(0, long_slot[k], `DN_PIN_LONG);
    foreach (short_slot[k]) release_pin(1, short_slot[k], `DN_PIN_SHORT);
    kept_ways_runs++;
  endtask

  // a directed pin released at once
  task automatic release_pin(input int channel, input int slot, input int pin);
    unpin_t item;
    item.due  = cycle;
    item.slot = slot;
    item.pin  = pin;
    unpins[channel].push_back(item);
    repeat (3) @(posedge clk);
  endtask

  task automatic quiesce();
    int busy;
    traffic = 1'b0;
    do begin
      repeat (50) @(posedge clk);
      if (errors > 30) begin
        $error("FAIL: %0d errors", errors);
        $finish;
      end
      busy = 0;
      for (int c = 0; c < CLIENTS; c++) busy += outstanding_count[c];
      for (int u = 0; u < 5; u++) busy += unpins[u].size();
    end while (busy != 0);
    repeat (20) @(posedge clk);
  endtask

  // ==========================================================================
  // Directed phases
  // ==========================================================================
  task automatic phase_basic();
    int status;
    int slot;
    int qpn = pool_qpn[0];

    // never created, then created
    lookup(CLI_SCTX, 16000, `DN_PIN_SHORT, status, slot);
    if (status != `DN_CTXS_NO_QP) fail("lookup of missing QP");
    command(`DN_CMD_QP_CREATE, 20000, 0, 0, 0, status);
    if (status != `DN_CMDS_BAD_ARG) fail("create out of range");
    command(`DN_CMD_CQ_CREATE, 1, 0, 0, 0, status);
    if (status != `DN_CMDS_OK) fail("foreign command");
    command(`DN_CMD_QP_CREATE, qpn, 0, 0, 0, status);
    if (status != `DN_CMDS_BAD_ARG) fail("create of a QP that exists");

    // hit after fill, pin and release
    lookup(CLI_SCTX, qpn, `DN_PIN_SHORT, status, slot);
    if (status != `DN_CTXS_OK) fail("lookup of created QP");
    release_pin(1, slot, `DN_PIN_SHORT);

    // state change through the state stream
    @(posedge clk);
    s_qpst_valid <= 1'b1;
    s_qpst_data  <= {3'(`DN_QPS_ERROR), 14'(qpn)};
    qp_dyn[qpn][`DN_DYN_STATE] = `DN_QPS_ERROR;
    @(posedge clk);
    while (!s_qpst_ready) @(posedge clk);
    s_qpst_valid <= 1'b0;
    repeat (5) @(posedge clk);
    lookup(CLI_CCTX, qpn, `DN_PIN_NONE, status, slot);
    if (status != `DN_CTXS_OK) fail("lookup after state change");

    // state change of a QP that is not on chip
    @(posedge clk);
    s_qpst_valid <= 1'b1;
    s_qpst_data  <= {3'(`DN_QPS_RTS), 14'(pool_qpn[POOL-1])};
    qp_dyn[pool_qpn[POOL-1]][`DN_DYN_STATE] = `DN_QPS_RTS;
    @(posedge clk);
    while (!s_qpst_ready) @(posedge clk);
    s_qpst_valid <= 1'b0;
    repeat (200) @(posedge clk);
    lookup(CLI_CCTX, pool_qpn[POOL-1], `DN_PIN_NONE, status, slot);
    if (status != `DN_CTXS_OK) fail("lookup after remote state change");
  endtask

  // three long pins fill a set's quota, 13 more the overflow's, and the next
  // long pin finds the set contended
  task automatic phase_overflow();
    int status;
    int slot;
    int held_slot[$];
    int held_qpn[$];
    int set = pool_sets[1];
    int waiter;
    int fourth;
    int spare;

    for (int k = 0; k < 16; k++) begin
      automatic int qpn = set + 256 * k;
      lookup(CLI_WCTX, qpn, `DN_PIN_LONG, status, slot);
      if (status != `DN_CTXS_OK) fail($sformatf("long pin %0d refused", k));
      if (k < 3 && slot >= 1024) fail("first long pins should take set ways");
      if (k >= 3 && slot < 1024) fail($sformatf("long pin %0d should take the overflow", k));
      held_slot.push_back(slot);
      held_qpn.push_back(qpn);
    end

    // short pins still find the fourth way and the overflow kept from long pins
    lookup(CLI_SCTX, set + 256 * 20, `DN_PIN_SHORT, status, slot);
    if (status != `DN_CTXS_OK || slot >= 1024) fail("short pin beside three long pins");
    fourth = slot;
    spare  = set + 256 * 23;
    lookup(CLI_SCTX, spare, `DN_PIN_SHORT, status, slot);
    if (status != `DN_CTXS_OK || slot < 1024) fail("short pin beside 13 long overflow entries");
    release_pin(1, slot, `DN_PIN_SHORT);
    release_pin(1, fourth, `DN_PIN_SHORT);

    // the refused long pin marks the set contended
    waiter = set + 256 * 21;
    lookup(CLI_WCTX, waiter, `DN_PIN_LONG, status, slot);
    if (status != `DN_CTXS_RETRY) fail("long pin past the overflow limit should retry");
    lookup(CLI_WCTX, held_qpn[0], `DN_PIN_LONG, status, slot);
    if (status != `DN_CTXS_RETRY) fail("long pin in a contended set should retry");
    lookup(CLI_WCTX, set + 256 * 22, `DN_PIN_LONG, status, slot);
    if (status != `DN_CTXS_RETRY) fail("other long pin in a contended set should retry");
    lookup(CLI_SCTX, held_qpn[1], `DN_PIN_SHORT, status, slot);
    if (status != `DN_CTXS_OK) fail("short pin in a contended set");
    release_pin(1, slot, `DN_PIN_SHORT);

    // a way holder drains, the waiter gets the way and clears the mark
    release_pin(0, held_slot[0], `DN_PIN_LONG);
    repeat (5) @(posedge clk);
    lookup(CLI_WCTX, waiter, `DN_PIN_LONG, status, slot);
    if (status != `DN_CTXS_OK || slot >= 1024) fail("waiter should get the drained way");
    held_slot[0] = slot;
    held_qpn[0]  = waiter;
    lookup(CLI_WCTX, held_qpn[1], `DN_PIN_LONG, status, slot);
    if (status != `DN_CTXS_OK) fail("long pin after the waiter got its way");
    release_pin(0, slot, `DN_PIN_LONG);

    // A QP in an overflow entry without a long pin waits for the limit too,
    // and gets its pin there once an overflow entry's long pin ends.
    lookup(CLI_WCTX, spare, `DN_PIN_LONG, status, slot);
    if (status != `DN_CTXS_RETRY) fail("long pin on an overflow entry past the limit should retry");
    release_pin(0, held_slot[3], `DN_PIN_LONG);
    repeat (5) @(posedge clk);
    lookup(CLI_WCTX, spare, `DN_PIN_LONG, status, slot);
    if (status != `DN_CTXS_OK || slot < 1024) fail("long pin on an overflow entry below the limit");
    held_slot[3] = slot;

    for (int k = 0; k < held_slot.size(); k++) release_pin(0, held_slot[k], `DN_PIN_LONG);
  endtask

  // the connection segment reloads on modify, new PSNs go out on a fill
  task automatic phase_modify();
    int status;
    int slot;
    int fills_before;
    int qpn = pool_qpn[5];
    logic [`DN_QPC_W-1:0] line;

    lookup(CLI_SCTX, qpn, `DN_PIN_SHORT, status, slot);
    release_pin(1, slot, `DN_PIN_SHORT);

    // PSN bits refused outside INIT to RTR and RTR to RTS
    fills_before = fills_seen;
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RTS | (1 << 8) | (1 << 9), 32'h123456, 32'h654321,
            status);
    if (status != `DN_CMDS_BAD_ARG) fail("modify RTS to RTS with PSNs not refused");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RTS | (1 << 8), 32'h123456, 0, status);
    if (status != `DN_CMDS_BAD_ARG) fail("modify RTS to RTS with SQ PSN not refused");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_ERROR | (1 << 9), 0, 32'h654321, status);
    if (status != `DN_CMDS_BAD_ARG) fail("modify RTS to ERROR with expected PSN not refused");
    if (fills_seen != fills_before) fail("refused modify broadcast a fill");
    lookup(CLI_SCTX, qpn, `DN_PIN_SHORT, status, slot);
    if (status != `DN_CTXS_OK) fail("lookup after refused modify");
    release_pin(1, slot, `DN_PIN_SHORT);

    // RESET, INIT, then RTR with an expected PSN and RTS with an SQ PSN
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RESET, 0, 0, status);
    qp_dyn[qpn][`DN_DYN_STATE] = `DN_QPS_RESET;
    if (status != `DN_CMDS_OK) fail("modify to RESET status");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_INIT, 0, 0, status);
    qp_dyn[qpn][`DN_DYN_STATE] = `DN_QPS_INIT;
    if (status != `DN_CMDS_OK) fail("modify to INIT status");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RTR | (1 << 8), 32'h123456, 0, status);
    if (status != `DN_CMDS_BAD_ARG) fail("modify INIT to RTR with SQ PSN not refused");

    line = host_line[qpn];
    line[`DN_QPC_DIP] = {rng.next64(), rng.next64()};
    line[`DN_QPC_CONN_W+0+:24] = 24'h0;
    host_line[qpn] = line;
    qp_conn[qpn] = line[`DN_QPC_CONN_W-1:0];
    qp_dyn[qpn][`DN_DYN_EPSN] = 24'h654321;
    qp_dyn[qpn][`DN_DYN_ACK_PSN] = 24'h654320;
    qp_dyn[qpn][`DN_DYN_STATE] = `DN_QPS_RTR;
    modify_gather = 1'b1;
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RTR | (1 << 9), 0, 32'h654321, status);
    modify_gather = 1'b0;
    if (status != `DN_CMDS_OK) fail("modify INIT to RTR status");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RTS | (1 << 9), 0, 32'h654321, status);
    if (status != `DN_CMDS_BAD_ARG) fail("modify RTR to RTS with expected PSN not refused");

    qp_dyn[qpn][`DN_DYN_SQ_PSN] = 24'h123456;
    qp_dyn[qpn][`DN_DYN_UNA_PSN] = 24'h123456;
    qp_dyn[qpn][`DN_DYN_RD_RESP_PSN] = 24'h123456;
    qp_dyn[qpn][`DN_DYN_STATE] = `DN_QPS_RTS;
    modify_gather = 1'b1;
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RTS | (1 << 8), 32'h123456, 0, status);
    modify_gather = 1'b0;
    if (status != `DN_CMDS_OK) fail("modify RTR to RTS status");
    if (fills_seen != fills_before + 2) fail("accepted PSN modifies did not broadcast a fill each");
    lookup(CLI_SCTX, qpn, `DN_PIN_SHORT, status, slot);
    if (status != `DN_CTXS_OK) fail("lookup after modify");
    release_pin(1, slot, `DN_PIN_SHORT);

    // path change only, not on chip
    qpn = pool_qpn[6];
    line = host_line[qpn];
    line[`DN_QPC_DMAC] = 48'(rng.next64());
    host_line[qpn] = line;
    qp_conn[qpn] = line[`DN_QPC_CONN_W-1:0];
    command(`DN_CMD_QP_MODIFY, qpn, int'(qp_dyn[qpn][`DN_DYN_STATE]), 0, 0, status);
    if (status != `DN_CMDS_OK) fail("reload of a QP off chip");
    lookup(CLI_RCTX, qpn, `DN_PIN_NONE, status, slot);
    if (status != `DN_CTXS_OK) fail("lookup after second modify");

    command(`DN_CMD_QP_MODIFY, 15000, `DN_QPS_RTS, 0, 0, status);
    if (status != `DN_CMDS_BAD_ARG) fail("modify of a missing QP");
  endtask

  // one connection segment read of a pinned QP, compared with the model
  task automatic check_conn(input int qpn, input string label);
    int status;
    int slot;
    int checks;
    lookup(CLI_SCTX, qpn, `DN_PIN_SHORT, status, slot);
    checks = conn_checks;
    directed_bconn = slot;
    repeat (6) @(posedge clk);
    if (conn_checks != checks + 1) fail($sformatf("%s: connection segment not read", label));
    release_pin(1, slot, `DN_PIN_SHORT);
  endtask

  // state changes outside section 8.1 refused, a reload in the same state taken
  task automatic phase_state_rule();
    int status;
    int slot;
    int fills_before;
    int qpn = pool_qpn[8];
    int refused_from_rts[] = '{`DN_QPS_INIT, `DN_QPS_RTR, 4, 5, 7};
    logic [`DN_QPC_W-1:0] line;

    lookup(CLI_SCTX, qpn, `DN_PIN_SHORT, status, slot);
    release_pin(1, slot, `DN_PIN_SHORT);
    if (qp_dyn[qpn][`DN_DYN_STATE] != `DN_QPS_RTS) fail("state rule QP not in RTS");

    // a refused change reloads nothing
    line = host_line[qpn];
    line[`DN_QPC_DMAC] = 48'(rng.next64());
    host_line[qpn] = line;
    fills_before = fills_seen;
    foreach (refused_from_rts[k]) begin
      command(`DN_CMD_QP_MODIFY, qpn, refused_from_rts[k], 0, 0, status);
      if (status != `DN_CMDS_BAD_ARG) begin
        fail($sformatf("modify RTS to %0d not refused", refused_from_rts[k]));
      end
    end
    lookup(CLI_SCTX, qpn, `DN_PIN_SHORT, status, slot);
    if (status != `DN_CTXS_OK) fail("lookup after refused state changes");
    release_pin(1, slot, `DN_PIN_SHORT);
    check_conn(qpn, "after refused changes");

    // the same state reloads the segment
    qp_conn[qpn] = line[`DN_QPC_CONN_W-1:0];
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RTS, 0, 0, status);
    if (status != `DN_CMDS_OK) fail("reload in RTS refused");
    check_conn(qpn, "after a reload");

    // ERROR, then only ERROR, RESET or a reload
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_ERROR, 0, 0, status);
    qp_dyn[qpn][`DN_DYN_STATE] = `DN_QPS_ERROR;
    if (status != `DN_CMDS_OK) fail("modify RTS to ERROR status");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RTS, 0, 0, status);
    if (status != `DN_CMDS_BAD_ARG) fail("modify ERROR to RTS not refused");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_ERROR, 0, 0, status);
    if (status != `DN_CMDS_OK) fail("reload in ERROR refused");

    // RESET to INIT only, INIT to RTR only, RTR to RTS only
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RESET, 0, 0, status);
    qp_dyn[qpn][`DN_DYN_STATE] = `DN_QPS_RESET;
    if (status != `DN_CMDS_OK) fail("modify ERROR to RESET status");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RTR, 0, 0, status);
    if (status != `DN_CMDS_BAD_ARG) fail("modify RESET to RTR not refused");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RTS, 0, 0, status);
    if (status != `DN_CMDS_BAD_ARG) fail("modify RESET to RTS not refused");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_INIT, 0, 0, status);
    qp_dyn[qpn][`DN_DYN_STATE] = `DN_QPS_INIT;
    if (status != `DN_CMDS_OK) fail("modify RESET to INIT status");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RTS, 0, 0, status);
    if (status != `DN_CMDS_BAD_ARG) fail("modify INIT to RTS not refused");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RTR, 0, 0, status);
    qp_dyn[qpn][`DN_DYN_STATE] = `DN_QPS_RTR;
    if (status != `DN_CMDS_OK) fail("modify INIT to RTR status");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_INIT, 0, 0, status);
    if (status != `DN_CMDS_BAD_ARG) fail("modify RTR to INIT not refused");
    command(`DN_CMD_QP_MODIFY, qpn, `DN_QPS_RTS, 0, 0, status);
    qp_dyn[qpn][`DN_DYN_STATE] = `DN_QPS_RTS;
    if (status != `DN_CMDS_OK) fail("modify RTR to RTS status");
    if (fills_seen != fills_before) fail("state change without PSN bits broadcast a fill");

    lookup(CLI_SCTX, qpn, `DN_PIN_SHORT, status, slot);
    if (status != `DN_CTXS_OK) fail("lookup after state changes");
    release_pin(1, slot, `DN_PIN_SHORT);
  endtask

  // A slot whose commit write is held is no victim. Misses of the other QPs
  // of its set replace every other way until the hold ends.
  task automatic phase_commit_held();
    int status;
    int slot;
    int held;
    int set = pool_sets[3];
    int qpn = set;

    lookup(CLI_SCTX, qpn, `DN_PIN_SHORT, status, held);
    if (status != `DN_CTXS_OK || held >= 1024) fail("held QP not in a way");
    held_watch_slot    = held;
    held_watch_gathers = 0;
    commit_held <= {1'b1, 11'(held)};
    release_pin(1, held, `DN_PIN_SHORT);
    for (int round = 0; round < 2; round++) begin
      for (int k = 1; k < POOL_PER_SET; k++) begin
        lookup(CLI_SCTX, set + 256 * k, `DN_PIN_NONE, status, slot);
        if (status != `DN_CTXS_OK) fail("miss beside a held slot");
      end
    end
    if (held_watch_gathers != 0) fail("held slot gathered");
    lookup(CLI_SCTX, qpn, `DN_PIN_NONE, status, slot);
    if (status != `DN_CTXS_OK || slot != held) fail("held QP moved while its write was held");

    // released, the slot is a victim again
    commit_held <= '0;
    @(posedge clk);
    for (int round = 0; round < 2; round++) begin
      for (int k = 1; k < POOL_PER_SET; k++) begin
        lookup(CLI_SCTX, set + 256 * k, `DN_PIN_NONE, status, slot);
        if (status != `DN_CTXS_OK) fail("miss after the hold");
      end
    end
    if (held_watch_gathers == 0) fail("slot never evicted after its hold");
    held_watch_slot = -1;
  endtask

  // software's connection segment in the host table survives an eviction
  task automatic phase_conn_kept();
    int status;
    int slot;
    int qpn = pool_qpn[7];
    logic [`DN_QPC_W-1:0] line;
    lookup(CLI_SCTX, qpn, `DN_PIN_NONE, status, slot);
    line = host_line[qpn];
    line[`DN_QPC_RATE] = 16'hbeef;
    host_line[qpn] = line;
    destroy_qp(qpn);
    repeat (300) @(posedge clk);
    if (host_line[qpn][`DN_QPC_RATE] !== 16'hbeef)
      fail("write-back overwrote the connection segment");
    host_line[qpn] = line;
    create_qp(qpn);
  endtask

  // an evicted line whose write-back has not landed is refilled from the
  // write-back buffer
  task automatic phase_wb_serve();
    int status;
    int slot;
    int set = pool_sets[2];
    int qpn = set;
    write_latency   = 3000;
    write_ready_pct = 100;
    mutate_enable   = 1'b1;
    lookup(CLI_SCTX, qpn, `DN_PIN_SHORT, status, slot);
    if (status != `DN_CTXS_OK) fail("write-back buffer test lookup");
    release_pin(1, slot, `DN_PIN_SHORT);
    for (int k = 1; k < 6; k++) begin
      lookup(CLI_CCTX, set + 256 * k, `DN_PIN_NONE, status, slot);
    end
    if (host_line[qpn][`DN_QPC_W-1:`DN_QPC_CONN_W] === qp_dyn[qpn])
      fail("write-back landed too early");
    lookup(CLI_SCTX, qpn, `DN_PIN_SHORT, status, slot);
    if (status != `DN_CTXS_OK) fail("refill from the write-back buffer");
    else wb_served++;
    release_pin(1, slot, `DN_PIN_SHORT);
    mutate_enable   = 1'b0;
    write_latency   = 20;
    write_ready_pct = 80;
    repeat (3200) @(posedge clk);
  endtask

  // evicts a QP of a set by looking up others of the set
  task automatic evict_from_set(input int qpn, input int set, input int others);
    int status;
    int slot;
    for (int n = 0; n < 4 * others && resident(qpn); n++) begin
      lookup(CLI_CCTX, set + 256 * (1 + n % others), `DN_PIN_NONE, status, slot);
    end
    if (resident(qpn)) fail($sformatf("could not evict QP %0d", qpn));
  endtask

  // Context writes of one QP in each of nine sets fail. The first eight are
  // refilled from the write-back buffer before their error responses come,
  // and the ninth is left alone. No entry may stay in the buffer, so later
  // evictions go on, and the ninth line is loaded again without a lookup.
  task automatic phase_wb_error();
    localparam int SETS = 8;
    localparam int OTHERS = 5;
    int status;
    int slot;
    int lone = 30;
    int waited;
    for (int set = 20; set < 31; set++) begin
      for (int k = 0; k <= OTHERS; k++) create_qp(set + 256 * k);
    end
    write_latency   = 3000;
    write_ready_pct = 100;
    for (int set = 20; set < 20 + SETS; set++) begin
      fail_write[set] = 1'b1;
      lookup(CLI_SCTX, set, `DN_PIN_SHORT, status, slot);
      release_pin(1, slot, `DN_PIN_SHORT);
      evict_from_set(set, set, OTHERS);
      lookup(CLI_SCTX, set, `DN_PIN_SHORT, status, slot);
      if (status != `DN_CTXS_OK) fail($sformatf("refill of QP %0d status %0d", set, status));
      if (write_failed.exists(set)) fail($sformatf("write-back of QP %0d failed before its refill", set));
      release_pin(1, slot, `DN_PIN_SHORT);
    end
    repeat (write_latency + 200) @(posedge clk);
    if (failed_writes != SETS) fail($sformatf("%0d failed write-backs, expected %0d", failed_writes, SETS));

    // evictions of other sets still go
    write_latency = 20;
    for (int k = 0; k <= OTHERS; k++) begin
      lookup(CLI_SCTX, 28 + 256 * k, `DN_PIN_NONE, status, slot);
      if (status != `DN_CTXS_OK) fail($sformatf("lookup of QP %0d after the failed writes", 28 + 256 * k));
    end
    for (int k = 0; k <= OTHERS; k++) begin
      lookup(CLI_SCTX, 29 + 256 * k, `DN_PIN_NONE, status, slot);
      if (status != `DN_CTXS_OK) fail($sformatf("lookup of QP %0d after the failed writes", 29 + 256 * k));
    end

    // a kept line that no lookup asks for is loaded again
    fail_write[lone] = 1'b1;
    lookup(CLI_SCTX, lone, `DN_PIN_SHORT, status, slot);
    release_pin(1, slot, `DN_PIN_SHORT);
    evict_from_set(lone, lone, OTHERS);
    waited = 0;
    while (failed_writes == SETS && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    waited = 0;
    while (!resident(lone) && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    if (!resident(lone)) fail($sformatf("kept line of QP %0d not loaded again", lone));

    // the newest state of every QP is written back at its destroy
    fail_write.delete();
    for (int set = 20; set < 31; set++) begin
      for (int k = 0; k <= OTHERS; k++) destroy_qp(set + 256 * k);
    end
    repeat (500) @(posedge clk);
    for (int set = 20; set < 31; set++) begin
      for (int k = 0; k <= OTHERS; k++) begin
        automatic int qpn = set + 256 * k;
        if (host_line[qpn][`DN_QPC_W-1:`DN_QPC_CONN_W] !== qp_dyn[qpn])
          fail($sformatf("host line of QP %0d differs after destroy", qpn));
      end
    end
  endtask

  task automatic random_phase(input int cycles, input bit slow_writes);
    write_ready_pct = slow_writes ? 10 : 80;
    write_latency   = slow_writes ? 150 : 20;
    traffic         = 1'b1;
    mutate_enable   = 1'b1;
    repeat (cycles) @(posedge clk);
    quiesce();
    mutate_enable = 1'b0;
  endtask

  task automatic reset_model();
    foreach (qp_valid[q]) qp_valid[q] = 1'b0;
    foreach (host_line[q]) qp_dyn[q] = host_line[q][`DN_QPC_W-1:`DN_QPC_CONN_W];
  endtask

  task automatic wait_init();
    int waited = 0;
    while (!init_done) begin
      if (cli_ready[CLI_RCTX] || cli_ready[CLI_WCTX]) fail("ready before init_done");
      @(posedge clk);
      waited++;
    end
    if (waited > `DN_INIT_CYCLES) fail("init took too long");
  endtask

  // a lookup of QP 0, never created, held from the first cycle after reset
  task automatic first_access(input int client);
    logic [`DN_CTXREQ_W-1:0] req = '0;
    req[`DN_CTXREQ_PIN] = `DN_PIN_SHORT;
    first_client = client;
    for (int t = 0; t < 256; t++) outstanding[client][t].busy = 1'b0;
    outstanding[client][0].busy         = 1'b1;
    outstanding[client][0].qpn          = 0;
    outstanding[client][0].pin          = `DN_PIN_SHORT;
    outstanding[client][0].auto_release = 1'b1;
    outstanding[client][0].issued       = cycle;
    outstanding_count[client]           = 1;
    cli_valid[client] <= 1'b1;
    cli_data[client] <= req;
    rst <= 1'b0;
    @(posedge clk);
    first_client = -1;
    if (cli_ready[client]) fail("accepted in the first cycle after reset");
    wait_init();
    while (!cli_ready[client]) @(posedge clk);
    cli_valid[client] <= 1'b0;
    repeat (10) @(posedge clk);
    if (outstanding_count[client] != 0) fail("first access unanswered");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    automatic int seed = 1;
    int status;
    int slot;
    if (!$value$plusargs("seed=%d", seed)) seed = int'($urandom() % 1000000);
    rng = new(seed);
    cfg = '0;
    cfg[`DN_CFG_QPC_BASE] = QPC_BASE;
    s_cmd_valid = 1'b0;
    s_qpst_valid = 1'b0;
    for (int s = 0; s < POOL_SETS; s++) begin
      for (int k = 0; k < POOL_PER_SET; k++) pool_qpn[s*POOL_PER_SET+k] = pool_sets[s] + 256 * k;
    end

    // an access is presented in the first cycle after reset
    repeat (5) @(posedge clk);
    first_access(CLI_RCTX);

    if ($test$plusargs("wb_error_only")) begin
      phase_wb_error();
      if (errors != 0) $error("FAIL: %0d errors", errors);
      else $display("PASS");
      $finish;
    end

    for (int k = 0; k < POOL; k++) create_qp(pool_qpn[k]);
    for (int k = POOL_PER_SET; k < 24; k++) create_qp(pool_sets[1] + 256 * k);

    phase_basic();
    phase_overflow();
    phase_modify();
    phase_state_rule();
    phase_commit_held();
    phase_conn_kept();
    phase_wb_serve();
    phase_hit_under_miss();
    phase_destroy_beside_miss();
    phase_kept_ways();
    $display("directed phases done, errors %0d", errors);

    random_phase(15000, 1'b0);
    random_phase(15000, 1'b1);
    $display("random phases done, errors %0d", errors);

    // reset in mid-traffic, then an access in the first cycle after it
    traffic = 1'b1;
    repeat (3000) @(posedge clk);
    rst <= 1'b1;
    repeat (4) @(posedge clk);
    traffic = 1'b0;
    reset_model();
    first_access(CLI_SCTX);
    for (int k = 0; k < POOL; k++) create_qp(pool_qpn[k]);
    random_phase(10000, 1'b1);

    // write everything back and compare the host table
    write_ready_pct = 80;
    write_latency   = 20;
    for (int k = 0; k < POOL; k++) destroy_qp(pool_qpn[k]);
    repeat (500) @(posedge clk);
    for (int k = 0; k < POOL; k++) begin
      automatic int qpn = pool_qpn[k];
      if (host_line[qpn][`DN_QPC_W-1:`DN_QPC_CONN_W] !== qp_dyn[qpn]) begin
        fail($sformatf("host line of QP %0d differs after destroy", qpn));
      end
      if (host_line[qpn][`DN_QPC_CONN_W-1:0] !== qp_conn[qpn])
        fail("host connection segment changed");
    end
    lookup(CLI_SCTX, pool_qpn[3], `DN_PIN_SHORT, status, slot);
    if (status != `DN_CTXS_NO_QP) fail("destroyed QP still answers");

    if (wb_served != 1) fail("write-back buffer refill not seen");
    if (merged_misses != 1) fail("merged miss phase not run");
    if (destroy_races != 1) fail("destroy beside a miss phase not run");
    if (kept_ways_runs != 1) fail("kept ways phase not run");
    $display("ok %0d/%0d/%0d/%0d retry %0d/%0d/%0d/%0d no-qp %0d fills %0d writes %0d conn %0d",
             ok_count[0], ok_count[1], ok_count[2], ok_count[3], retry_count[0], retry_count[1],
             retry_count[2], retry_count[3], noqp_count, fills_seen, writes_seen, conn_checks);
    if (errors != 0) $error("FAIL: %0d errors", errors);
    else $display("PASS");
    $finish;
  end

endmodule
