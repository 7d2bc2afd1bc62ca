// ----------------------------------------------------------------------------
// tb.sv
// Rate-limited QP with a long retransmit timeout
// ----------------------------------------------------------------------------
// A QP with a rate limit of 64 units of 64 bytes a tick and a retransmit
// timeout of 2^20 ticks sends 1 MiB of WRITEs. Its limiter wakes must not
// wait behind the retransmit deadline, so past the first 16 ticks of burst it
// must send at 4,096 bytes a tick, within 10%. The rate is taken on frame
// bytes; counted on payload bytes it is 1.4% lower at this MTU. A build
// without the rate limiter ignores the limit and fails here for that reason.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     LIMITED_A     = 160;
  localparam int unsigned     LIMITED_B     = 760;
  localparam int unsigned     TICK_CYCLES   = 256;
  localparam bit [15:0]       RATE_UNITS    = 16'd64;
  localparam bit [4:0]        TIMEOUT_CODE  = 5'd20;
  localparam int unsigned     WRITES        = 64;
  localparam longint unsigned WRITE_BYTES   = 16384;
  localparam longint unsigned BURST_BYTES   = 16 * 64 * 64;
  localparam int unsigned     WINDOW_TICKS  = 128;
  localparam real             TOLERANCE     = 0.10;

  dn_harness h ();

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    longint unsigned bytes;
    longint unsigned start;
    real             wanted;
    real             seen;

    h.test_name      = "top_rate_wake";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_rate_wake");
    h.a.mem.set_latency(100, 100, 20);
    h.b.mem.set_latency(100, 100, 20);
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'd4000, 24'd8000, 1);
    cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'd8000, 24'd4000, 1);
    cfg_a.flags   = cfg_a.flags | (8'h1 << QPF_RATE_LIMIT);
    cfg_a.rate    = RATE_UNITS;
    cfg_a.timeout = TIMEOUT_CODE;
    h.connect(LIMITED_A, LIMITED_B, cfg_a, cfg_b);

    for (int unsigned w = 0; w < WRITES; w++) begin
      h.post_transfer(0, LIMITED_A, LIMITED_B, WOP_WRITE, WRITE_BYTES, 1);
    end
    h.meter_begin();
    h.a.ring_sq(LIMITED_A);

    // past the burst, one window of steady sending
    start = h.cycle;
    while (!h.a_bytes_by_dqpn.exists(LIMITED_B) ||
           h.a_bytes_by_dqpn[LIMITED_B] < 2 * BURST_BYTES) begin
      @(posedge h.clk);
      if (h.cycle - start > 1_000_000) begin
        h.board.mismatch("the limited QP sent too little to leave its burst");
        break;
      end
    end
    h.meter_begin();
    repeat (WINDOW_TICKS * TICK_CYCLES) @(posedge h.clk);
    bytes  = h.a_bytes_by_dqpn.exists(LIMITED_B) ? h.a_bytes_by_dqpn[LIMITED_B] : 0;
    wanted = real'(RATE_UNITS) * 64.0 / real'(TICK_CYCLES);
    seen   = real'(bytes) / real'(h.meter_cycles());
    $display("top_rate_wake: %0d bytes in %0d cycles, %0.3f bytes a cycle, programmed %0.3f",
             bytes, h.meter_cycles(), seen, wanted);
    if (seen < wanted * (1.0 - TOLERANCE) || seen > wanted * (1.0 + TOLERANCE)) begin
      h.board.mismatch($sformatf("the limited QP sent %0.3f bytes a cycle, programmed %0.3f within %0.0f%%",
                                 seen, wanted, TOLERANCE * 100.0));
    end

    h.wait_quiet(1_500_000);
    h.check_counters();
    h.finish();
  end

endmodule
