// ----------------------------------------------------------------------------
// tb.sv
// Line rate of 4 KB-MTU WRITEs across 64 QPs
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     QPS            = 64;
  localparam int unsigned     WQES_PER_QP    = 6;
  localparam longint unsigned MESSAGE_BYTES  = 32768;
  localparam int unsigned     HOST_LATENCY   = 400;
  localparam int unsigned     WARM_CYCLES    = 4000;
  localparam int unsigned     WINDOW_CYCLES  = 100000;
  localparam real             TARGET         = 78.0;
  localparam int unsigned     LINE_MILLIBYTES = 78125;

  dn_harness h ();

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  source[QPS];
    dn_model_region  target[QPS];
    dn_send_wqe_t    wqe;
    real             rate;
    longint unsigned dropped[2];

    h.test_name      = "top_line_rate";
    h.watchdog_limit = 1_500_000;
    h.seed_from_simulator();
    h.open_captures("top_line_rate");

    // 400-cycle host on both sides, the MAC at 200 Gb/s
    h.a.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.b.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.link.a_to_b.sink.set_backpressure_rate(LINE_MILLIBYTES);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned q = 0; q < QPS; q++) begin
      cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'(q * 5000), 24'(q * 3), 1);
      cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'(q * 3), 24'(q * 5000), 1);
      h.connect(100 + q, 700 + q, cfg_a, cfg_b);
      source[q] = h.a.create_region(MESSAGE_BYTES);
      target[q] = h.b.create_region(MESSAGE_BYTES);
      h.fill_region(0, source[q]);
    end

    // each QP rewrites its own target, so B's image stays small
    for (int unsigned w = 0; w < WQES_PER_QP; w++) begin
      for (int unsigned q = 0; q < QPS; q++) begin
        wqe         = '{default: 0};
        wqe.op      = WOP_WRITE;
        wqe.flags   = (w == WQES_PER_QP - 1) ? 8'h01 : 8'h00;
        wqe.num_sge = 1;
        wqe.sge0    = h.sge_of(source[q], 0, MESSAGE_BYTES);
        wqe.raddr   = target[q].base_va;
        wqe.rkey    = target[q].key();
        h.a.post_send(100 + q, wqe);
      end
    end
    for (int unsigned q = 0; q < QPS; q++) begin
      h.a.ring_sq(100 + q);
    end

    // measure at A's transmit port
    h.link.a_to_b.sink.wait_frames(1);
    repeat (WARM_CYCLES) @(posedge h.clk);
    h.link.a_to_b.sink.window_begin();
    repeat (WINDOW_CYCLES) @(posedge h.clk);
    rate = h.link.a_to_b.sink.window_rate();
    $display("line_rate_bytes_per_cycle = %0.2f", rate);
    $display("top_line_rate: %0d frames in %0d cycles", h.link.a_to_b.sink.window_frames,
             h.link.a_to_b.sink.window_cycles());
    if (rate < TARGET) begin
      $error("top_line_rate: %0.2f frame bytes per cycle is below the target of %0.1f", rate,
             TARGET);
    end

    h.wait_quiet(600_000);
    h.report_drops(dropped);
    h.check_counters();
    h.finish();
  end

endmodule
