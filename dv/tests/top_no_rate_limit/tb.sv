// ----------------------------------------------------------------------------
// tb.sv
// Rate-limit flag in the build without rate limiters
// ----------------------------------------------------------------------------
// Two QPs of one class post the same WRITEs. One has FLAGS bit 5 set with a
// rate of one 64-byte unit a tick, which would hold it to 0.0625 bytes a
// cycle. This build ignores the flag, so the two share the link like any
// two QPs. When either has sent its payload's worth of frame bytes, the
// other must have sent at least 90% as many.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     FLAGGED_A      = 126;
  localparam int unsigned     FLAGGED_B      = 726;
  localparam int unsigned     TWIN_A         = 127;
  localparam int unsigned     TWIN_B         = 727;
  localparam int unsigned     WRITES         = 16;
  localparam longint unsigned WRITE_BYTES    = 16384;
  localparam real             SHARE_FLOOR    = 0.90;
  localparam int unsigned     SEND_CYCLES    = 400_000;

  dn_harness h ();

  function automatic longint unsigned sent_to(int unsigned dqpn);
    return h.a_bytes_by_dqpn.exists(dqpn) ? h.a_bytes_by_dqpn[dqpn] : 0;
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    longint unsigned flagged_bytes;
    longint unsigned twin_bytes;
    longint unsigned fewer;
    longint unsigned more;
    longint unsigned start;
    real             ratio;

    h.test_name      = "top_no_rate_limit";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.open_captures("top_no_rate_limit");
    // B places quickly, so 1 KB packets never meet its per-QP receive cap
    h.a.mem.set_latency(100, 100, 20);
    h.b.mem.set_latency(100, 20, 0);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd3000, 24'd10, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd10, 24'd3000, 1);
    cfg_a.flags[QPF_RATE_LIMIT] = 1'b1;
    cfg_a.rate                  = 16'd1;
    h.connect(FLAGGED_A, FLAGGED_B, cfg_a, cfg_b);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'd7000, 24'd20, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd20, 24'd7000, 1);
    h.connect(TWIN_A, TWIN_B, cfg_a, cfg_b);

    for (int unsigned w = 0; w < WRITES; w++) begin
      h.post_transfer(0, FLAGGED_A, FLAGGED_B, WOP_WRITE, WRITE_BYTES, 1);
      h.post_transfer(0, TWIN_A, TWIN_B, WOP_WRITE, WRITE_BYTES, 1);
    end
    h.meter_begin();
    fork
      h.a.ring_sq(FLAGGED_A);
      h.a.ring_sq(TWIN_A);
    join

    // run until either has sent as many frame bytes as it has payload
    start = h.cycle;
    while (sent_to(FLAGGED_B) < WRITES * WRITE_BYTES && sent_to(TWIN_B) < WRITES * WRITE_BYTES)
    begin
      @(posedge h.clk);
      if (h.cycle - start > SEND_CYCLES) begin
        h.board.mismatch($sformatf("neither QP finished its WRITEs within %0d cycles",
                                   SEND_CYCLES));
        break;
      end
    end
    flagged_bytes = sent_to(FLAGGED_B);
    twin_bytes    = sent_to(TWIN_B);
    fewer         = (flagged_bytes < twin_bytes) ? flagged_bytes : twin_bytes;
    more          = (flagged_bytes < twin_bytes) ? twin_bytes : flagged_bytes;
    ratio         = (more == 0) ? 0.0 : real'(fewer) / real'(more);
    $display("top_no_rate_limit: after %0d cycles the flagged QP sent %0d frame bytes, the other %0d (%0.3f)",
             h.meter_cycles(), flagged_bytes, twin_bytes, ratio);
    if (ratio < SHARE_FLOOR) begin
      h.board.mismatch($sformatf("the QPs sent %0d and %0d bytes, so the flag was not ignored",
                                 flagged_bytes, twin_bytes));
    end

    h.wait_quiet(400_000);
    h.check_counters();
    h.finish();
  end

endmodule
