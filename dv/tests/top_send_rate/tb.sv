// ----------------------------------------------------------------------------
// tb.sv
// Packet rate of 64-byte SENDs across 64 QPs
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     QPS           = 64;
  localparam longint unsigned SEND_BYTES    = 64;
  localparam int unsigned     HOST_LATENCY  = 400;
  localparam int unsigned     PEER_LATENCY  = 40;
  localparam int unsigned     WARM_CYCLES   = 4000;
  localparam int unsigned     WINDOW_CYCLES = 20000;
  localparam int unsigned     STEP_CYCLES   = 256;
  localparam int unsigned     LOW_WATER     = 16;
  localparam int unsigned     REFILL        = 32;
  localparam int unsigned     QPN_A         = 100;
  localparam int unsigned     QPN_B         = 700;

  dn_harness h ();

  dn_model_region source[QPS];
  dn_model_region target[QPS];

  // Host reads of A in flight at its port, summed over the window
  bit              in_window        = 1'b0;
  longint signed   reads_open       = 0;
  longint unsigned reads_sum        = 0;
  longint unsigned reads_taken      = 0;
  longint signed   reads_peak       = 0;
  longint unsigned reads_by_kind[3] = '{0, 0, 0};
  int unsigned     kind_of_id[256];
  longint signed   open_by_kind[3]  = '{0, 0, 0};
  longint unsigned open_sum[3]      = '{0, 0, 0};

  // Staging contexts of A in use, those waiting for a WQE body, and the
  // prefetcher's WQE fetches in flight. The two state codes are C_FREE and
  // C_BODY_WAIT of the staging context table.
  localparam int unsigned     CONTEXTS      = 16;
  localparam int unsigned     FETCHES       = 16;
  localparam bit [3:0]        CONTEXT_FREE  = 4'd0;
  localparam bit [3:0]        CONTEXT_BODY  = 4'd6;
  longint unsigned contexts_sum     = 0;
  longint unsigned body_sum         = 0;
  longint unsigned fetches_sum      = 0;

  // Payload, send WQE or other (contexts, keys, translations)
  function automatic int unsigned read_kind(bit [63:0] address);
    for (int unsigned q = 0; q < QPS; q++) begin
      if (source[q] != null) begin
        foreach (source[q].pages[p]) begin
          if (address[63:12] == source[q].pages[p][63:12]) begin
            return 0;
          end
        end
      end
      if (h.a.rings.exists(QPN_A + q) && address >= h.a.rings[QPN_A + q].sq_base &&
          address < h.a.rings[QPN_A + q].sq_base + (SEND_WQE_BYTES << h.a.rings[QPN_A + q].sq_log)) begin
        return 1;
      end
    end
    return 2;
  endfunction

  always @(posedge h.clk) begin
    if (h.a.axi_rvalid && h.a.axi_rready && h.a.axi_rlast) begin
      open_by_kind[kind_of_id[h.a.axi_rid]]--;
    end
    if (h.a.axi_arvalid && h.a.axi_arready) begin
      kind_of_id[h.a.axi_arid] = read_kind(h.a.axi_araddr);
      open_by_kind[kind_of_id[h.a.axi_arid]]++;
    end
    reads_open <= reads_open + longint'(h.a.axi_arvalid && h.a.axi_arready) -
                  longint'(h.a.axi_rvalid && h.a.axi_rready && h.a.axi_rlast);
    if (in_window) begin
      reads_sum   <= reads_sum + longint'(reads_open);
      reads_taken <= reads_taken + longint'(h.a.axi_arvalid && h.a.axi_arready);
      if (h.a.axi_arvalid && h.a.axi_arready) begin
        reads_by_kind[kind_of_id[h.a.axi_arid]]++;
      end
      for (int unsigned k = 0; k < 3; k++) begin
        open_sum[k] += longint'(open_by_kind[k]);
      end
      if (reads_open > reads_peak) begin
        reads_peak <= reads_open;
      end
      fetches_sum += longint'($countones(h.a.rnic.u_wqe.u_fetch.fe_valid_reg));
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        contexts_sum += longint'(h.a.rnic.u_sched.u_stage.u_ctx.state_reg[c] != CONTEXT_FREE);
        body_sum     += longint'(h.a.rnic.u_sched.u_stage.u_ctx.state_reg[c] == CONTEXT_BODY);
      end
    end
  end

  function automatic int unsigned unsent(int unsigned q);
    dn_model_qp qp;
    qp = h.a.model.qps[QPN_A + q];
    return (h.a.rings[QPN_A + q].sq_producer - qp.sq_built) % 65536;
  endfunction

  // Tops up every QP whose unsent WQEs fell below the low water mark.
  task automatic refill();
    dn_send_wqe_t wqe;
    dn_recv_wqe_t rwqe;
    for (int unsigned q = 0; q < QPS; q++) begin
      if (unsent(q) >= LOW_WATER) begin
        continue;
      end
      for (int unsigned w = 0; w < REFILL; w++) begin
        rwqe      = '{default: 0};
        rwqe.sge0 = h.sge_of(target[q], 0, SEND_BYTES);
        h.b.post_recv(QPN_B + q, rwqe);

        wqe         = '{default: 0};
        wqe.op      = WOP_SEND;
        wqe.flags   = 8'h01;
        wqe.num_sge = 1;
        wqe.sge0    = h.sge_of(source[q], 0, SEND_BYTES);
        h.a.post_send(QPN_A + q, wqe);
      end
      h.b.ring_rq(QPN_B + q);
      h.a.ring_sq(QPN_A + q);
    end
  endtask

  task automatic run_for(longint unsigned cycles);
    longint unsigned stop_cycle;
    stop_cycle = h.cycle + cycles;
    while (h.cycle < stop_cycle) begin
      h.drain_cqs();
      refill();
      repeat (STEP_CYCLES) @(posedge h.clk);
    end
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    longint unsigned frames;
    longint unsigned cycles;
    real             packet_rate;
    real             reads_mean;
    real             read_rate;
    longint unsigned dropped[2];

    h.test_name      = "top_send_rate";
    h.watchdog_limit = 400_000;
    h.seed_from_simulator();
    h.open_captures("top_send_rate");

    // B's host answers quickly to keep the receiver from refusing SENDs
    // for room while it fetches receive WQEs, so the figure is A's own.
    h.a.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.b.mem.set_latency(PEER_LATENCY, PEER_LATENCY, 0);
    h.link.a_to_b.sink.set_backpressure_rate(78125);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned q = 0; q < QPS; q++) begin
      cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'(q * 5000), 24'(q * 3), 1);
      cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'(q * 3), 24'(q * 5000), 1);
      h.connect(QPN_A + q, QPN_B + q, cfg_a, cfg_b);
      source[q] = h.a.create_region(SEND_BYTES);
      target[q] = h.b.create_region(SEND_BYTES);
      h.fill_region(0, source[q]);
    end

    // warm up, then measure at A's transmit and host read ports
    refill();
    h.link.a_to_b.sink.wait_frames(1);
    run_for(WARM_CYCLES);
    h.link.a_to_b.sink.window_begin();
    in_window = 1'b1;
    run_for(WINDOW_CYCLES);
    in_window   = 1'b0;
    frames      = h.link.a_to_b.sink.window_frames;
    cycles      = h.link.a_to_b.sink.window_cycles();
    if (frames == 0) begin
      h.fail("no frame left A in the window");
      frames = 1;
    end
    packet_rate = real'(frames) / real'(cycles);
    reads_mean  = real'(reads_sum) / real'(cycles);
    read_rate   = real'(reads_taken) / real'(cycles);
    $display("send_rate_packets_per_cycle = %0.3f", packet_rate);
    $display("send_rate_reads_outstanding = %0.1f", reads_mean);
    $display("top_send_rate: %0d frames in %0d cycles, %0d host reads (%0.3f a cycle, %0.2f a frame), at most %0d in flight, %0.0f cycles each by Little's law",
             frames, cycles, reads_taken, read_rate, real'(reads_taken) / real'(frames),
             reads_peak, reads_mean / read_rate);
    $display("top_send_rate: %0.1f of %0d staging contexts in use, %0.1f waiting for a WQE body, %0.0f cycles a packet in a context",
             real'(contexts_sum) / real'(cycles), CONTEXTS, real'(body_sum) / real'(cycles),
             real'(contexts_sum) / real'(frames));
    $display("top_send_rate: host reads a frame %0.2f payload, %0.2f send WQE, %0.2f other",
             real'(reads_by_kind[0]) / real'(frames), real'(reads_by_kind[1]) / real'(frames),
             real'(reads_by_kind[2]) / real'(frames));
    $display("top_send_rate: host reads in flight %0.1f payload, %0.1f send WQE, %0.1f other",
             real'(open_sum[0]) / real'(cycles), real'(open_sum[1]) / real'(cycles),
             real'(open_sum[2]) / real'(cycles));
    $display("top_send_rate: %0.1f of %0d WQE fetches in flight", real'(fetches_sum) / real'(cycles),
             FETCHES);

    h.wait_quiet(200_000);
    h.report_drops(dropped);
    h.check_counters();
    h.finish();
  end

endmodule
