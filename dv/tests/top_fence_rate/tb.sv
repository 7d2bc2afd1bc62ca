// ----------------------------------------------------------------------------
// tb.sv
// Fenced WQE behind outstanding READs beside busy QPs
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     FENCED_QP_A     = 150;
  localparam int unsigned     FENCED_QP_B     = 750;
  localparam int unsigned     NEIGHBOURS      = 3;
  localparam int unsigned     NEIGHBOUR_WQES  = 40;
  localparam longint unsigned NEIGHBOUR_BYTES = 16384;
  localparam int unsigned     READS           = 3;
  localparam longint unsigned READ_BYTES      = 3000;
  localparam int unsigned     HOLD_CYCLES     = 16000;
  localparam int unsigned     WARM_CYCLES     = 3000;
  localparam int unsigned     WINDOW_CYCLES   = 12000;
  localparam real             KEPT_FRACTION   = 0.95;

  dn_harness h ();

  function automatic real neighbour_rate();
    longint unsigned bytes;
    bytes = 0;
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      if (h.a_bytes_by_dqpn.exists(FENCED_QP_B + 1 + q)) begin
        bytes += h.a_bytes_by_dqpn[FENCED_QP_B + 1 + q];
      end
    end
    return real'(bytes) / real'(h.meter_cycles());
  endfunction

  function automatic dn_send_wqe_t work(bit [7:0] op, bit fence, dn_model_region local_region,
                                       longint unsigned offset, longint unsigned length,
                                       dn_model_region remote_region);
    dn_send_wqe_t wqe;
    wqe         = '{default: 0};
    wqe.op      = op;
    wqe.flags   = {6'h0, fence, 1'b1};
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(local_region, offset, length);
    wqe.raddr   = remote_region.base_va;
    wqe.rkey    = remote_region.key();
    return wqe;
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  landing;
    dn_model_region  remote_data[READS];
    dn_model_region  remote_copy;
    dn_model_region  stream_sources[NEIGHBOURS];
    dn_model_region  stream_targets[NEIGHBOURS];
    real             before_rate;
    real             during_rate;
    longint unsigned last_read_sent;
    longint unsigned fenced_sent;
    int unsigned     waited;
    int unsigned     neighbour_qpns[$];
    dn_send_wqe_t    neighbour_wqes[$];

    h.test_name      = "top_fence_rate";
    h.watchdog_limit = 1_500_000;
    h.seed_from_simulator();
    h.open_captures("top_fence_rate");
    h.a.mem.set_latency(100, 100, 20);
    h.b.mem.set_latency(100, 100, 20);
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'hff_fffa, 24'd70, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd70, 24'hff_fffa, 1);
    h.connect(FENCED_QP_A, FENCED_QP_B, cfg_a, cfg_b);
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      cfg_a = h.pair_config(PMTU_4096, q % 2, 24'(q * 6000), 24'(q * 23), 1);
      cfg_b = h.pair_config(PMTU_4096, q % 2, 24'(q * 23), 24'(q * 6000), 1);
      cfg_a.class_id = 3'(q);
      h.connect(FENCED_QP_A + 1 + q, FENCED_QP_B + 1 + q, cfg_a, cfg_b);
    end

    h.commit_on_answers();

    // READs into one buffer, then a fenced WRITE of the whole buffer
    landing     = h.a.create_region(READS * READ_BYTES);
    remote_copy = h.b.create_region(READS * READ_BYTES);
    h.fill_region(0, landing);
    h.fill_region(1, remote_copy);
    for (int unsigned r = 0; r < READS; r++) begin
      remote_data[r] = h.b.create_region(READ_BYTES);
      h.fill_region(1, remote_data[r]);
      h.a.post_send(FENCED_QP_A, work(WOP_READ, 1'b0, landing, r * READ_BYTES, READ_BYTES,
                                      remote_data[r]));
    end
    h.a.post_send(FENCED_QP_A, work(WOP_WRITE, 1'b1, landing, 0, READS * READ_BYTES,
                                    remote_copy));
    h.post_transfer(0, FENCED_QP_A, FENCED_QP_B, WOP_SEND, 500, 1);

    // every READ response of the fenced QP is held on the link
    h.link.b_to_a.delay_match(OP_READ_RESPONSE_FIRST, FENCED_QP_A, -1, HOLD_CYCLES, 0, 0);
    h.link.b_to_a.delay_match(OP_READ_RESPONSE_MIDDLE, FENCED_QP_A, -1, HOLD_CYCLES, 0, 0);
    h.link.b_to_a.delay_match(OP_READ_RESPONSE_LAST, FENCED_QP_A, -1, HOLD_CYCLES, 0, 0);

    // The neighbours' queues are topped up until the second window closes.
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      stream_sources[q] = h.a.create_region(NEIGHBOUR_BYTES);
      stream_targets[q] = h.b.create_region(NEIGHBOUR_BYTES);
      h.fill_region(0, stream_sources[q]);
      neighbour_qpns.push_back(FENCED_QP_A + 1 + q);
      neighbour_wqes.push_back(work(WOP_WRITE, 1'b0, stream_sources[q], 0, NEIGHBOUR_BYTES,
                                    stream_targets[q]));
    end
    h.backlog_run = 1'b1;
    fork
      h.keep_backlog(neighbour_qpns, neighbour_wqes, NEIGHBOUR_WQES / 2, NEIGHBOUR_WQES);
      begin
        // neighbours' rate before the READs
        repeat (WARM_CYCLES) @(posedge h.clk);
        h.backlog_watch = 1'b1;
        h.meter_begin();
        repeat (WINDOW_CYCLES) @(posedge h.clk);
        before_rate = neighbour_rate();
        h.drain_cqs();

        // READs out, then the rate while the fence waits on their responses
        h.meter_log      = 1'b1;
        h.a_frame_starts = {};
        h.a.ring_sq(FENCED_QP_A);
        waited = 0;
        while (h.link.b_to_a.rule_hits(2) < READS) begin
          @(posedge h.clk);
          waited++;
          if (waited > 100_000) begin
            $fatal(1, "top_fence_rate: %0d READ responses held after %0d cycles",
                   h.link.b_to_a.rule_hits(2), waited);
          end
        end
        h.meter_begin();
        repeat (WINDOW_CYCLES) @(posedge h.clk);
        during_rate = neighbour_rate();
        for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
          if (h.ran_dry(FENCED_QP_A + 1 + q)) begin
            h.fail($sformatf("neighbour %0d ran out of work inside the window", q));
          end
        end
        h.backlog_watch = 1'b0;
        h.backlog_run   = 1'b0;
      end
    join
    $display("top_fence_rate: neighbours %.2f bytes a cycle before the READs, %.2f while the fence waits",
             before_rate, during_rate);
    if (before_rate == 0.0 || during_rate < KEPT_FRACTION * before_rate) begin
      h.fail($sformatf("the neighbours fell from %.2f to %.2f bytes a cycle", before_rate,
                       during_rate));
    end
    h.wait_quiet(600_000);

    // the fenced WRITE left after the last READ response was delivered
    last_read_sent = 0;
    fenced_sent    = 0;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn != FENCED_QP_B) begin
        continue;
      end
      if (h.a_frame_starts[i].opcode == OP_READ_REQUEST) begin
        last_read_sent = h.a_frame_starts[i].cycle;
      end else if (fenced_sent == 0) begin
        fenced_sent = h.a_frame_starts[i].cycle;
      end
    end
    $display("top_fence_rate: last READ request at cycle %0d, responses released at %0d, fenced WRITE at %0d",
             last_read_sent, h.link.b_to_a.last_late_cycle, fenced_sent);
    if (fenced_sent <= h.link.b_to_a.last_late_cycle) begin
      h.fail($sformatf("the fenced WRITE left at cycle %0d, before the READ responses arrived at %0d",
                       fenced_sent, h.link.b_to_a.last_late_cycle));
    end

    h.finish();
  end

endmodule
