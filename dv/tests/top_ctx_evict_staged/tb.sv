// ----------------------------------------------------------------------------
// tb.sv
// Context eviction with the QP's packets still staged
// ----------------------------------------------------------------------------
// A long WRITE and a long SEND are being cut into packets on one QP of A,
// whose payload reads are slow, while 24 QPs of the same context cache set
// ring doorbells for small messages, so the long QP's line is evicted and
// refilled while its packets sit in the builder. On B the same is done to the
// responder. Every packet must still carry the right PSN, address and data.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     LONG_A     = 77;
  localparam int unsigned     LONG_B     = 333;
  localparam int unsigned     SETS       = 256;
  localparam int unsigned     NEIGHBOURS = 24;
  localparam int unsigned     ROUNDS     = 6;
  localparam longint unsigned LONG_BYTES = 262144;

  dn_harness h ();

  // Write-backs of the long QPs' context lines, seen on each host port
  longint unsigned a_write_backs[$];
  longint unsigned b_write_backs[$];

  always @(posedge h.clk) begin
    if (h.a.axi_awvalid === 1'b1 && h.a.axi_awready === 1'b1 &&
        h.a.axi_awaddr == h.a.QPC_BASE + QPC_BYTES * LONG_A) begin
      a_write_backs.push_back(h.cycle);
    end
    if (h.b.axi_awvalid === 1'b1 && h.b.axi_awready === 1'b1 &&
        h.b.axi_awaddr == h.b.QPC_BASE + QPC_BYTES * LONG_B) begin
      b_write_backs.push_back(h.cycle);
    end
  end

  // Whether a write-back fell between the long QP's first and last frame,
  // so its line was evicted with packets still to build
  function automatic bit evicted_midway(longint unsigned write_backs[$], longint unsigned first,
                                        longint unsigned last);
    foreach (write_backs[i]) begin
      if (write_backs[i] > first && write_backs[i] < last) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned neighbour_a(int unsigned n);
    return LONG_A + SETS * (n + 1);
  endfunction

  function automatic int unsigned neighbour_b(int unsigned n);
    return LONG_B + SETS * (n + 1);
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    longint unsigned first_frame;
    longint unsigned last_frame;

    h.test_name      = "top_ctx_evict_staged";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_ctx_evict_staged");

    // slow payload reads keep packets staged; slow writes delay write-backs
    h.a.mem.set_latency(700, 500, 200);
    h.b.mem.set_latency(300, 700, 200);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'hff_ff00, 24'd5, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd5, 24'hff_ff00, 1);
    h.connect(LONG_A, LONG_B, cfg_a, cfg_b);
    for (int unsigned n = 0; n < NEIGHBOURS; n++) begin
      cfg_a = h.pair_config(3'(PMTU_1024 + n % 3), n % 2, 24'(n * 333), 24'(n * 17), 1);
      cfg_b = h.pair_config(3'(PMTU_1024 + n % 3), n % 2, 24'(n * 17), cfg_a.sq_psn, 1);
      cfg_a.class_id = 3'(1 + n % 3);
      h.connect(neighbour_a(n), neighbour_b(n), cfg_a, cfg_b);
    end

    h.meter_log = 1'b1;
    h.post_transfer(0, LONG_A, LONG_B, WOP_WRITE, LONG_BYTES, 3);
    h.post_transfer(0, LONG_A, LONG_B, WOP_SEND, LONG_BYTES, 2);
    h.a.ring_sq(LONG_A);

    // doorbells on every neighbour while the long QP is building
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      for (int unsigned n = 0; n < NEIGHBOURS; n++) begin
        h.post_random(0, neighbour_a(n), neighbour_b(n), 1'b0, 512);
        h.post_random(1, neighbour_b(n), neighbour_a(n), 1'b0, 512);
        h.a.ring_sq(neighbour_a(n));
        h.b.ring_sq(neighbour_b(n));
      end
      repeat (h.random.range(300, 1500)) @(posedge h.clk);
    end

    h.wait_quiet(2_500_000);

    // both long QPs' lines were written back while the long QP was sending
    first_frame = 0;
    last_frame  = 0;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn == LONG_B) begin
        if (first_frame == 0) begin
          first_frame = h.a_frame_starts[i].cycle;
        end
        last_frame = h.a_frame_starts[i].cycle;
      end
    end
    $display("top_ctx_evict_staged: long QP sent from cycle %0d to %0d, write-backs A %0d, B %0d",
             first_frame, last_frame, a_write_backs.size(), b_write_backs.size());
    if (!evicted_midway(a_write_backs, first_frame, last_frame)) begin
      $error("top_ctx_evict_staged: QP %0d was never evicted on A while it was sending", LONG_A);
    end
    if (!evicted_midway(b_write_backs, first_frame, last_frame)) begin
      $error("top_ctx_evict_staged: QP %0d was never evicted on B while it was receiving",
             LONG_B);
    end
    h.check_counters();
    h.finish();
  end

endmodule
