// ----------------------------------------------------------------------------
// tb.sv
// Receive parser unit test with a commit-stage model
// ----------------------------------------------------------------------------
`timescale 1ns / 1ps
`include "dn_defs.vh"

module tb;
  import dn_tb_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int CLOCK_NS      = 3;
  localparam int COALESCE      = 4;
  localparam int RESP_RESERVE  = 16;
  localparam int RANDOM_FRAMES = 1500;
  localparam int RANDOM_QPS    = 6;
  localparam int BAD_QP_INIT   = 40;
  localparam int UNKNOWN_QP    = 900;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #(CLOCK_NS / 2.0) clk = ~clk;

  logic [    `DN_CFG_W-1:0] cfg;
  logic                     init_done;
  logic [  `DN_NUM_CNT-1:0] cnt_event;
  logic                     rx_tvalid;
  logic                     rx_tready;
  logic [   `DN_DATA_W-1:0] rx_tdata;
  logic [   `DN_KEEP_W-1:0] rx_tkeep;
  logic                     rx_tlast;
  logic                     rx_tuser;
  logic                     rqpi_valid;
  logic [  `DN_PIREQ_W-1:0] rqpi_data;
  logic                     rqpi_rsp_valid;
  logic [  `DN_PIRSP_W-1:0] rqpi_rsp_data;
  logic                     rctx_valid;
  logic                     rctx_ready;
  logic [ `DN_CTXREQ_W-1:0] rctx_data;
  logic                     rctx_rsp_valid;
  logic [ `DN_CTXRSP_W-1:0] rctx_rsp_data;
  logic                     xunpin_valid;
  logic [  `DN_UNPIN_W-1:0] xunpin_data;
  logic                     dynfill_valid;
  logic [`DN_DYNFILL_W-1:0] dynfill_data;
  logic                     dyngather_valid;
  logic [  `DN_CSLOT_W-1:0] dyngather_data;
  logic [`DN_QPC_DYN_W-1:0] gather_data;
  logic                     qperr_valid;
  logic [  `DN_QPERR_W-1:0] qperr_data;
  logic                     cut_valid;
  logic                     cut_ready;
  logic [  `DN_RXCUT_W-1:0] cut_data;
  logic                     rxreq_valid;
  logic                     rxreq_ready;
  logic [  `DN_RXPKT_W-1:0] rxreq_data;
  logic                     rxrsp_valid;
  logic                     rxrsp_ready;
  logic [  `DN_RXPKT_W-1:0] rxrsp_data;
  logic                     rspev_valid;
  logic                     rspev_ready;
  logic [  `DN_RSPEV_W-1:0] rspev_data;
  logic                     rd_resp_valid;
  logic                     rd_resp_ready;
  logic [   `DN_RXRD_W-1:0] rd_resp_data;
  logic                     rd_resp_rsp_valid;
  logic [   `DN_DATA_W-1:0] rd_resp_rsp_data;
  logic                     rd_rel_valid;
  logic                     rd_rel_ready;
  logic [   `DN_RXRD_W-1:0] rd_rel_data;
  logic                     rd_rel_rsp_valid;
  logic [   `DN_DATA_W-1:0] rd_rel_rsp_data;
  logic                     done_resp_valid;
  logic [ `DN_RX_PID_W-1:0] done_resp_data;
  logic                     done_rel_valid;
  logic [ `DN_RX_PID_W-1:0] done_rel_data;

  dn_rxp u_dut (
    .clk                  (clk),
    .rst                  (rst),
    .cfg                  (cfg),
    .init_done            (init_done),
    .cnt_event            (cnt_event),
    .s_axis_rx_tvalid     (rx_tvalid),
    .s_axis_rx_tready     (rx_tready),
    .s_axis_rx_tdata      (rx_tdata),
    .s_axis_rx_tkeep      (rx_tkeep),
    .s_axis_rx_tlast      (rx_tlast),
    .s_axis_rx_tuser      (rx_tuser),
    .m_rqpi_valid         (rqpi_valid),
    .m_rqpi_ready         (1'b1),
    .m_rqpi_data          (rqpi_data),
    .s_rqpi_rsp_valid     (rqpi_rsp_valid),
    .s_rqpi_rsp_data      (rqpi_rsp_data),
    .m_rctx_valid         (rctx_valid),
    .m_rctx_ready         (rctx_ready),
    .m_rctx_data          (rctx_data),
    .s_rctx_rsp_valid     (rctx_rsp_valid),
    .s_rctx_rsp_data      (rctx_rsp_data),
    .m_xunpin_valid       (xunpin_valid),
    .m_xunpin_data        (xunpin_data),
    .s_dynfill_valid      (dynfill_valid),
    .s_dynfill_data       (dynfill_data),
    .s_dynfill_req        (1'b0),
    .s_dyngather_valid    (dyngather_valid),
    .s_dyngather_data     (dyngather_data),
    .m_gather_data        (gather_data),
    .s_qperr_valid        (qperr_valid),
    .s_qperr_data         (qperr_data),
    .m_rxreq_valid        (rxreq_valid),
    .m_rxreq_ready        (rxreq_ready),
    .m_rxreq_data         (rxreq_data),
    .m_rahead_valid       (rahead_valid),
    .m_rahead_data        (rahead_data),
    .m_cut_valid          (cut_valid),
    .m_cut_ready          (cut_ready),
    .m_cut_data           (cut_data),
    .m_rxrsp_valid        (rxrsp_valid),
    .m_rxrsp_ready        (rxrsp_ready),
    .m_rxrsp_data         (rxrsp_data),
    .m_rspev_valid        (rspev_valid),
    .m_rspev_ready        (rspev_ready),
    .m_rspev_data         (rspev_data),
    .s_rxrd_resp_valid    (rd_resp_valid),
    .s_rxrd_resp_ready    (rd_resp_ready),
    .s_rxrd_resp_data     (rd_resp_data),
    .m_rxrd_resp_rsp_valid(rd_resp_rsp_valid),
    .m_rxrd_resp_rsp_data (rd_resp_rsp_data),
    .s_rxrd_rel_valid     (rd_rel_valid),
    .s_rxrd_rel_ready     (rd_rel_ready),
    .s_rxrd_rel_data      (rd_rel_data),
    .m_rxrd_rel_rsp_valid (rd_rel_rsp_valid),
    .m_rxrd_rel_rsp_data  (rd_rel_rsp_data),
    .s_rxdone_resp_valid  (done_resp_valid),
    .s_rxdone_resp_data   (done_resp_data),
    .s_rxdone_rel_valid   (done_rel_valid),
    .s_rxdone_rel_data    (done_rel_data),
    .s_dupdrop_valid      (1'b0)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  dn_rand     rng;
  int         errors = 0;
  longint     cycle = 0;
  int         bp_percent = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    $error("[%0t] %s", $time, text);
  endtask

  // ==========================================================================
  // Frame builder with its own CRC-32
  // ==========================================================================
  typedef struct {
    int unsigned number;
    bit          ipv6;
    bit [7:0]    opcode;
    int unsigned qpn;
    bit [23:0]   psn;
    bit          ackreq;
    int unsigned payload;
    bit [63:0]   va;
    bit [31:0]   rkey;
    bit [31:0]   dmalen;
    bit [31:0]   imm;
    bit [63:0]   swap;
    bit [63:0]   compare;
    bit [31:0]   aeth;
    bit          bad_icrc;
    bit          mac_error;
    bit          bad_port;
  } frame_t;

  function automatic bit [31:0] crc32(dn_bytes_t data);
    bit [31:0] crc;
    crc = 32'hffff_ffff;
    foreach (data[i]) begin
      crc = crc ^ data[i];
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hedb8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic void put(ref dn_bytes_t q, input longint unsigned value, input int bytes);
    for (int i = bytes - 1; i >= 0; i--) begin
      q.push_back(byte'(value >> (8 * i)));
    end
  endfunction

  function automatic int ext_bytes(bit [7:0] op);
    case (op)
      `DN_OP_SEND_LAST_IMM, `DN_OP_SEND_ONLY_IMM, `DN_OP_WRITE_LAST_IMM: return 4;
      `DN_OP_WRITE_FIRST, `DN_OP_WRITE_ONLY, `DN_OP_READ_REQ: return 16;
      `DN_OP_WRITE_ONLY_IMM: return 20;
      `DN_OP_READ_RESP_FIRST, `DN_OP_READ_RESP_LAST, `DN_OP_READ_RESP_ONLY, `DN_OP_ACK: return 4;
      `DN_OP_ATOMIC_ACK: return 12;
      `DN_OP_CMP_SWAP, `DN_OP_FETCH_ADD: return 28;
      default: return 0;
    endcase
  endfunction

  function automatic dn_bytes_t build(frame_t f);
    dn_bytes_t frame;
    dn_bytes_t transport;
    dn_bytes_t pseudo;
    int        pad;
    int        ip_bytes;
    int        total;
    bit [31:0] icrc;
    pad = (4 - (f.payload % 4)) % 4;

    // BTH, extension headers, payload
    put(transport, f.opcode, 1);
    put(transport, {1'b0, 1'b0, pad[1:0], 4'd0}, 1);
    put(transport, 16'hffff, 2);
    put(transport, 8'h00, 1);
    put(transport, f.qpn, 3);
    put(transport, {f.ackreq, 7'd0}, 1);
    put(transport, f.psn, 3);
    case (f.opcode)
      `DN_OP_SEND_LAST_IMM, `DN_OP_SEND_ONLY_IMM, `DN_OP_WRITE_LAST_IMM: put(transport, f.imm, 4);
      `DN_OP_WRITE_FIRST, `DN_OP_WRITE_ONLY, `DN_OP_READ_REQ, `DN_OP_WRITE_ONLY_IMM: begin
        put(transport, f.va, 8);
        put(transport, f.rkey, 4);
        put(transport, f.dmalen, 4);
        if (f.opcode == `DN_OP_WRITE_ONLY_IMM) put(transport, f.imm, 4);
      end
      `DN_OP_READ_RESP_FIRST, `DN_OP_READ_RESP_LAST, `DN_OP_READ_RESP_ONLY, `DN_OP_ACK:
        put(transport, f.aeth, 4);
      `DN_OP_ATOMIC_ACK: begin
        put(transport, f.aeth, 4);
        put(transport, f.swap, 8);
      end
      `DN_OP_CMP_SWAP, `DN_OP_FETCH_ADD: begin
        put(transport, f.va, 8);
        put(transport, f.rkey, 4);
        put(transport, f.swap, 8);
        put(transport, f.compare, 8);
      end
      default: ;
    endcase
    for (int i = 0; i < f.payload; i++) transport.push_back(byte'(f.number * 7 + i * 13 + f.psn));
    for (int i = 0; i < pad; i++) transport.push_back(8'h00);

    // Ethernet
    put(frame, 48'h02_00_00_00_00_01, 6);
    put(frame, 48'h02_00_00_00_00_02, 6);
    put(frame, f.ipv6 ? 16'h86dd : 16'h0800, 2);
    ip_bytes = f.ipv6 ? 40 : 20;
    total = 8 + transport.size() + 4;
    if (f.ipv6) begin
      put(frame, 32'h6_5a_12345, 4);
      put(frame, total, 2);
      put(frame, 8'd17, 1);
      put(frame, 8'd64, 1);
      put(frame, 64'hfe80_0000_0000_0000, 8);
      put(frame, 64'h0000_0000_0000_0001, 8);
      put(frame, 64'hfe80_0000_0000_0000, 8);
      put(frame, 64'h0000_0000_0000_0002, 8);
    end else begin
      put(frame, 8'h45, 1);
      put(frame, 8'h1c, 1);
      put(frame, total + 20, 2);
      put(frame, 16'h1234, 2);
      put(frame, 16'h4000, 2);
      put(frame, 8'd64, 1);
      put(frame, 8'd17, 1);
      put(frame, 16'hbeef, 2);
      put(frame, 32'h0a00_0001, 4);
      put(frame, 32'h0a00_0002, 4);
    end
    put(frame, 16'hc000, 2);
    put(frame, f.bad_port ? 16'd4792 : 16'd4791, 2);
    put(frame, total, 2);
    put(frame, 16'h5555, 2);
    foreach (transport[i]) frame.push_back(transport[i]);

    // masked pseudo-frame: eight bytes of ones, then IP onward
    for (int i = 0; i < 8; i++) pseudo.push_back(8'hff);
    for (int i = 14; i < frame.size(); i++) pseudo.push_back(frame[i]);
    if (f.ipv6) begin
      pseudo[8] = pseudo[8] | 8'h0f;
      pseudo[9] = 8'hff;
      pseudo[10] = 8'hff;
      pseudo[11] = 8'hff;
      pseudo[15] = 8'hff;
    end else begin
      pseudo[9] = 8'hff;
      pseudo[16] = 8'hff;
      pseudo[18] = 8'hff;
      pseudo[19] = 8'hff;
    end
    pseudo[8+ip_bytes+6] = 8'hff;
    pseudo[8+ip_bytes+7] = 8'hff;
    pseudo[8+ip_bytes+8+4] = 8'hff;
    icrc = crc32(pseudo);
    if (f.bad_icrc) icrc = icrc ^ 32'h0000_0100;
    put(frame, {icrc[7:0], icrc[15:8], icrc[23:16], icrc[31:24]}, 4);
    return frame;
  endfunction

  // ==========================================================================
  // MAC driver
  // ==========================================================================
  frame_t    sent_frames[$];
  dn_bytes_t sent_bytes [$];
  int        frame_count = 0;
  bit        driver_hold = 0;

  initial begin
    rx_tvalid = 0;
    rx_tdata  = '0;
    rx_tkeep  = '0;
    rx_tlast  = 0;
    rx_tuser  = 0;
  end

  task automatic send(frame_t f);
    dn_bytes_t bytes;
    int        beats;
    f.number = frame_count++;
    bytes = build(f);
    sent_frames.push_back(f);
    sent_bytes.push_back(bytes);
    beats = (bytes.size() + 127) / 128;
    for (int b = 0; b < beats; b++) begin
      logic [`DN_DATA_W-1:0] data;
      logic [`DN_KEEP_W-1:0] keep;
      while (rng.percent(bp_percent) || driver_hold) begin
        rx_tvalid <= 0;
        @(posedge clk);
      end

      // Beats are set up on the falling edge with one assignment per signal,
      // so they never meet the previous frame's scheduled clear in one time
      // step. Verilator was seen to lose such a pair, and a part select
      // assigned in a loop of a timed task.
      @(negedge clk);
      for (int i = 0; i < 128; i++) begin
        data[8*i+:8] = (b * 128 + i < bytes.size()) ? bytes[b*128+i] : 8'h00;
        keep[i]      = (b * 128 + i < bytes.size());
      end
      rx_tvalid <= 1;
      rx_tlast  <= (b == beats - 1);
      rx_tuser  <= (b == beats - 1) && f.mac_error;
      rx_tdata  <= data;
      rx_tkeep  <= keep;
      do @(posedge clk); while (!(rx_tready && rx_tvalid));
    end
    rx_tvalid <= 0;
    rx_tlast  <= 0;
  endtask

  // ==========================================================================
  // Context cache model
  // ==========================================================================
  typedef struct {
    int unsigned cslot;
    bit [2:0]    state;
    bit [2:0]    pmtu;
    bit          srq;
  } qp_info_t;

  qp_info_t qp_table[int unsigned];
  int       pins[int unsigned];
  int       rctx_miss_percent = 0;

  typedef struct {
    longint                  due;
    logic [`DN_CTXRSP_W-1:0] data;
  } ctx_answer_t;
  ctx_answer_t ctx_answers[$];

  function automatic int unsigned cslot_of(int unsigned qpn);
    return qpn % 1040;
  endfunction

  // a QP's slot, which a test may move as an eviction and fill do
  function automatic int unsigned slot_of(int unsigned qpn);
    return qp_table.exists(qpn) ? qp_table[qpn].cslot : cslot_of(qpn);
  endfunction

  always @(posedge clk) begin
    rctx_ready     <= rng.percent(85);
    rctx_rsp_valid <= 0;
    if (!rst && rctx_valid && rctx_ready) begin
      ctx_answer_t a;
      int unsigned qpn;
      qpn = rctx_data[`DN_CTXREQ_QPN];
      a.data = '0;
      a.data[`DN_CTXRSP_TAG] = rctx_data[`DN_CTXREQ_TAG];
      a.data[`DN_CTXRSP_QPN] = qpn;
      if (!qp_table.exists(qpn)) begin
        a.data[`DN_CTXRSP_STATUS] = `DN_CTXS_NO_QP;
      end else if (rng.percent(3)) begin
        a.data[`DN_CTXRSP_STATUS] = `DN_CTXS_RETRY;
      end else begin
        logic [`DN_QPC_CONN_W-1:0] conn;
        conn = '0;
        conn[`DN_QPC_PMTU] = qp_table[qpn].pmtu;
        conn[`DN_QPC_FLAGS] = qp_table[qpn].srq << `DN_QPCF_SRQ;
        conn[`DN_QPC_SRQN] = 8'd3;
        conn[`DN_QPC_MIN_RNR] = 5'd12;
        a.data[`DN_CTXRSP_STATUS] = `DN_CTXS_OK;
        a.data[`DN_CTXRSP_STATE] = qp_table[qpn].state;
        a.data[`DN_CTXRSP_CSLOT] = qp_table[qpn].cslot;
        a.data[`DN_CTXRSP_CONN] = conn;
        pins[qp_table[qpn].cslot]++;
      end
      a.due = cycle + (rng.percent(rctx_miss_percent) ? rng.range(40, 120) : rng.range(1, 8));
      ctx_answers.push_back(a);
    end
    // the context cache is reset with the engine
    if (rst) ctx_answers.delete();
    foreach (ctx_answers[i]) begin
      if (ctx_answers[i].due <= cycle) begin
        rctx_rsp_valid <= 1;
        rctx_rsp_data  <= ctx_answers[i].data;
        ctx_answers.delete(i);
        break;
      end
    end
    if (!rst && xunpin_valid) begin
      if (xunpin_data[`DN_UNPIN_PIN] != `DN_PIN_SHORT) fail("xunpin of a pin that is not short");
      pins[xunpin_data[`DN_UNPIN_CSLOT]]--;
      if (pins[xunpin_data[`DN_UNPIN_CSLOT]] < 0) fail("xunpin below zero");
    end
  end

  // ==========================================================================
  // Doorbell manager model: receive WQE take, fixed latency 2
  // ==========================================================================
  int unsigned rq_producer[int unsigned];
  int unsigned rq_consumer[int unsigned];
  logic                   take_valid_1;
  logic [`DN_PIRSP_W-1:0] take_data_1;

  function automatic int unsigned queue_key(bit srq, int unsigned number);
    return srq ? 100000 + number : number;
  endfunction

  always @(posedge clk) begin
    logic [`DN_PIRSP_W-1:0] answer;
    int unsigned key;
    answer = '0;
    if (!rst && rqpi_valid) begin
      key = queue_key(rqpi_data[`DN_PIREQ_KIND] == `DN_PIK_SRQ, rqpi_data[`DN_PIREQ_QN]);
      if (!rq_producer.exists(key)) rq_producer[key] = 0;
      if (!rq_consumer.exists(key)) rq_consumer[key] = 0;
      answer[`DN_PIRSP_PI] = rq_producer[key][15:0];
      if (rq_consumer[key] == rq_producer[key]) begin
        answer[`DN_PIRSP_EMPTY] = 1'b1;
      end else begin
        answer[`DN_PIRSP_INDEX] = rq_consumer[key][15:0];
        if (rqpi_data[`DN_PIREQ_TAKE]) rq_consumer[key]++;
      end
    end
    if (!rst && rqpi_valid && rqpi_data[`DN_PIREQ_TAKE] && !answer[`DN_PIRSP_EMPTY])
      last_taken[key] = answer[`DN_PIRSP_INDEX];
    take_valid_1   <= !rst && rqpi_valid;
    take_data_1    <= answer;
    rqpi_rsp_valid <= take_valid_1;
    rqpi_rsp_data  <= take_data_1;
  end

  // A read-ahead hint names the WQE after the one just taken from its queue,
  // and only once it is posted.
  logic                    rahead_valid;
  logic [`DN_RAHEAD_W-1:0] rahead_data;
  int unsigned             last_taken[int unsigned];
  int                      hints_seen = 0;

  always @(posedge clk) begin
    if (!rst && rahead_valid) begin
      int unsigned key;
      bit [15:0] index;
      bit [15:0] taken;
      longint    full;
      key   = queue_key(rahead_data[`DN_RAHEAD_SRQ], rahead_data[`DN_RAHEAD_QN]);
      index = rahead_data[`DN_RAHEAD_INDEX];
      hints_seen++;
      taken = 16'(rq_consumer[key]) - index;
      if (!last_taken.exists(key) || taken[15])
        fail($sformatf("read-ahead hint for queue %0d index %0d follows no take of the WQE before",
                       key, index));
      // the index wraps at 16 bits, the model's counts do not
      full  = longint'(rq_consumer[key]) - longint'(taken);
      // every WQE the hint names is posted, and it names one to three
      if (rahead_data[`DN_RAHEAD_COUNT] == 2'd0)
        fail($sformatf("read-ahead hint for queue %0d index %0d names no WQE", key, index));
      if (longint'(rq_producer[key]) < full + longint'(rahead_data[`DN_RAHEAD_COUNT]))
        fail($sformatf("read-ahead hint for queue %0d names WQEs %0d to %0d, which are not all posted (%0d posted, %0d taken)",
                       key, index, index + rahead_data[`DN_RAHEAD_COUNT] - 1, rq_producer[key],
                       rq_consumer[key]));
    end
  end

  // ==========================================================================
  // Commit-stage model
  // ==========================================================================
  typedef struct {
    bit [23:0]   epsn;
    bit [23:0]   msn;
    bit          in_send;
    bit          in_write;
    bit          nak_sent;
    int          ack_count;
    bit [3:0]    rre_tail;
    bit [15:0]   wqe;
    int unsigned offset;
    bit [63:0]   va;
    bit [31:0]   rkey;
  } rstate_t;

  typedef struct {
    bit [7:0]  opcode;
    int        qpn;
    bit [23:0] psn;
    bit [1:0]  klass;
    bit [15:0] rq_index;
    bit [3:0]  rre_index;
    bit        first;
    bit        last;
    bit [31:0] offset;
    bit [63:0] raddr;
    bit [31:0] rkey;
    int        number;
  } exp_req_t;

  typedef struct {
    int        qpn;
    bit [2:0]  kind;
    bit [23:0] psn;
    bit [23:0] msn;
    bit [7:0]  syndrome;
    bit [3:0]  rre;
  } exp_ev_t;

  rstate_t  model[int unsigned];
  exp_req_t exp_reqs[$];
  exp_ev_t  exp_evs[$];
  int       exp_rsps[$];
  int       pid_frame[int unsigned];
  int       frame_done[int];
  int       last_committed[int unsigned];
  int       expect_count[int];
  int       seen_count[int];
  int       hold_resp = 0;
  int       checked_reqs = 0;
  int       checked_evs = 0;
  int       checked_rsps = 0;
  int       checked_rows = 0;

  function automatic int frame_cells(int number);
    return (sent_bytes[number].size() + 255) / 256;
  endfunction

  function automatic bit op_in(bit [7:0] op, bit [7:0] a, bit [7:0] b, bit [7:0] c);
    return op == a || op == b || op == c;
  endfunction

  function automatic bit is_response(bit [7:0] op);
    return op >= `DN_OP_READ_RESP_FIRST && op <= `DN_OP_ATOMIC_ACK;
  endfunction

  function automatic bit has_aeth(bit [7:0] op);
    return op_in(op, `DN_OP_READ_RESP_FIRST, `DN_OP_READ_RESP_LAST, `DN_OP_READ_RESP_ONLY) ||
           op_in(op, `DN_OP_ACK, `DN_OP_ATOMIC_ACK, `DN_OP_ACK);
  endfunction

  // runs one packet through the model when the DUT decides it
  task automatic model_commit(int number, bit took, bit empty, bit [15:0] index);
    frame_t   f;
    rstate_t  s;
    exp_req_t r;
    exp_ev_t  e;
    bit send_first, send_next, write_first, write_next, last, read, atomic, bad;
    int diff;
    f = sent_frames[number];
    if (!qp_table.exists(f.qpn) ||
        !(qp_table[f.qpn].state inside {`DN_QPS_RTR, `DN_QPS_RTS})) begin
      expect_count[`DN_CNT_RX_QP_DROP]++;
      return;
    end
    if (last_committed.exists(f.qpn) && last_committed[f.qpn] > number) begin
      fail($sformatf("QP %0d committed frame %0d after frame %0d", f.qpn, number,
                     last_committed[f.qpn]));
    end
    last_committed[f.qpn] = number;
    if (is_response(f.opcode)) begin
      exp_rsps.push_back(number);
      return;
    end
    s = model[f.qpn];
    diff = int'({{8{1'b0}}, f.psn - s.epsn});
    // A new request that the intake refused for room is dropped, and every
    // such drop at the expected PSN sends an RNR NAK with the QP's delay.
    if (diff == 0 && refused.exists(number)) begin
      expect_count[`DN_CNT_RX_PARK_DROP]++;
      e = '{qpn: f.qpn, kind: `DN_RSPK_RNR, psn: s.epsn, msn: s.msn,
            syndrome: {3'b001, 5'd12}, rre: 0};
      exp_evs.push_back(e);
      expect_count[`DN_CNT_RNR_NAK_SENT]++;
      s.nak_sent = 1;
      model[f.qpn] = s;
      return;
    end
    send_first = op_in(f.opcode, `DN_OP_SEND_FIRST, `DN_OP_SEND_ONLY, `DN_OP_SEND_ONLY_IMM);
    send_next = op_in(f.opcode, `DN_OP_SEND_MIDDLE, `DN_OP_SEND_LAST, `DN_OP_SEND_LAST_IMM);
    write_first = op_in(f.opcode, `DN_OP_WRITE_FIRST, `DN_OP_WRITE_ONLY, `DN_OP_WRITE_ONLY_IMM);
    write_next = op_in(f.opcode, `DN_OP_WRITE_MIDDLE, `DN_OP_WRITE_LAST, `DN_OP_WRITE_LAST_IMM);
    last = op_in(f.opcode, `DN_OP_SEND_LAST, `DN_OP_SEND_LAST_IMM, `DN_OP_SEND_ONLY) ||
           op_in(f.opcode, `DN_OP_SEND_ONLY_IMM, `DN_OP_WRITE_LAST, `DN_OP_WRITE_LAST_IMM) ||
           op_in(f.opcode, `DN_OP_WRITE_ONLY, `DN_OP_WRITE_ONLY_IMM, `DN_OP_WRITE_ONLY);
    read = f.opcode == `DN_OP_READ_REQ;
    atomic = f.opcode == `DN_OP_CMP_SWAP || f.opcode == `DN_OP_FETCH_ADD;
    bad = (send_next && !s.in_send) || (write_next && !s.in_write) ||
          ((send_first || write_first || read || atomic) && (s.in_send || s.in_write));
    r = '{opcode: f.opcode, qpn: f.qpn, psn: f.psn, klass: `DN_RXC_NEW, rq_index: 0,
          rre_index: 0, first: 0, last: 0, offset: 0, raddr: 0, rkey: 0, number: number};
    if (write_first || read || atomic) begin
      r.raddr = f.va;
      r.rkey = f.rkey;
    end
    e = '{qpn: f.qpn, kind: 0, psn: 0, msn: s.msn, syndrome: {3'b000, 5'h1f}, rre: 0};
    if (diff == 0) begin
      if (took != ((send_first || f.opcode == `DN_OP_WRITE_LAST_IMM ||
                    f.opcode == `DN_OP_WRITE_ONLY_IMM) && !bad)) begin
        fail($sformatf("frame %0d: receive WQE take %0b not expected", number, took));
      end
      if (bad) begin
        // The responder refuses it with an invalid request NAK and moves the
        // QP to ERROR, and the QP drops what follows without a NAK.
        r.klass = `DN_RXC_INVALID;
        s.nak_sent = 1;
        exp_reqs.push_back(r);
      end else if (took && empty) begin
        // The RNR NAK sets the sequence NAK flag, so the rest of the refused
        // message is dropped without a NAK of its own.
        e.kind = `DN_RSPK_RNR;
        e.psn = s.epsn;
        e.syndrome = {3'b001, 5'd12};
        exp_evs.push_back(e);
        expect_count[`DN_CNT_RNR_NAK_SENT]++;
        s.nak_sent = 1;
      end else begin
        int packets;
        packets = 1;
        if (read) begin
          int mtu;
          mtu = 128 << qp_table[f.qpn].pmtu;
          packets = (f.dmalen == 0) ? 1 : (f.dmalen + mtu - 1) / mtu;
        end
        s.epsn += packets;
        s.nak_sent = 0;
        if (took) begin
          r.rq_index = index;
          s.wqe = index;
        end else if (send_next) begin
          r.rq_index = s.wqe;
        end
        r.first = send_first || write_first || read || atomic;
        r.last = last || read || atomic;
        if (send_first || write_first) begin
          r.offset = 0;
          s.offset = f.payload;
        end else if (send_next || write_next) begin
          r.offset = s.offset;
          s.offset += f.payload;
        end
        if (write_first) begin
          s.va = f.va;
          s.rkey = f.rkey;
        end else if (write_next) begin
          r.raddr = s.va;
          r.rkey = s.rkey;
        end
        s.in_send = (send_first || send_next) && !last;
        s.in_write = (write_first || write_next) && !last;
        if (last || read || atomic) s.msn++;
        e.msn = s.msn;
        e.psn = f.psn;
        if (read || atomic) begin
          r.rre_index = s.rre_tail;
          e.kind = read ? `DN_RSPK_READ : `DN_RSPK_ATOMIC;
          e.rre = s.rre_tail;
          s.rre_tail++;
          s.ack_count = 0;
          exp_evs.push_back(e);
        end else if (f.ackreq || last || s.ack_count + 1 >= COALESCE) begin
          e.kind = `DN_RSPK_ACK;
          s.ack_count = 0;
          exp_evs.push_back(e);
        end else begin
          s.ack_count++;
        end
        exp_reqs.push_back(r);
      end
    end else if (diff >= (1 << 23)) begin
      expect_count[`DN_CNT_RX_DUP]++;
      if (took) fail($sformatf("frame %0d: duplicate took a receive WQE", number));
      // A duplicate READ or atomic is answered from the ring entry holding
      // its PSN, so it takes no entry and sends no event here.
      if (read || atomic) begin
        r.klass = `DN_RXC_DUP;
        r.first = 1;
        r.last = 1;
        exp_reqs.push_back(r);
      end else begin
        e.kind = `DN_RSPK_ACK;
        e.psn = s.epsn - 1;
        exp_evs.push_back(e);
      end
    end else begin
      if (took) fail($sformatf("frame %0d: out-of-sequence packet took a receive WQE", number));
      if (!s.nak_sent) begin
        s.nak_sent = 1;
        e.kind = `DN_RSPK_NAK;
        e.psn = s.epsn;
        e.syndrome = {3'b011, 5'd0};
        exp_evs.push_back(e);
        expect_count[`DN_CNT_RX_SEQ_NAK]++;
      end
    end
    model[f.qpn] = s;
  endtask

  // ==========================================================================
  // Sniffers: frame outcome at intake, drops before commit, commit decisions
  // ==========================================================================
  int intake_next = 0;
  int park_drops = 0;
  int refused_seen = 0;
  // frames the intake refused for room, which keep only their header cell
  // and are refused at commit
  bit refused[int];
  bit room_refused[int];

  always @(posedge clk) begin
    if (!rst) begin
      if (u_dut.u_ingress.m_desc_valid || u_dut.u_ingress.nonroce_event ||
          u_dut.u_ingress.full_event) begin
        frame_t f;
        f = sent_frames[intake_next];
        if (u_dut.u_ingress.m_desc_valid) begin
          pid_frame[u_dut.u_ingress.m_desc_pid] = intake_next;
          if (u_dut.u_ingress.refused_reg) room_refused[intake_next] = 1;
          if (f.bad_port) fail($sformatf("frame %0d with a wrong port was stored", intake_next));
        end else if (u_dut.u_ingress.nonroce_event) begin
          if (!f.bad_port) fail($sformatf("frame %0d counted as not RoCE", intake_next));
          frame_done[intake_next] = 1;
        end else begin
          park_drops++;
          frame_done[intake_next] = 1;
        end
        intake_next++;
      end
      if (u_dut.u_window.insert && u_dut.u_window.s_start_refused) begin
        refused[pid_frame[u_dut.u_window.s_start_pid]] = 1;
      end
      if (u_dut.u_window.m_drop_valid) begin
        int number;
        frame_t f;
        number = pid_frame[u_dut.u_window.m_drop_pid];
        f = sent_frames[number];
        frame_done[number] = 1;
        case (u_dut.u_window.m_drop_kind)
          3'd1: if (!f.bad_icrc) fail($sformatf("frame %0d dropped for its ICRC", number));
          3'd2: if (!f.mac_error) fail($sformatf("frame %0d dropped for a MAC error", number));
          3'd5: park_drops++;
          default: fail($sformatf("frame %0d dropped, kind %0d", number, u_dut.u_window.m_drop_kind));
        endcase
        if (f.bad_icrc && u_dut.u_window.m_drop_kind != 3'd1 && !f.mac_error)
          fail($sformatf("frame %0d: bad ICRC not dropped for it", number));
      end
      // A request reaches the decision only once its frame end is checked,
      // and one that failed is freed there without a decision. A response
      // may reach it earlier and is held in the response queue until then.
      if (u_dut.u_commit.decide_valid) begin
        int number;
        bit bad;
        number = pid_frame[u_dut.u_commit.d_pid];
        bad = sent_frames[number].bad_icrc || sent_frames[number].mac_error;
        if (u_dut.u_commit.d_bad && !bad)
          fail($sformatf("frame %0d with a good ICRC marked bad at commit", number));
        if (bad && !u_dut.u_commit.d_bad && !u_dut.u_commit.d_response)
          fail($sformatf("request frame %0d with a bad ICRC or MAC error reached commit", number));
        if (!bad) begin
          if (u_dut.u_commit.d_over) refused_seen++;
          model_commit(number, u_dut.u_commit.decide_took, u_dut.u_commit.queue_empty,
                       rqpi_rsp_data[15:0]);
          frame_done[number] = 1;
        end
      end
    end
  end

  // ==========================================================================
  // Responder and reliability models: row reads, release
  // ==========================================================================
  typedef struct {
    int pid;
    int number;
    int row;
    int rows;
    bit rel;
  } read_job_t;

  read_job_t resp_jobs[$];
  read_job_t rel_jobs[$];
  read_job_t resp_wait[$];
  read_job_t rel_wait[$];
  int        resp_held[$];

  // a frame refused for room keeps its first cell
  function automatic int stored_rows(int number);
    int rows;
    rows = (sent_bytes[number].size() + 127) / 128;
    return (room_refused.exists(number) && rows > `DN_RX_CELL_ROWS) ? `DN_RX_CELL_ROWS : rows;
  endfunction

  task automatic check_row(read_job_t job, logic [`DN_DATA_W-1:0] data);
    dn_bytes_t bytes;
    bytes = sent_bytes[job.number];
    checked_rows++;
    for (int i = 0; i < 128; i++) begin
      int at;
      at = job.row * 128 + i;
      if (at < bytes.size() && data[8*i+:8] !== bytes[at]) begin
        fail($sformatf("frame %0d row %0d byte %0d: %02x, expected %02x", job.number, job.row, i,
                       data[8*i+:8], bytes[at]));
        break;
      end
    end
  endtask

  // checks each committed request against the model, then reads its rows
  always @(posedge clk) begin
    rxreq_ready <= !rng.percent(bp_percent) && (hold_resp || resp_wait.size() < 2);
    rspev_ready <= !rng.percent(bp_percent);
    rxrsp_ready <= !rng.percent(bp_percent);
    if (!rst && rxreq_valid && rxreq_ready) begin
      exp_req_t r;
      int number;
      number = pid_frame[rxreq_data[`DN_RXPKT_PID]];
      if (exp_reqs.size() == 0) begin
        fail($sformatf("unexpected request frame %0d", number));
      end else begin
        r = exp_reqs.pop_front();
        checked_reqs++;
        if (r.number != number || rxreq_data[`DN_RXPKT_OPCODE] != r.opcode ||
            rxreq_data[`DN_RXPKT_PSN] != r.psn || rxreq_data[`DN_RXPKT_QPN] != r.qpn ||
            rxreq_data[`DN_RXPKT_CLASS] != r.klass ||
            rxreq_data[`DN_RXPKT_CSLOT] != slot_of(r.qpn) ||
            rxreq_data[`DN_RXPKT_RQ_INDEX] != r.rq_index ||
            (r.klass == `DN_RXC_NEW && rxreq_data[`DN_RXPKT_RRE_INDEX] != r.rre_index) ||
            rxreq_data[`DN_RXPKT_MSG_FIRST] != r.first || rxreq_data[`DN_RXPKT_MSG_LAST] != r.last ||
            rxreq_data[`DN_RXPKT_MSG_OFFSET] != r.offset ||
            rxreq_data[`DN_RXPKT_PAYLOAD_LEN] !=
                (room_refused.exists(number) ? 0 : sent_frames[number].payload) ||
            ((r.klass == `DN_RXC_NEW) && (rxreq_data[`DN_RXPKT_RADDR] != r.raddr ||
                                          rxreq_data[`DN_RXPKT_RKEY] != r.rkey))) begin
          fail($sformatf("request frame %0d (expected %0d): op %h psn %h class %0d rq %0d rre %0d first %0b last %0b off %0d",
                         number, r.number, rxreq_data[`DN_RXPKT_OPCODE], rxreq_data[`DN_RXPKT_PSN],
                         rxreq_data[`DN_RXPKT_CLASS], rxreq_data[`DN_RXPKT_RQ_INDEX],
                         rxreq_data[`DN_RXPKT_RRE_INDEX], rxreq_data[`DN_RXPKT_MSG_FIRST],
                         rxreq_data[`DN_RXPKT_MSG_LAST], rxreq_data[`DN_RXPKT_MSG_OFFSET]));
        end
      end
      resp_wait.push_back('{pid: rxreq_data[`DN_RXPKT_PID], number: number, row: 0,
                            rows: stored_rows(number), rel: 0});
    end
    if (!rst && rspev_valid && rspev_ready) begin
      exp_ev_t e;
      if (exp_evs.size() == 0) begin
        fail("unexpected response event");
      end else begin
        e = exp_evs.pop_front();
        checked_evs++;
        if (rspev_data[`DN_RSPEV_QPN] != e.qpn || rspev_data[`DN_RSPEV_KIND] != e.kind ||
            rspev_data[`DN_RSPEV_PSN] != e.psn || rspev_data[`DN_RSPEV_MSN] != e.msn ||
            rspev_data[`DN_RSPEV_SYNDROME] != e.syndrome ||
            rspev_data[`DN_RSPEV_CSLOT] != slot_of(e.qpn) ||
            rspev_data[`DN_RSPEV_RRE_INDEX] != e.rre) begin
          fail($sformatf("event qp %0d kind %0d psn %h msn %h syn %h rre %0d, expected qp %0d kind %0d psn %h msn %h syn %h rre %0d",
                         rspev_data[`DN_RSPEV_QPN], rspev_data[`DN_RSPEV_KIND],
                         rspev_data[`DN_RSPEV_PSN], rspev_data[`DN_RSPEV_MSN],
                         rspev_data[`DN_RSPEV_SYNDROME], rspev_data[`DN_RSPEV_RRE_INDEX], e.qpn,
                         e.kind, e.psn, e.msn, e.syndrome, e.rre));
        end
      end
    end
    if (!rst && rxrsp_valid && rxrsp_ready) begin
      int number;
      number = pid_frame[rxrsp_data[`DN_RXPKT_PID]];
      if (exp_rsps.size() == 0 || exp_rsps[0] != number) begin
        fail($sformatf("unexpected response packet frame %0d", number));
      end else begin
        frame_t f;
        f = sent_frames[number];
        void'(exp_rsps.pop_front());
        checked_rsps++;
        if (rxrsp_data[`DN_RXPKT_OPCODE] != f.opcode || rxrsp_data[`DN_RXPKT_PSN] != f.psn ||
            rxrsp_data[`DN_RXPKT_QPN] != f.qpn) begin
          fail($sformatf("response frame %0d: op %h psn %h qp %0d, expected op %h psn %h qp %0d",
                         number, rxrsp_data[`DN_RXPKT_OPCODE], rxrsp_data[`DN_RXPKT_PSN],
                         rxrsp_data[`DN_RXPKT_QPN], f.opcode, f.psn, f.qpn));
        end
        if (has_aeth(f.opcode) && rxrsp_data[`DN_RXPKT_AETH] != f.aeth) begin
          fail($sformatf("response frame %0d: AETH %h, expected %h", number,
                         rxrsp_data[`DN_RXPKT_AETH], f.aeth));
        end
        if (f.opcode == `DN_OP_ATOMIC_ACK && rxrsp_data[`DN_RXPKT_ATOMIC_SWAP] != f.swap) begin
          fail($sformatf("response frame %0d: atomic data %h, expected %h", number,
                         rxrsp_data[`DN_RXPKT_ATOMIC_SWAP], f.swap));
        end
      end
      rel_wait.push_back('{pid: rxrsp_data[`DN_RXPKT_PID], number: number, row: 0,
                           rows: (sent_bytes[number].size() + 127) / 128, rel: 1});
    end
  end

  // row readers and release
  read_job_t resp_inflight[$];
  read_job_t rel_inflight[$];

  always @(posedge clk) begin
    done_resp_valid <= 0;
    done_rel_valid  <= 0;
    if (rst) begin
      rd_resp_valid <= 0;
      rd_rel_valid  <= 0;
    end else begin
      // responder: read every row, then release unless held
      if (rd_resp_valid && rd_resp_ready) begin
        resp_inflight.push_back(resp_jobs[0]);
        resp_jobs[0].row++;
        if (resp_jobs[0].row == resp_jobs[0].rows) begin
          if (hold_resp) resp_held.push_back(resp_jobs[0].pid);
          void'(resp_jobs.pop_front());
        end
      end
      if (resp_jobs.size() == 0 && resp_wait.size() != 0 && rng.percent(60)) begin
        resp_jobs.push_back(resp_wait.pop_front());
      end
      rd_resp_valid <= resp_jobs.size() != 0 && !rng.percent(bp_percent);
      if (resp_jobs.size() != 0) rd_resp_data <= {resp_jobs[0].row[5:0], resp_jobs[0].pid[7:0]};
      if (rd_rel_valid && rd_rel_ready) begin
        rel_inflight.push_back(rel_jobs[0]);
        rel_jobs[0].row++;
        if (rel_jobs[0].row == rel_jobs[0].rows) void'(rel_jobs.pop_front());
      end
      if (rel_jobs.size() == 0 && rel_wait.size() != 0) rel_jobs.push_back(rel_wait.pop_front());
      rd_rel_valid <= rel_jobs.size() != 0 && !rng.percent(bp_percent);
      if (rel_jobs.size() != 0) rd_rel_data <= {rel_jobs[0].row[5:0], rel_jobs[0].pid[7:0]};
      if (rd_resp_rsp_valid) begin
        read_job_t job;
        job = resp_inflight.pop_front();
        check_row(job, rd_resp_rsp_data);
        if (job.row == job.rows - 1 && !hold_resp) begin
          done_resp_valid <= 1;
          done_resp_data  <= job.pid;
          pins[slot_of(sent_frames[job.number].qpn)]--;
        end
      end else if (!hold_resp && resp_held.size() != 0) begin
        int pid;
        pid = resp_held.pop_front();
        done_resp_valid <= 1;
        done_resp_data  <= pid;
        pins[slot_of(sent_frames[pid_frame[pid]].qpn)]--;
      end
      if (rd_rel_rsp_valid) begin
        read_job_t job;
        job = rel_inflight.pop_front();
        check_row(job, rd_rel_rsp_data);
        if (job.row == job.rows - 1) begin
          done_rel_valid <= 1;
          done_rel_data  <= job.pid;
        end
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst) begin
      for (int i = 0; i < `DN_NUM_CNT; i++) begin
        if (cnt_event[i]) seen_count[i]++;
      end
    end
  end

  // ==========================================================================
  // Setup of QPs through the fill broadcast
  // ==========================================================================
  task automatic add_qp(int unsigned qpn, bit [23:0] epsn, bit [2:0] state, int unsigned posted,
                        bit [2:0] pmtu = `DN_PMTU_1024, bit srq = 0, int slot = -1);
    logic [`DN_QPC_DYN_W-1:0] dyn;
    rstate_t s;
    int unsigned cslot;
    cslot = (slot < 0) ? cslot_of(qpn) : slot;
    qp_table[qpn] = '{cslot: cslot, state: state, pmtu: pmtu, srq: srq};
    s = '{epsn: epsn, msn: 0, in_send: 0, in_write: 0, nak_sent: 0, ack_count: 0,
          rre_tail: 0, wqe: 0, offset: 0, va: 0, rkey: 0};
    model[qpn] = s;
    rq_producer[queue_key(0, qpn)] = posted;
    rq_consumer[queue_key(0, qpn)] = 0;
    dyn = '0;
    dyn[`DN_DYN_EPSN] = epsn;
    dyn[`DN_DYN_STATE] = state;
    dyn[`DN_DYN_SQ_PSN] = 24'habcdef;
    @(posedge clk);
    dynfill_valid <= 1;
    dynfill_data  <= {dyn, cslot[10:0]};
    @(posedge clk);
    dynfill_valid <= 0;
  endtask

  // Dynamic state of a slot, read as the context cache does on an eviction
  task automatic gather_slot(int unsigned slot, output logic [`DN_QPC_DYN_W-1:0] line);
    @(posedge clk);
    dyngather_valid <= 1;
    dyngather_data  <= slot[10:0];
    @(posedge clk);
    dyngather_valid <= 0;
    repeat (2) @(posedge clk);
    #1 line = gather_data;
  endtask

  // ==========================================================================
  // Frame helpers
  // ==========================================================================
  function automatic frame_t request(int unsigned qpn, bit [7:0] op, bit [23:0] psn,
                                     int unsigned payload = 0, bit ackreq = 0);
    frame_t f;
    f = '{number: 0, ipv6: 0, opcode: op, qpn: qpn, psn: psn, ackreq: ackreq, payload: payload,
          va: 64'h1000_0000 + psn * 4096, rkey: 32'h0000_2a01, dmalen: payload, imm: 32'h1234_5678,
          swap: 64'h11, compare: 64'h22, aeth: 32'h1f00_0000 | psn, bad_icrc: 0, mac_error: 0,
          bad_port: 0};
    return f;
  endfunction

  task automatic wait_idle(int limit = 20000);
    int quiet;
    quiet = 0;
    for (int i = 0; i < limit && quiet < 200; i++) begin
      @(posedge clk);
      if (exp_reqs.size() == 0 && exp_evs.size() == 0 && exp_rsps.size() == 0 &&
          resp_jobs.size() == 0 && resp_wait.size() == 0 && rel_jobs.size() == 0 &&
          rel_wait.size() == 0 && intake_next == frame_count && !rx_tvalid)
        quiet++;
      else
        quiet = 0;
    end
    if (quiet < 200) fail("traffic did not drain");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic directed_tests();
    frame_t f;
    int     rnr_before;
    int     rnr_after;
    int     seq_before;
    int     seq_after;

    // SEND, WRITE and READ on one QP
    add_qp(5, 24'h000100, `DN_QPS_RTS, 10);
    send(request(5, `DN_OP_SEND_ONLY, 24'h100, 64));
    send(request(5, `DN_OP_SEND_FIRST, 24'h101, 1024));
    send(request(5, `DN_OP_SEND_MIDDLE, 24'h102, 1024));
    send(request(5, `DN_OP_SEND_LAST_IMM, 24'h103, 100));
    f = request(5, `DN_OP_WRITE_FIRST, 24'h104, 1024);
    f.dmalen = 2100;
    send(f);
    send(request(5, `DN_OP_WRITE_MIDDLE, 24'h105, 1024));
    send(request(5, `DN_OP_WRITE_LAST, 24'h106, 52));
    f = request(5, `DN_OP_READ_REQ, 24'h107, 0);
    f.dmalen = 2500;
    send(f);
    send(request(5, `DN_OP_WRITE_ONLY_IMM, 24'h10a, 300, 1));
    f = request(5, `DN_OP_SEND_ONLY, 24'h10b, 2000);
    f.ipv6 = 1;
    send(f);
    wait_idle();

    // duplicates: SEND again, READ again
    send(request(5, `DN_OP_SEND_ONLY, 24'h100, 64));
    f = request(5, `DN_OP_READ_REQ, 24'h107, 0);
    f.dmalen = 2500;
    send(f);
    // out of sequence: one NAK, then the expected PSN
    send(request(5, `DN_OP_SEND_ONLY, 24'h10e, 64));
    send(request(5, `DN_OP_SEND_ONLY, 24'h10f, 64));
    send(request(5, `DN_OP_SEND_ONLY, 24'h10c, 64));
    send(request(5, `DN_OP_SEND_ONLY, 24'h10d, 64, 1));
    wait_idle();

    // PSN wrap
    add_qp(7, 24'hfffffe, `DN_QPS_RTR, 8);
    send(request(7, `DN_OP_SEND_ONLY, 24'hfffffe, 32));
    send(request(7, `DN_OP_WRITE_FIRST, 24'hffffff, 1024));
    send(request(7, `DN_OP_WRITE_LAST, 24'h000000, 16));
    send(request(7, `DN_OP_SEND_ONLY, 24'h000001, 32));
    send(request(7, `DN_OP_SEND_ONLY, 24'hfffffe, 32));
    wait_idle();

    // RNR on an empty RQ, then a post, then the retry is delivered once
    add_qp(9, 24'h000500, `DN_QPS_RTS, 0);
    send(request(9, `DN_OP_SEND_ONLY, 24'h500, 200));
    wait_idle();
    if (model[9].epsn != 24'h500) fail("RNR moved the expected PSN");
    rq_producer[queue_key(0, 9)] = 1;
    send(request(9, `DN_OP_SEND_ONLY, 24'h500, 200));
    send(request(9, `DN_OP_SEND_ONLY, 24'h500, 200));
    wait_idle();

    // RNR on the first packet of a SEND: the last packet behind it is dropped
    // under the same flag, with no sequence NAK
    add_qp(17, 24'h000600, `DN_QPS_RTS, 0);
    rnr_before = seen_count.exists(`DN_CNT_RNR_NAK_SENT) ? seen_count[`DN_CNT_RNR_NAK_SENT] : 0;
    seq_before = seen_count.exists(`DN_CNT_RX_SEQ_NAK) ? seen_count[`DN_CNT_RX_SEQ_NAK] : 0;
    send(request(17, `DN_OP_SEND_FIRST, 24'h600, 1024));
    send(request(17, `DN_OP_SEND_LAST, 24'h601, 300, 1));
    wait_idle();
    rnr_after = seen_count.exists(`DN_CNT_RNR_NAK_SENT) ? seen_count[`DN_CNT_RNR_NAK_SENT] : 0;
    seq_after = seen_count.exists(`DN_CNT_RX_SEQ_NAK) ? seen_count[`DN_CNT_RX_SEQ_NAK] : 0;
    if (rnr_after != rnr_before + 1) fail($sformatf("RNR then SEND LAST: %0d RNR NAKs", rnr_after - rnr_before));
    if (seq_after != seq_before) fail($sformatf("RNR then SEND LAST: %0d sequence NAKs", seq_after - seq_before));
    if (model[17].epsn != 24'h600) fail("RNR on SEND FIRST moved the expected PSN");

    // coalesced ACKs
    add_qp(11, 24'h000020, `DN_QPS_RTS, 0);
    send(request(11, `DN_OP_WRITE_FIRST, 24'h20, 256));
    for (int i = 1; i < 8; i++) send(request(11, `DN_OP_WRITE_MIDDLE, 24'h20 + i, 256));
    send(request(11, `DN_OP_WRITE_LAST, 24'h28, 256));
    wait_idle();

    // READ ring entries in PSN order, with 4 KB MTU
    add_qp(13, 24'h000040, `DN_QPS_RTS, 0, `DN_PMTU_4096);
    for (int i = 0; i < 3; i++) begin
      f = request(13, `DN_OP_READ_REQ, 24'h40 + 3 * i, 0);
      f.dmalen = 9000;
      send(f);
    end
    f = request(13, `DN_OP_FETCH_ADD, 24'h49, 0);
    send(f);
    wait_idle();

    // drops: ICRC, MAC error, wrong port, QP not ready, unknown QP
    f = request(5, `DN_OP_SEND_ONLY, 24'h10e, 64);
    f.bad_icrc = 1;
    send(f);
    f = request(5, `DN_OP_SEND_ONLY, 24'h10e, 64);
    f.mac_error = 1;
    send(f);
    f = request(5, `DN_OP_SEND_ONLY, 24'h10e, 64);
    f.bad_port = 1;
    send(f);
    add_qp(BAD_QP_INIT, 24'h0, `DN_QPS_INIT, 4);
    send(request(BAD_QP_INIT, `DN_OP_SEND_ONLY, 24'h0, 64));
    send(request(UNKNOWN_QP, `DN_OP_SEND_ONLY, 24'h0, 64));
    send(request(5, `DN_OP_SEND_ONLY, 24'h10e, 64, 1));
    wait_idle();

    // response packets toward reliability
    f = request(5, `DN_OP_ACK, 24'h300, 0);
    send(f);
    f = request(5, `DN_OP_READ_RESP_FIRST, 24'h301, 1024);
    send(f);
    f = request(5, `DN_OP_READ_RESP_MIDDLE, 24'h302, 1024);
    send(f);
    f = request(5, `DN_OP_READ_RESP_LAST, 24'h303, 500);
    f.ipv6 = 1;
    send(f);
    f = request(5, `DN_OP_READ_RESP_ONLY, 24'h304, 200);
    f.aeth = 32'h0d00_0031;
    send(f);
    f = request(5, `DN_OP_ACK, 24'h305, 0);
    f.aeth = 32'h6000_0042;
    send(f);
    f = request(5, `DN_OP_ATOMIC_ACK, 24'h306, 0);
    f.swap = 64'h0123_4567_89ab_cdef;
    send(f);
    wait_idle();

    // opcode order errors: a middle packet with no message open, then a new
    // message inside an open one
    add_qp(15, 24'h000700, `DN_QPS_RTS, 4);
    send(request(15, `DN_OP_SEND_MIDDLE, 24'h700, 256));
    send(request(15, `DN_OP_WRITE_LAST, 24'h700, 256));
    send(request(15, `DN_OP_SEND_FIRST, 24'h700, 256));
    send(request(15, `DN_OP_WRITE_ONLY, 24'h701, 64));
    f = request(15, `DN_OP_READ_REQ, 24'h701, 0);
    f.dmalen = 100;
    send(f);
    wait_idle();
  endtask

  // Packets of two QPs arrive faster than their context lookups are
  // answered. Each stored packet has a park entry, so none is refused, the
  // park list holds far more than the 60 entries it once had, and every
  // request is committed in PSN order.
  int park_peak = 0;

  always @(posedge clk) begin
    if ($countones(u_dut.u_window.valid_reg) > park_peak) begin
      park_peak <= $countones(u_dut.u_window.valid_reg);
    end
  end

  task automatic park_test();
    localparam int PARK_FRAMES = 120;
    int drops_before;
    int peak;
    drops_before = park_drops;
    add_qp(23, 24'h0, `DN_QPS_RTS, 200);
    add_qp(24, 24'h0, `DN_QPS_RTS, 200);
    rctx_miss_percent = 100;
    park_peak = 0;
    for (int i = 0; i < PARK_FRAMES; i++) begin
      send(request(23, `DN_OP_SEND_ONLY, i, 64));
      send(request(24, `DN_OP_WRITE_ONLY, i, 64));
    end
    wait_idle();
    rctx_miss_percent = 0;
    peak = park_peak;
    $display("park: at most %0d packets parked", peak);
    if (peak <= 64) fail($sformatf("park: only %0d packets were parked at once", peak));
    if (park_drops != drops_before) fail("park: a request was dropped");
    if (model[23].epsn != PARK_FRAMES || model[24].epsn != PARK_FRAMES)
      fail("park: parked requests not committed");
  endtask

  // One QP's committed requests may take most of the buffer while the
  // responder holds them, and another QP's requests and responses still pass.
  // ==========================================================================
  // Cut of an SRQ SEND by a QP error notice
  // ==========================================================================
  logic [`DN_RXCUT_W-1:0] cuts_seen[$];

  always @(posedge clk) begin
    cut_ready <= rng.percent(60);
    if (!rst && cut_valid && cut_ready) cuts_seen.push_back(cut_data);
  end

  task automatic notice(int unsigned qpn, int unsigned slot, bit [9:0] rcqn, bit [7:0] srqn,
                        bit [2:0] pmtu);
    @(posedge clk);
    qperr_valid <= 1;
    qperr_data  <= '0;
    qperr_data[`DN_QPERR_QPN]   <= qpn[13:0];
    qperr_data[`DN_QPERR_CSLOT] <= slot[10:0];
    qperr_data[`DN_QPERR_RCQN]  <= rcqn;
    qperr_data[`DN_QPERR_SRQN]  <= srqn;
    qperr_data[`DN_QPERR_PMTU]  <= pmtu;
    @(posedge clk);
    qperr_valid <= 0;
    repeat (16) @(posedge clk);
  endtask

  // QP 60 takes an SRQ WQE with the first packet of a SEND, and its line is
  // evicted and filled again into an overflow slot. QP 61 is then filled into
  // QP 60's old slot and takes the next SRQ WQE. A notice for QP 60 names the
  // slot that the completion engine's pinned lookup gave. The cut must carry
  // QP 60's WQE, PSN and offset with the notice's CQ, SRQ and PMTU, release
  // the pin, and leave QP 61's SEND going on in the old slot.
  task automatic cut_test();
    localparam int unsigned MOVED = 1030;
    logic [`DN_QPC_DYN_W-1:0] line;
    logic [`DN_RXCUT_W-1:0] cut;
    int unsigned key;
    int unsigned taken;
    int waited;
    key = queue_key(1, 3);
    rq_producer[key] = 8;
    rq_consumer[key] = 0;
    add_qp(60, 24'h300, `DN_QPS_RTS, 0, `DN_PMTU_1024, 1);
    send(request(60, `DN_OP_SEND_FIRST, 24'h300, 1024, 1));
    wait_idle();
    taken = last_taken[key];

    gather_slot(qp_table[60].cslot, line);
    @(posedge clk);
    dynfill_valid <= 1;
    dynfill_data  <= {line, 11'(MOVED)};
    @(posedge clk);
    dynfill_valid <= 0;
    qp_table[60].cslot = MOVED;

    add_qp(61, 24'h500, `DN_QPS_RTS, 0, `DN_PMTU_1024, 1, cslot_of(60));
    send(request(61, `DN_OP_SEND_FIRST, 24'h500, 1024, 1));
    wait_idle();

    pins[MOVED]++;
    qp_table[60].state = `DN_QPS_ERROR;
    notice(60, MOVED, 10'd77, 8'd3, `DN_PMTU_1024);
    for (waited = 0; waited < 200 && cuts_seen.size() == 0; waited++) @(posedge clk);
    if (cuts_seen.size() != 1) begin
      fail($sformatf("cut: %0d cuts for QP 60's notice", cuts_seen.size()));
    end else begin
      cut = cuts_seen.pop_front();
      if (cut[`DN_RXCUT_QPN] != 60 || cut[`DN_RXCUT_INDEX] != 16'(taken) ||
          cut[`DN_RXCUT_EPSN] != 24'h301 || cut[`DN_RXCUT_OFFSET] != 1024 ||
          cut[`DN_RXCUT_RCQN] != 10'd77 || cut[`DN_RXCUT_SRQN] != 8'd3 ||
          cut[`DN_RXCUT_PMTU] != `DN_PMTU_1024)
        fail($sformatf("cut: QP %0d, WQE %0d, EPSN %h, offset %0d, CQ %0d, SRQ %0d, PMTU %0d, expected QP 60, WQE %0d, EPSN 301, offset 1024, CQ 77, SRQ 3, PMTU %0d",
                       cut[`DN_RXCUT_QPN], cut[`DN_RXCUT_INDEX], cut[`DN_RXCUT_EPSN],
                       cut[`DN_RXCUT_OFFSET], cut[`DN_RXCUT_RCQN], cut[`DN_RXCUT_SRQN],
                       cut[`DN_RXCUT_PMTU], taken, `DN_PMTU_1024));
    end
    if (pins[MOVED] != 0) fail($sformatf("cut: the notice's slot holds %0d pins", pins[MOVED]));
    model[60].in_send = 0;

    send(request(61, `DN_OP_SEND_MIDDLE, 24'h501, 1024));
    send(request(61, `DN_OP_SEND_LAST, 24'h502, 100, 1));
    send(request(60, `DN_OP_SEND_MIDDLE, 24'h301, 1024));
    wait_idle();
    if (model[61].epsn != 24'h503) fail("cut: QP 61's SEND did not go on in the old slot");

    // a notice of a QP with no SEND in progress cuts nothing and still unpins
    pins[cslot_of(60)]++;
    qp_table[61].state = `DN_QPS_ERROR;
    notice(61, cslot_of(60), 10'd77, 8'd3, `DN_PMTU_1024);
    repeat (50) @(posedge clk);
    if (cuts_seen.size() != 0) fail("cut: a notice of a QP between messages cut a WQE");
    if (pins[cslot_of(60)] != 0) fail("cut: the second notice's slot stays pinned");
  endtask

  task automatic hold_test();
    // 4,000-byte frames of 8 cells each, 216 of the 232 request cells, and
    // a 2,000-byte frame of 4 cells afterwards to fill the buffer
    localparam int HOLD_FRAMES = 27;
    int held_count;
    add_qp(21, 24'h0, `DN_QPS_RTS, 100);
    add_qp(22, 24'h0, `DN_QPS_RTS, 100);
    hold_resp = 1;
    for (int i = 0; i < HOLD_FRAMES; i++) send(request(21, `DN_OP_SEND_ONLY, i, 4000));
    for (int i = 0; i < 6; i++) begin
      send(request(22, `DN_OP_SEND_ONLY, i, 100));
      send(request(5, `DN_OP_ACK, 24'h400 + i, 0));
    end
    wait_idle();
    held_count = resp_held.size();
    if (model[21].epsn != HOLD_FRAMES) fail("hold: a request of QP 21 was not committed");
    if (model[22].epsn != 6) fail("hold: QP 22 was blocked");
    if (held_count == 0) fail("hold: nothing held");
    send(request(21, `DN_OP_SEND_ONLY, HOLD_FRAMES, 2000));
    wait_idle();
    if (model[21].epsn != HOLD_FRAMES + 1) fail("hold: the filling request was not committed");

    // With the buffer held, a request without room is refused at once: the
    // stream takes its beats without a stall, the commit stage answers it with
    // an RNR NAK, a later PSN of the QP is dropped without a NAK of its own,
    // a refused duplicate is still answered, and a response still enters.
    room_test(22, 6);
    hold_resp = 0;
    wait_idle();
    send(request(22, `DN_OP_SEND_ONLY, 6, 4000));
    wait_idle();
    if (model[22].epsn != 7) fail("hold: the resent request was not committed");

    // The same again with the buffer held by a second round of QP 21
    hold_resp = 1;
    for (int i = 0; i <= HOLD_FRAMES; i++) begin
      send(request(21, `DN_OP_SEND_ONLY, HOLD_FRAMES + 1 + i, 4000));
    end
    wait_idle();
    room_test(22, 7);
    hold_resp = 0;
    wait_idle();
    send(request(22, `DN_OP_SEND_ONLY, 7, 4000));
    wait_idle();
    if (model[22].epsn != 8) fail("hold: a request with room was not committed");
  endtask

  task automatic room_test(int unsigned qpn, bit [23:0] epsn);
    longint started;
    int refused_before;
    int rnr_before;
    refused_before = refused_seen;
    rnr_before = expect_count.exists(`DN_CNT_RNR_NAK_SENT) ? expect_count[`DN_CNT_RNR_NAK_SENT] : 0;
    if (u_dut.u_cell_alloc.free_count >= 8 + RESP_RESERVE + 8 + 1)
      fail($sformatf("room: %0d cells free, the buffer is not full", u_dut.u_cell_alloc.free_count));
    started = cycle;
    send(request(qpn, `DN_OP_SEND_ONLY, epsn, 4000));
    send(request(qpn, `DN_OP_SEND_ONLY, epsn + 1, 4000));
    send(request(qpn, `DN_OP_SEND_ONLY, epsn - 1, 4000));
    send(request(5, `DN_OP_ACK, 24'h500 + epsn, 0));
    // 3 frames of 32 beats and one of 1, taken in about as many cycles
    if (cycle - started > 3 * 32 + 1 + 20) fail("room: the stream waited for room");
    wait_idle();
    if (model[qpn].epsn != epsn) fail("room: a request without room was committed");
    if (refused_seen - refused_before != 1) fail("room: the refused request was not dropped at commit");
    if (expect_count[`DN_CNT_RNR_NAK_SENT] != rnr_before + 1)
      fail("room: the refused request drew no RNR NAK");

    // its resend, refused again while the buffer is still held, draws an RNR
    // NAK of its own
    send(request(qpn, `DN_OP_SEND_ONLY, epsn, 4000));
    wait_idle();
    if (model[qpn].epsn != epsn) fail("room: a resend without room was committed");
    if (refused_seen - refused_before != 2) fail("room: the refused resend was not dropped at commit");
    if (expect_count[`DN_CNT_RNR_NAK_SENT] != rnr_before + 2)
      fail("room: the refused resend drew no RNR NAK");
  endtask

  // random traffic over several QPs with loss, duplicates and backpressure
  typedef struct {
    bit [23:0] next_psn;
    int        message_left;
    bit [7:0]  kind;
    frame_t    history[int unsigned];
  } sender_t;

  sender_t senders[RANDOM_QPS];

  function automatic frame_t next_packet(int index);
    frame_t f;
    int unsigned qpn;
    bit [7:0] op;
    qpn = 60 + index;
    if (senders[index].message_left == 0) begin
      int choice;
      choice = rng.below(10);
      senders[index].message_left = (choice < 7) ? rng.range(1, 4) : 1;
      senders[index].kind = (choice < 4) ? 0 : (choice < 7) ? 1 : (choice < 9) ? 2 : 3;
      if (senders[index].message_left == 1) begin
        case (senders[index].kind)
          0: op = `DN_OP_SEND_ONLY;
          1: op = `DN_OP_WRITE_ONLY;
          2: op = `DN_OP_READ_REQ;
          default: op = `DN_OP_WRITE_ONLY_IMM;
        endcase
      end else begin
        op = (senders[index].kind == 0) ? `DN_OP_SEND_FIRST : `DN_OP_WRITE_FIRST;
      end
    end else if (senders[index].message_left == 1) begin
      op = (senders[index].kind == 0) ? `DN_OP_SEND_LAST : `DN_OP_WRITE_LAST;
    end else begin
      op = (senders[index].kind == 0) ? `DN_OP_SEND_MIDDLE : `DN_OP_WRITE_MIDDLE;
    end
    senders[index].message_left--;
    f = request(qpn, op, senders[index].next_psn,
                (op == `DN_OP_READ_REQ) ? 0 :
                (op inside {`DN_OP_SEND_FIRST, `DN_OP_SEND_MIDDLE, `DN_OP_WRITE_FIRST,
                            `DN_OP_WRITE_MIDDLE}) ? 1024 : rng.range(0, 1500),
                rng.percent(20));
    if (op == `DN_OP_READ_REQ) f.dmalen = rng.range(0, 5000);
    f.ipv6 = rng.percent(30);
    senders[index].history[f.psn] = f;
    senders[index].next_psn += (op == `DN_OP_READ_REQ) ?
        ((f.dmalen == 0) ? 1 : (f.dmalen + 1023) / 1024) : 1;
    return f;
  endfunction

  task automatic random_test(int frames);
    for (int q = 0; q < RANDOM_QPS; q++) begin
      add_qp(60 + q, 24'hfffff0 + q * 3, `DN_QPS_RTS, 100000);
      senders[q].next_psn = 24'hfffff0 + q * 3;
      senders[q].message_left = 0;
      senders[q].history.delete();
    end
    bp_percent = 20;
    rctx_miss_percent = 5;
    for (int n = 0; n < frames; n++) begin
      int q;
      frame_t f;
      q = rng.below(RANDOM_QPS);
      if (rng.percent((model[60 + q].epsn != senders[q].next_psn) ? 25 : 3) &&
          senders[q].history.size() != 0) begin
        // go back to the expected PSN, as the sender would after a NAK
        bit [23:0] psn;
        psn = model[60 + q].epsn;
        if (senders[q].history.exists(psn)) begin
          f = senders[q].history[psn];
          f.bad_icrc = 0;
          send(f);
        end
        continue;
      end
      f = next_packet(q);
      f.bad_icrc = rng.percent(2);
      send(f);
    end
    bp_percent = 0;
    rctx_miss_percent = 0;
    wait_idle(100000);
  endtask

  // reset in mid-traffic, with a frame offered in the first cycle after it
  task automatic reset_test();
    localparam int unsigned RESET_QP = 1000;
    bp_percent = 10;
    fork
      begin
        // a QP without a context, so nothing left from the earlier phases
        // decides what is expected of these frames
        for (int i = 0; i < 40; i++) send(request(RESET_QP, `DN_OP_SEND_ONLY, 24'h800 + i, 700));
      end
      begin
        repeat (150) @(posedge clk);
        rst <= 1;
      end
    join_any
    disable fork;
    repeat (4) @(posedge clk);
    rx_tvalid <= 1;
    rx_tlast  <= 0;
    rst       <= 0;
    @(posedge clk);
    if (rx_tready) fail("tready high in the first cycle after reset");
    rx_tvalid <= 0;
    bp_percent = 0;
  endtask

  task automatic clear_models();
    exp_reqs.delete();
    exp_evs.delete();
    exp_rsps.delete();
    resp_jobs.delete();
    resp_wait.delete();
    rel_jobs.delete();
    rel_wait.delete();
    resp_inflight.delete();
    rel_inflight.delete();
    resp_held.delete();
    ctx_answers.delete();
    pins.delete();
    sent_frames.delete();
    sent_bytes.delete();
    frame_done.delete();
    last_committed.delete();
    frame_count = 0;
    intake_next = 0;
    expect_count.delete();
    seen_count.delete();
    park_drops = 0;
    refused_seen = 0;
    refused.delete();
    room_refused.delete();
    checked_reqs = 0;
    checked_evs = 0;
    checked_rsps = 0;
    checked_rows = 0;
  endtask

  task automatic final_checks(string phase);
    int expected;
    $display("%s: %0d frames, %0d requests, %0d events, %0d responses, %0d rows checked, %0d parked or full drops, %0d refused at commit",
             phase, frame_count, checked_reqs, checked_evs, checked_rsps, checked_rows, park_drops,
             refused_seen);
    foreach (seen_count[i]) $display("  counter %0d: %0d", i, seen_count[i]);
    foreach (pins[slot]) begin
      if (pins[slot] != 0) fail($sformatf("%s: slot %0d holds %0d pins", phase, slot, pins[slot]));
    end
    repeat (100) @(posedge clk);
    if (u_dut.u_cell_alloc.free_count != `DN_RX_CELLS)
      fail($sformatf("%s: %0d cells free at the end", phase, u_dut.u_cell_alloc.free_count));
    if (u_dut.u_window.valid_reg != 0) fail($sformatf("%s: park list not empty at the end", phase));
    expected = 0;
    foreach (sent_frames[i]) begin
      if (sent_frames[i].bad_icrc && !sent_frames[i].mac_error) expect_count[`DN_CNT_RX_ICRC_DROP]++;
      if (sent_frames[i].mac_error) expect_count[`DN_CNT_RX_MAC_DROP]++;
      if (sent_frames[i].bad_port) expect_count[`DN_CNT_RX_NONROCE_DROP]++;
    end
    expect_count[`DN_CNT_RX_FRAMES] = frame_count;
    if (refused_seen != (expect_count.exists(`DN_CNT_RX_PARK_DROP) ? expect_count[`DN_CNT_RX_PARK_DROP] : 0))
      fail($sformatf("%s: %0d refused at commit, the model expected %0d", phase, refused_seen,
                     expect_count[`DN_CNT_RX_PARK_DROP]));
    expect_count[`DN_CNT_RX_PARK_DROP] = refused_seen + park_drops;
    for (int i = 0; i < `DN_NUM_CNT; i++) begin
      int want;
      int got;
      want = expect_count.exists(i) ? expect_count[i] : 0;
      got = seen_count.exists(i) ? seen_count[i] : 0;
      if (want != got) fail($sformatf("%s: counter %0d counted %0d, expected %0d", phase, i, got, want));
    end
    // dynamic state returned on a gather matches the model
    foreach (model[qpn]) begin
      logic [`DN_QPC_DYN_W-1:0] g;
      gather_slot(qp_table[qpn].cslot, g);
      if (g[`DN_DYN_EPSN] != model[qpn].epsn || g[`DN_DYN_MSN] != model[qpn].msn ||
          g[`DN_DYN_RRE_TAIL] != model[qpn].rre_tail || g[255:0] != 0 || g[`DN_DYN_STATE] != 0)
        fail($sformatf("%s: gather of QP %0d: epsn %h msn %h, expected %h %h", phase, qpn,
                       g[`DN_DYN_EPSN], g[`DN_DYN_MSN], model[qpn].epsn, model[qpn].msn));
    end
  endtask

  initial begin
    longint unsigned seed;
    // the run's seed comes from the simulator's seed unless it is given
    if (!$value$plusargs("seed=%d", seed)) seed = {32'($urandom), 32'($urandom)};
    rng = new(seed);
    cfg = '0;
    cfg[`DN_CFG_ACK_COALESCE] = COALESCE;
    dynfill_valid = 0;
    dyngather_valid = 0;
    qperr_valid = 0;
    rd_resp_valid = 0;
    rd_rel_valid = 0;
    rst = 1;
    repeat (5) @(posedge clk);
    if (rx_tready) fail("tready high during reset");
    rst <= 0;
    @(posedge clk);
    while (!init_done) begin
      if (rx_tready) fail("tready high before init_done");
      @(posedge clk);
    end

    directed_tests();
    hold_test();
    park_test();
    cut_test();
    final_checks("directed");
    clear_models();
    model.delete();
    random_test(RANDOM_FRAMES);
    final_checks("random");

    reset_test();
    clear_models();
    model.delete();
    qp_table.delete();
    while (!init_done) @(posedge clk);
    random_test(RANDOM_FRAMES / 3);
    final_checks("after reset");

    // queues hold several posted WQEs, so takes with a WQE behind them occur
    $display("read-ahead hints: %0d", hints_seen);
    if (hints_seen == 0) fail("no read-ahead hint was seen");

    if (errors == 0) $display("PASS rxp seed %0d", seed);
    else $display("FAIL rxp seed %0d: %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #(CLOCK_NS * 3000000);
    $error("timeout");
    $finish;
  end

endmodule
