// ----------------------------------------------------------------------------
// tb.sv
// Line rate with one key check in ten cold
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     QPS             = 64;
  localparam int unsigned     WQES_PER_QP     = 6;
  localparam longint unsigned MESSAGE_BYTES   = 32768;
  localparam int unsigned     COLD_EVERY      = 10;
  localparam int unsigned     HOST_LATENCY    = 400;
  localparam int unsigned     WARM_CYCLES     = 4000;
  localparam int unsigned     WINDOW_CYCLES   = 100000;
  localparam real             TARGET          = 78.0;
  localparam int unsigned     LINE_MILLIBYTES = 78125;
  localparam int unsigned     MPT_PER_LINE    = 4;
  localparam int unsigned     MTT_PER_LINE    = 16;

  dn_harness h ();

  // A region whose MPT entry and translations share no 128-byte line with
  // any other region, so its first check misses in the key cache and in the
  // translation cache whatever the fill size.
  function automatic dn_model_region cold_region(int side);
    if (side) begin
      h.b.mpt_next = (h.b.mpt_next + MPT_PER_LINE - 1) / MPT_PER_LINE * MPT_PER_LINE;
      h.b.mtt_next = (h.b.mtt_next + MTT_PER_LINE - 1) / MTT_PER_LINE * MTT_PER_LINE;
      cold_region  = h.b.create_region(MESSAGE_BYTES);
      h.b.mpt_next += MPT_PER_LINE;
      h.b.mtt_next += MTT_PER_LINE;
    end else begin
      h.a.mpt_next = (h.a.mpt_next + MPT_PER_LINE - 1) / MPT_PER_LINE * MPT_PER_LINE;
      h.a.mtt_next = (h.a.mtt_next + MTT_PER_LINE - 1) / MTT_PER_LINE * MTT_PER_LINE;
      cold_region  = h.a.create_region(MESSAGE_BYTES);
      h.a.mpt_next += MPT_PER_LINE;
      h.a.mtt_next += MTT_PER_LINE;
    end
  endfunction

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region source[QPS];
    dn_model_region target[QPS];
    dn_model_region local_region;
    dn_model_region remote_region;
    dn_send_wqe_t   wqe;
    int unsigned    message;
    int unsigned    cold;
    real            rate;

    h.test_name      = "top_line_rate_key_miss";
    h.watchdog_limit = 1_500_000;
    h.seed_from_simulator();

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

    // Every tenth message in post order reads and writes through keys that
    // have never been used, on both engines.
    message = 0;
    cold    = 0;
    for (int unsigned w = 0; w < WQES_PER_QP; w++) begin
      for (int unsigned q = 0; q < QPS; q++) begin
        local_region  = source[q];
        remote_region = target[q];
        if (message % COLD_EVERY == COLD_EVERY - 1) begin
          local_region  = cold_region(0);
          remote_region = cold_region(1);
          h.fill_region(0, local_region);
          cold++;
        end
        wqe         = '{default: 0};
        wqe.op      = WOP_WRITE;
        wqe.flags   = (w == WQES_PER_QP - 1) ? 8'h01 : 8'h00;
        wqe.num_sge = 1;
        wqe.sge0    = h.sge_of(local_region, 0, MESSAGE_BYTES);
        wqe.raddr   = remote_region.base_va;
        wqe.rkey    = remote_region.key();
        h.a.post_send(100 + q, wqe);
        message++;
      end
    end
    $display("top_line_rate_key_miss: %0d of %0d messages use cold keys", cold, message);
    for (int unsigned q = 0; q < QPS; q++) begin
      h.a.ring_sq(100 + q);
    end

    // measure at A's transmit port
    h.link.a_to_b.sink.wait_frames(1);
    repeat (WARM_CYCLES) @(posedge h.clk);
    h.link.a_to_b.sink.window_begin();
    repeat (WINDOW_CYCLES) @(posedge h.clk);
    rate = h.link.a_to_b.sink.window_rate();
    $display("line_rate_key_miss_bytes_per_cycle = %0.2f", rate);
    $display("top_line_rate_key_miss: %0d frames in %0d cycles",
             h.link.a_to_b.sink.window_frames, h.link.a_to_b.sink.window_cycles());
    if (rate < TARGET) begin
      $error("top_line_rate_key_miss: %0.2f frame bytes per cycle is below the target of %0.1f",
             rate, TARGET);
    end

    h.wait_quiet(600_000);
    h.check_counters();
    h.finish();
  end

endmodule
