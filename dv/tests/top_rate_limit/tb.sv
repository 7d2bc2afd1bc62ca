// ----------------------------------------------------------------------------
// tb.sv
// Three rate-limited QPs beside unlimited bulk WRITEs
// ----------------------------------------------------------------------------
// Three QPs are limited to 1, 16 and 96 units of 64 bytes a tick of 256
// cycles, which is 0.64, 10.24 and 61.44 Gb/s at 320 MHz, while eight
// unlimited QPs stream 1 MiB WRITEs. Past the burst, each limited QP must
// send within 2% of its rate over a window of 100,000 cycles. The rate is
// taken on frame bytes, as in top_rate_wake, from the first beat of one
// frame to the first beat of the last frame in the window, so a frame cut by
// the window edge does not count. The unlimited QPs must fill the rest of
// the link, so the link carries at least 95% of line rate in the window, the
// aggregate floor of the isolation target.
//
// Within a class QPs are served one packet each, so beside eight bulk QPs
// the 96-unit QP could never reach its 24 bytes a cycle. The limited QPs
// are therefore in class 1, weighted four times class 0, so their class can
// take up to 80% of the link while they need 28.25 bytes a cycle, and the
// bulk QPs of class 0 take what the limiters leave.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     LIMITED         = 3;
  localparam int unsigned     BULK            = 8;
  localparam int unsigned     LIMITED_A       = 170;
  localparam int unsigned     LIMITED_B       = 770;
  localparam int unsigned     BULK_A          = 180;
  localparam int unsigned     BULK_B          = 780;
  localparam int unsigned     TICK_CYCLES     = 256;
  localparam int unsigned     HOST_LATENCY    = 400;
  localparam int unsigned     LINE_MILLIBYTES = 78125;
  localparam int unsigned     BURST_CYCLES    = 20_000;
  localparam int unsigned     WINDOW_CYCLES   = 100_000;
  localparam real             TOLERANCE       = 0.02;
  localparam real             FILL            = 0.95;
  localparam longint unsigned BULK_BYTES      = 1 << 20;
  localparam int unsigned     BULK_WQES       = 2;
  localparam bit [2:0]        LIMITED_CLASS   = 3'd1;
  localparam bit [19:0]       REG_CLASS_W0    = 20'h00060;
  localparam int unsigned     BULK_WEIGHT     = 4096;
  localparam int unsigned     LIMITED_WEIGHT  = 16384;

  localparam bit [15:0]       RATE[LIMITED]   = '{16'd1, 16'd16, 16'd96};
  localparam bit [2:0]        PMTU[LIMITED]   = '{PMTU_1024, PMTU_4096, PMTU_4096};
  localparam longint unsigned BYTES[LIMITED]  = '{1024, 16384, 65536};
  localparam int unsigned     WQES[LIMITED]   = '{48, 48, 64};

  dn_harness h ();

  // ==========================================================================
  // Frame starts and sizes at A's transmit port
  // ==========================================================================
  typedef struct {
    longint unsigned cycle;
    longint unsigned bytes;
  } frame_mark_t;

  frame_mark_t     marks[int unsigned][$];
  bit              recording   = 1'b0;
  bit              in_frame    = 1'b0;
  int unsigned     frame_dqpn  = 0;
  longint unsigned frame_start = 0;
  longint unsigned frame_bytes = 0;

  always @(posedge h.clk) begin
    int unsigned bth;
    if (h.rst) begin
      in_frame = 1'b0;
    end else if (h.a_tx_tvalid === 1'b1 && h.a_tx_tready === 1'b1) begin
      if (!in_frame) begin
        bth         = 14 + IPV4_BYTES + UDP_BYTES;
        frame_dqpn  = int'({h.a_tx_tdata[8*(bth+5)+:8], h.a_tx_tdata[8*(bth+6)+:8],
                            h.a_tx_tdata[8*(bth+7)+:8]});
        frame_start = h.cycle;
        frame_bytes = 0;
      end
      frame_bytes += longint'($countones(h.a_tx_tkeep));
      in_frame     = !(h.a_tx_tlast === 1'b1);
      if (!in_frame && recording) begin
        marks[frame_dqpn].push_back('{frame_start, frame_bytes});
      end
    end
  end

  // Bytes a cycle of one QP over the frames that start inside the window.
  function automatic real rate_of(int unsigned dqpn, longint unsigned first,
                                  longint unsigned last, output int unsigned frames);
    longint unsigned bytes;
    longint unsigned begin_cycle;
    longint unsigned end_cycle;
    bit              started;
    frames  = 0;
    bytes   = 0;
    started = 1'b0;
    if (!marks.exists(dqpn)) begin
      return 0.0;
    end
    foreach (marks[dqpn][i]) begin
      if (marks[dqpn][i].cycle < first || marks[dqpn][i].cycle > last) begin
        continue;
      end
      if (!started) begin
        begin_cycle = marks[dqpn][i].cycle;
        started     = 1'b1;
      end else begin
        bytes += marks[dqpn][i - 1].bytes;
        frames++;
      end
      end_cycle = marks[dqpn][i].cycle;
    end
    if (frames == 0) begin
      return 0.0;
    end
    return real'(bytes) / real'(end_cycle - begin_cycle);
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  source;
    dn_model_region  target;
    dn_send_wqe_t    wqe;
    longint unsigned window_start;
    longint unsigned window_end;
    int unsigned     frames;
    real             wanted;
    real             seen;
    real             total;
    bit              failed;

    h.test_name      = "top_rate_limit";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;
    h.a.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.b.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.link.a_to_b.sink.set_backpressure_rate(LINE_MILLIBYTES);

    h.reset_for(8);
    h.bring_up();
    h.a.reg_write(REG_CLASS_W0, BULK_WEIGHT);
    h.a.reg_write(REG_CLASS_W0 + 20'(4 * LIMITED_CLASS), LIMITED_WEIGHT);
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // limited QPs, each rewriting one target
    for (int unsigned l = 0; l < LIMITED; l++) begin
      cfg_a = h.pair_config(PMTU[l], 1'b0, 24'(l * 9000 + 1), 24'(l * 40), 1);
      cfg_b = h.pair_config(PMTU[l], 1'b0, 24'(l * 40), 24'(l * 9000 + 1), 1);
      cfg_a.flags[QPF_RATE_LIMIT] = 1'b1;
      cfg_a.rate                  = RATE[l];
      cfg_a.class_id              = LIMITED_CLASS;
      h.connect(LIMITED_A + l, LIMITED_B + l, cfg_a, cfg_b);
      source = h.a.create_region(BYTES[l]);
      target = h.b.create_region(BYTES[l]);
      h.fill_region(0, source);
      for (int unsigned w = 0; w < WQES[l]; w++) begin
        wqe         = '{default: 0};
        wqe.op      = WOP_WRITE;
        wqe.flags   = (w % 8 == 7) ? 8'h01 : 8'h00;
        wqe.num_sge = 1;
        wqe.sge0    = h.sge_of(source, 0, BYTES[l]);
        wqe.raddr   = target.base_va;
        wqe.rkey    = target.key();
        h.a.post_send(LIMITED_A + l, wqe);
      end
    end

    // unlimited bulk QPs
    source = h.a.create_region(BULK_BYTES);
    h.fill_region(0, source);
    for (int unsigned q = 0; q < BULK; q++) begin
      cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'(q * 5000 + 77), 24'(q * 3), 1);
      cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'(q * 3), 24'(q * 5000 + 77), 1);
      h.connect(BULK_A + q, BULK_B + q, cfg_a, cfg_b);
      target = h.b.create_region(BULK_BYTES);
      for (int unsigned w = 0; w < BULK_WQES; w++) begin
        wqe         = '{default: 0};
        wqe.op      = WOP_WRITE;
        wqe.flags   = 8'h01;
        wqe.num_sge = 1;
        wqe.sge0    = h.sge_of(source, 0, BULK_BYTES);
        wqe.raddr   = target.base_va;
        wqe.rkey    = target.key();
        h.a.post_send(BULK_A + q, wqe);
      end
    end

    recording = 1'b1;
    for (int unsigned q = 0; q < BULK; q++) begin
      h.a.ring_sq(BULK_A + q);
    end
    for (int unsigned l = 0; l < LIMITED; l++) begin
      h.a.ring_sq(LIMITED_A + l);
    end

    // past the burst, one long window
    repeat (BURST_CYCLES) @(posedge h.clk);
    h.meter_begin();
    window_start = h.cycle;
    repeat (WINDOW_CYCLES) @(posedge h.clk);
    window_end = h.cycle;
    total      = real'(h.a_tx_bytes) / real'(h.meter_cycles());

    failed = 1'b0;
    for (int unsigned l = 0; l < LIMITED; l++) begin
      wanted = real'(RATE[l]) * 64.0 / real'(TICK_CYCLES);
      seen   = rate_of(LIMITED_B + l, window_start, window_end, frames);
      $display("top_rate_limit: QP %0d at %0d units, %0.4f bytes a cycle over %0d frames, programmed %0.4f (%0.2f Gb/s)",
               LIMITED_A + l, RATE[l], seen, frames, wanted, wanted * 8.0 * 0.32);
      $display("rate_limit_%0d_ratio = %0.4f", RATE[l], seen / wanted);
      if (seen < wanted * (1.0 - TOLERANCE) || seen > wanted * (1.0 + TOLERANCE)) begin
        $error("top_rate_limit: QP %0d sent %0.4f bytes a cycle, programmed %0.4f within %0.0f%%",
               LIMITED_A + l, seen, wanted, 100.0 * TOLERANCE);
        failed = 1'b1;
      end
      if (h.a.model.qps[LIMITED_A + l].sq_built == h.a.model.qps[LIMITED_A + l].sq_doorbell) begin
        $error("top_rate_limit: QP %0d ran out of WQEs inside the window", LIMITED_A + l);
        failed = 1'b1;
      end
    end
    for (int unsigned q = 0; q < BULK; q++) begin
      if (h.a.model.qps[BULK_A + q].sq_built == h.a.model.qps[BULK_A + q].sq_doorbell) begin
        $error("top_rate_limit: bulk QP %0d ran out of WQEs inside the window", BULK_A + q);
        failed = 1'b1;
      end
    end
    $display("top_rate_limit: %0.2f frame bytes a cycle on the link in the window, at least %0.2f required",
             total, FILL * real'(LINE_MILLIBYTES) / 1000.0);
    if (total < FILL * real'(LINE_MILLIBYTES) / 1000.0) begin
      $error("top_rate_limit: the unlimited QPs left the link at %0.2f frame bytes a cycle", total);
      failed = 1'b1;
    end

    // The bulk WRITEs are left running, and what was sent is checked.
    h.drain_cqs();
    h.check_refusals(1'b0);
    h.board.report();
    if (failed || h.board.mismatches != 0 || h.a.model.errors != 0 || h.b.model.errors != 0 ||
        h.failures != 0) begin
      $error("top_rate_limit: %0d mismatches", h.board.mismatches);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
