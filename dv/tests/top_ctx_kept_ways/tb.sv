// ----------------------------------------------------------------------------
// tb.sv
// Context set still serving after abandoned fills
// ----------------------------------------------------------------------------
// Engine B's context cache has 256 sets of four ways, and QP n falls in set
// n mod 256. Twelve QPs of one set on B are pushed out of the cache by
// traffic on four other QPs of the set. Each of the twelve then receives
// frames that the specification drops (a bad ICRC, a MAC error, a QP still
// in INIT, or a QP in INIT destroyed right behind its frame), so any
// context fill they start may never be looked up again. Four more QPs of
// the set have their send doorbell rung while in INIT. New traffic on the
// set's QPs, old and freshly created, must still complete within a bound.
// A fill shows at B's host port as a read of the QP's context line.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     SETS           = 256;
  localparam int unsigned     SET            = 9;
  localparam int unsigned     ABANDONED      = 12;
  localparam int unsigned     WORKING        = 4;
  localparam int unsigned     FRESH          = 4;
  localparam int unsigned     RUNG           = 4;
  localparam int unsigned     RUNG_FIRST     = 20;
  localparam int unsigned     PEER_A         = 300;
  localparam int unsigned     FRAMES_EACH    = 3;
  localparam int unsigned     PAYLOAD_BYTES  = 900;
  localparam int unsigned     FILL_CYCLES    = 1500;
  localparam int unsigned     HOST_LATENCY   = 200;
  localparam longint unsigned BOUND_CYCLES   = 150_000;
  localparam int unsigned     CNT_ICRC_DROP  = 2;
  localparam int unsigned     CNT_MAC_DROP   = 3;
  localparam int unsigned     CNT_QP_DROP    = 5;
  localparam int unsigned     CNT_PARK_DROP  = 6;
  localparam bit [7:0]        STATUS_BUSY    = 8'd4;
  localparam int unsigned     BUSY_CYCLES    = 100;
  localparam int unsigned     BUSY_TRIES     = 100;

  dn_harness h ();

  int unsigned bad_icrc;
  int unsigned mac_errors;
  int unsigned not_ready;
  int unsigned busy_answers;

  // QP k of the set on B, and its peer on A in a set of its own
  function automatic int unsigned set_qp(int unsigned k);
    return SET + SETS * (k + 1);
  endfunction

  function automatic int unsigned peer_qp(int unsigned k);
    return PEER_A + k;
  endfunction

  task automatic make_pair(int unsigned k, bit [2:0] state, bit [2:0] peer_state = QPS_RTS);
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    cfg_a      = h.pair_config(PMTU_1024, 1'b0, 24'(k * 4099 + 1), 24'(k * 811 + 2), 1);
    cfg_b      = h.pair_config(PMTU_1024, 1'b0, 24'(k * 811 + 2), 24'(k * 4099 + 1), 1);
    cfg_a.dqpn = set_qp(k);
    cfg_b.dqpn = peer_qp(k);
    cfg_a.dmac = h.b.model.cfg.mac;
    cfg_b.dmac = h.a.model.cfg.mac;
    cfg_a.dip  = {h.b.model.cfg.ipv4, 96'h0};
    cfg_b.dip  = {h.a.model.cfg.ipv4, 96'h0};
    fork
      h.a.create_qp(peer_qp(k), cfg_a, (state == QPS_RTS) ? QPS_RTS : peer_state);
      h.b.create_qp(set_qp(k), cfg_b, state);
    join
  endtask

  // The rung QPs and their peers left out of the quiet check
  function automatic void set_aside_rung(bit aside);
    for (int unsigned k = RUNG_FIRST; k < RUNG_FIRST + RUNG; k++) begin
      h.b.model.qps[set_qp(k)].abandoned  = aside;
      h.a.model.qps[peer_qp(k)].abandoned = aside;
    end
  endfunction

  // INIT to RTS with the PSNs of the QP's line
  task automatic make_ready(int unsigned k);
    dn_model_qp qp;
    qp = h.b.model.qps[set_qp(k)];
    h.b.modify_qp(set_qp(k), QPS_RTR, 1'b0, 0, 1'b1, qp.cfg.epsn);
    h.b.modify_qp(set_qp(k), QPS_RTS, 1'b1, qp.cfg.sq_psn, 1'b0, 0);
  endtask

  localparam int unsigned KIND_ICRC    = 0;
  localparam int unsigned KIND_MAC     = 1;
  localparam int unsigned KIND_INIT    = 2;
  localparam int unsigned KIND_DESTROY = 3;
  localparam int unsigned KIND_RUNG    = 4;
  localparam int unsigned KINDS        = 5;

  int unsigned injected[KINDS];
  int unsigned filled[KINDS];
  bit          destroyed[int unsigned];

  function automatic int unsigned kind_of(int unsigned k, int unsigned n);
    if (k % 4 >= 2) begin
      return (n == 0) ? KIND_DESTROY : KIND_INIT;
    end
    if (k % 4 == 1) begin
      return KIND_INIT;
    end
    return n % 2;
  endfunction

  // Reads of B's context line of a QP since a cycle
  function automatic int unsigned context_reads(int unsigned qpn, longint unsigned since);
    longint unsigned line;
    int unsigned     count;
    line  = h.b.QPC_BASE + QPC_BYTES * qpn;
    count = 0;
    foreach (h.b_host_reads[i]) begin
      if (h.b_host_reads[i].cycle >= since && line >= h.b_host_reads[i].address &&
          line < h.b_host_reads[i].address + 128 * h.b_host_reads[i].lines) begin
        count++;
      end
    end
    return count;
  endfunction

  // QP_DESTROY, tried again while B answers busy
  task automatic destroy(int unsigned qpn);
    bit [7:0]    status;
    int unsigned tries;
    tries = 0;
    do begin
      h.b.command(h.b.CMD_QP_DESTROY, qpn, 0, 0, 0, 0, status);
      tries++;
      if (status == STATUS_BUSY) begin
        busy_answers++;
        repeat (BUSY_CYCLES) @(posedge h.clk);
      end
    end while (status == STATUS_BUSY && tries < BUSY_TRIES);
    if (status != 0) begin
      h.fail($sformatf("QP_DESTROY of B's QP %0d ended with status %0d after %0d tries", qpn,
                       status, tries));
    end
  endtask

  // A SEND at the expected PSN of B's QP k, sent straight into B's receive
  // port. KIND_ICRC spoils the ICRC, KIND_MAC raises the MAC error, and the
  // others are good frames for a QP in INIT, or one that no longer exists.
  task automatic inject(int unsigned k, int unsigned kind);
    dn_roce_packet packet;
    dn_model_qp    peer;
    dn_bytes_t     data;
    peer           = h.a.model.qps[peer_qp(k)];
    packet         = h.a.model.skeleton(peer);
    packet.opcode  = OP_SEND_ONLY;
    packet.psn     = peer.next_psn;
    packet.ackreq  = 1'b1;
    packet.payload = h.a.random_bytes(PAYLOAD_BYTES);
    injected[kind]++;
    if (kind == KIND_ICRC) begin
      data = packet.pack();
      packet.icrc          = {data[data.size()-4], data[data.size()-3], data[data.size()-2],
                              data[data.size()-1]} ^ 32'h0000_0100;
      packet.icrc_override = 1'b1;
      bad_icrc++;
    end else if (kind == KIND_MAC) begin
      mac_errors++;
    end else begin
      not_ready++;
    end
    data = packet.pack();
    h.link.a_to_b.source.send(data, kind == KIND_MAC);
    if (kind == KIND_DESTROY) begin
      destroy(set_qp(k));
      destroyed[k] = 1'b1;
    end
  endtask

  task automatic post_round(int unsigned k);
    h.post_transfer(0, peer_qp(k), set_qp(k), WOP_SEND, h.random.range(1, 5000), 2);
    h.post_transfer(0, peer_qp(k), set_qp(k), WOP_WRITE, h.random.range(1, 8000), 1);
    h.post_transfer(1, set_qp(k), peer_qp(k), WOP_WRITE_IMM, h.random.range(1, 5000), 2);
    h.post_transfer(1, set_qp(k), peer_qp(k), WOP_READ, h.random.range(1, 6000), 1);
    h.a.ring_sq(peer_qp(k));
    h.b.ring_sq(set_qp(k));
  endtask

  task automatic check_drops();
    bit [31:0] value;
    int unsigned expected[int unsigned];
    expected[CNT_ICRC_DROP] = bad_icrc;
    expected[CNT_MAC_DROP]  = mac_errors;
    expected[CNT_QP_DROP]   = not_ready;
    expected[CNT_PARK_DROP] = 0;
    foreach (expected[n]) begin
      h.b.read_counter(n, value);
      $display("top_ctx_kept_ways: B counter %0d reads %0d, expected %0d", n, value, expected[n]);
      if (value != expected[n]) begin
        h.fail($sformatf("B counter %0d reads %0d, expected %0d", n, value, expected[n]));
      end
    end
  endtask

  initial begin
    longint unsigned start;
    longint unsigned took;
    longint unsigned since;
    int unsigned     kind;

    h.test_name      = "top_ctx_kept_ways";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_ctx_kept_ways");
    h.a.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 40);
    h.b.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 40);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // QPs to abandon, three in four left in INIT
    for (int unsigned k = 0; k < ABANDONED; k++) begin
      make_pair(k, (k % 4 >= 1) ? QPS_INIT : QPS_RTS, QPS_INIT);
    end

    // QPs in INIT with a WRITE posted, to be rung before they are ready
    for (int unsigned k = RUNG_FIRST; k < RUNG_FIRST + RUNG; k++) begin
      make_pair(k, QPS_INIT, QPS_RTS);
      h.post_transfer(1, set_qp(k), peer_qp(k), WOP_WRITE, h.random.range(1, 4000), 1);
    end

    // traffic on four other QPs of the set pushes them out
    for (int unsigned k = ABANDONED; k < ABANDONED + WORKING; k++) begin
      make_pair(k, QPS_RTS);
    end
    for (int unsigned k = ABANDONED; k < ABANDONED + WORKING; k++) begin
      post_round(k);
    end
    h.wait_quiet(400_000);

    // frames that may start a fill and are then dropped
    h.meter_log = 1'b1;
    for (int unsigned n = 0; n < FRAMES_EACH; n++) begin
      for (int unsigned k = 0; k < ABANDONED; k++) begin
        kind  = kind_of(k, n);
        since = h.cycle;
        inject(k, kind);
        repeat (FILL_CYCLES) @(posedge h.clk);
        if (context_reads(set_qp(k), since) > 0) begin
          filled[kind]++;
        end
      end
    end
    for (int unsigned k = RUNG_FIRST; k < RUNG_FIRST + RUNG; k++) begin
      since = h.cycle;
      injected[KIND_RUNG]++;
      h.b.ring_sq(set_qp(k));
      repeat (FILL_CYCLES) @(posedge h.clk);
      if (context_reads(set_qp(k), since) > 0) begin
        filled[KIND_RUNG]++;
      end
      if (h.b.model.qps[set_qp(k)].request_frames != 0) begin
        h.fail($sformatf("B's QP %0d sent its WRITE while in INIT", set_qp(k)));
      end
    end
    h.meter_log = 1'b0;
    repeat (FILL_CYCLES) @(posedge h.clk);
    check_drops();
    $display("top_ctx_kept_ways: frames followed by a context read of their QP: bad ICRC %0d of %0d, MAC error %0d of %0d, QP in INIT %0d of %0d, QP destroyed behind it %0d of %0d",
             filled[KIND_ICRC], injected[KIND_ICRC], filled[KIND_MAC], injected[KIND_MAC],
             filled[KIND_INIT], injected[KIND_INIT], filled[KIND_DESTROY],
             injected[KIND_DESTROY]);
    $display("top_ctx_kept_ways: send doorbells of QPs in INIT followed by a context read %0d of %0d",
             filled[KIND_RUNG], injected[KIND_RUNG]);
    $display("top_ctx_kept_ways: QP_DESTROY answered busy %0d times", busy_answers);

    // the set must still take old and new QPs
    start = h.cycle;
    for (int unsigned k = ABANDONED + WORKING; k < ABANDONED + WORKING + FRESH; k++) begin
      make_pair(k, QPS_RTS);
    end
    for (int unsigned k = ABANDONED; k < ABANDONED + WORKING + FRESH; k++) begin
      post_round(k);
    end
    set_aside_rung(1'b1);
    h.wait_quiet(BOUND_CYCLES);
    took = h.cycle - start;
    $display("top_ctx_kept_ways: traffic of %0d QPs of set %0d done %0d cycles after the abandoned fills, bound %0d",
             WORKING + FRESH, SET, took, BOUND_CYCLES);
    if (took > BOUND_CYCLES) begin
      h.fail($sformatf("set %0d took %0d cycles to serve new traffic, more than %0d", SET, took,
                       BOUND_CYCLES));
    end

    // the rung QPs made ready and rung again
    set_aside_rung(1'b0);
    for (int unsigned k = RUNG_FIRST; k < RUNG_FIRST + RUNG; k++) begin
      make_ready(k);
      h.b.ring_sq(set_qp(k));
    end
    h.wait_quiet(BOUND_CYCLES);

    h.finish();
  end

endmodule
