// ----------------------------------------------------------------------------
// tb.sv
// Many QPs in one context set over a lossy link
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned PAIRS        = 24;
  localparam int unsigned ROUNDS       = 8;
  localparam int unsigned SETS         = 256;
  localparam int unsigned TICK_CYCLES  = 64;
  localparam bit [4:0]    TIMEOUT_CODE = 5'd7;
  localparam int unsigned LINK_CYCLES  = 60;

  // drop, reorder and corrupt rates, in parts per thousand
  localparam int unsigned DROP         = 10;
  localparam int unsigned REORDER      = 10;
  localparam int unsigned CORRUPT      = 10;

  dn_harness h ();

  int unsigned posted[2][int unsigned];

  // One signaled WQE of a random kind from side's qpn
  task automatic post_one(int side, int unsigned qpn, int unsigned peer_qpn);
    bit [7:0]        op;
    int unsigned     kind;
    longint unsigned length;
    longint unsigned offset;
    kind   = h.random.below(100);
    length = h.random.percent(8) ? 0 : h.random.range(1, 9000);
    offset = h.random.percent(30) ? PAGE_4K - h.random.range(1, 200) : 0;
    if (kind < 30) begin
      op = h.random.percent(50) ? WOP_SEND : WOP_SEND_IMM;
    end else if (kind < 65) begin
      op = h.random.percent(50) ? WOP_WRITE : WOP_WRITE_IMM;
    end else if (kind < 90) begin
      op = WOP_READ;
    end else begin
      op = h.random.percent(50) ? WOP_FETCH_ADD : WOP_CMP_SWAP;
    end
    h.post_transfer(side, qpn, peer_qpn, op, length, h.random.range(1, 4), offset, 1'b0, 1'b1,
                    h.random.percent(20));
    posted[side][qpn]++;
  endtask

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    dn_model_qp  qp;

    h.test_name      = "top_ctx_thrash_lossy";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_ctx_thrash_lossy");

    // write-backs land late on both sides
    h.a.mem.set_latency(40, 700, 200);
    h.b.mem.set_latency(40, 700, 200);
    h.a.mem.set_backpressure(30, 30, 100, 100, 50);
    h.b.mem.set_backpressure(30, 30, 100, 100, 50);
    h.set_lossy();
    h.link.set_latency(LINK_CYCLES);
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // QPN modulo 256 is the set: A's QPs all in set 5, B's all in set 9
    for (int unsigned i = 0; i < PAIRS; i++) begin
      cfg_a = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, 24'(h.random.next64()), 24'(i), 1);
      cfg_b = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, 24'(i), cfg_a.sq_psn, 1);
      cfg_a.timeout = TIMEOUT_CODE;
      cfg_b.timeout = TIMEOUT_CODE;
      h.connect(5 + SETS * i, 9 + SETS * (i + 1), cfg_a, cfg_b);
      posted[0][5 + SETS * i]       = 0;
      posted[1][9 + SETS * (i + 1)] = 0;
    end

    h.commit_on_answers();
    h.link.a_to_b.set_impairments(DROP, REORDER, 0, CORRUPT);
    h.link.b_to_a.set_impairments(DROP, REORDER, 0, CORRUPT);

    // rounds of small work on every QP, so lines are evicted and refilled
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      for (int unsigned i = 0; i < PAIRS; i++) begin
        post_one(0, 5 + SETS * i, 9 + SETS * (i + 1));
        post_one(1, 9 + SETS * (i + 1), 5 + SETS * i);
      end
      for (int unsigned i = 0; i < PAIRS; i++) begin
        h.a.ring_sq(5 + SETS * i);
        h.b.ring_sq(9 + SETS * (i + 1));
      end
      repeat (h.random.range(100, 1500)) @(posedge h.clk);
    end

    h.wait_quiet(1_000_000);
    h.link.set_lossless();

    // every WQE completed once, and every QP still in RTS
    for (int unsigned i = 0; i < PAIRS; i++) begin
      qp = h.a.model.qps[5 + SETS * i];
      if (qp.send_completions != posted[0][5 + SETS * i] || qp.state != QPS_RTS) begin
        h.fail($sformatf("A QP %0d completed %0d of %0d WQEs, state %0d", 5 + SETS * i,
                         qp.send_completions, posted[0][5 + SETS * i], qp.state));
      end
      qp = h.b.model.qps[9 + SETS * (i + 1)];
      if (qp.send_completions != posted[1][9 + SETS * (i + 1)] || qp.state != QPS_RTS) begin
        h.fail($sformatf("B QP %0d completed %0d of %0d WQEs, state %0d", 9 + SETS * (i + 1),
                         qp.send_completions, posted[1][9 + SETS * (i + 1)], qp.state));
      end
    end
    h.finish();
  end

endmodule
