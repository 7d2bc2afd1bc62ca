// ----------------------------------------------------------------------------
// tb.sv
// Fenced WQEs that send what an earlier READ placed
// ----------------------------------------------------------------------------
// A READ fills a local buffer and a fenced WRITE or SEND behind it sends that
// buffer. A's host writes are slow, so the READ's placement writes are still
// queued when its last response arrives. The model builds the fenced WQE's
// frames from the buffer as the READ left it, so stale data is a mismatch.
// A second QP streams WRITEs, which must keep leaving while the fence waits.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     ROUNDS       = 10;
  localparam int unsigned     FENCED_QP_A  = 60;
  localparam int unsigned     FENCED_QP_B  = 660;
  localparam int unsigned     STREAM_QP_A  = 61;
  localparam int unsigned     STREAM_QP_B  = 661;
  localparam longint unsigned STREAM_BYTES = 16384;
  localparam int unsigned     STREAM_WQES  = 120;

  dn_harness h ();

  function automatic dn_send_wqe_t work(bit [7:0] op, bit fence, dn_model_region local_region,
                                       longint unsigned length, dn_model_region remote_region);
    dn_send_wqe_t wqe;
    wqe         = '{default: 0};
    wqe.op      = op;
    wqe.flags   = {6'h0, fence, 1'b1};
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(local_region, 0, length);
    wqe.raddr   = remote_region.base_va;
    wqe.rkey    = remote_region.key();
    return wqe;
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  landing;
    dn_model_region  remote_data;
    dn_model_region  remote_copy;
    dn_model_region  stream_source;
    dn_model_region  stream_target;
    dn_recv_wqe_t    rwqe;
    longint unsigned lengths[ROUNDS];
    longint unsigned read_start;
    longint unsigned fenced_start;
    int unsigned     stream_between;
    int unsigned     fences_seen;
    int unsigned     fences_with_stream;
    bit              in_fence;

    h.test_name      = "top_fence_read";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_fence_read");

    // slow placement writes on A, fast reads everywhere
    h.a.mem.set_latency(20, 1500, 300);
    h.a.mem.set_backpressure(100, 30, 100, 100, 50);
    h.b.mem.set_latency(40, 40, 20);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    cfg_a = h.pair_config(PMTU_2048, 1'b0, 24'hff_fff8, 24'd90, 1);
    cfg_b = h.pair_config(PMTU_2048, 1'b0, 24'd90, 24'hff_fff8, 1);
    h.connect(FENCED_QP_A, FENCED_QP_B, cfg_a, cfg_b);
    cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'd500, 24'd700, 1);
    cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'd700, 24'd500, 1);
    h.connect(STREAM_QP_A, STREAM_QP_B, cfg_a, cfg_b);

    // READ into landing, then a fenced WRITE or SEND of landing
    lengths = '{1, 100, 2048, 2049, 6000, 8192, 12000, 300, 20000, 4097};
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      landing     = h.a.create_region(lengths[r], (r % 2) ? PAGE_4K - 40 : 0);
      remote_data = h.b.create_region(lengths[r]);
      remote_copy = h.b.create_region(lengths[r] + 64);
      h.fill_region(0, landing);
      h.fill_region(1, remote_data);
      h.a.post_send(FENCED_QP_A, work(WOP_READ, 1'b0, landing, lengths[r], remote_data));
      if (r % 3 == 2) begin
        rwqe      = '{default: 0};
        rwqe.sge0 = h.sge_of(remote_copy, 0, lengths[r] + 64);
        h.b.post_recv(FENCED_QP_B, rwqe);
        h.b.ring_rq(FENCED_QP_B);
        h.a.post_send(FENCED_QP_A, work(WOP_SEND, 1'b1, landing, lengths[r], remote_copy));
      end else begin
        h.a.post_send(FENCED_QP_A, work(WOP_WRITE, 1'b1, landing, lengths[r], remote_copy));
      end
    end

    // the neighbouring stream
    stream_source = h.a.create_region(STREAM_BYTES);
    stream_target = h.b.create_region(STREAM_BYTES);
    h.fill_region(0, stream_source);
    for (int unsigned w = 0; w < STREAM_WQES; w++) begin
      h.a.post_send(STREAM_QP_A, work(WOP_WRITE, 1'b0, stream_source, STREAM_BYTES,
                                      stream_target));
    end

    h.meter_log = 1'b1;
    h.a.ring_sq(STREAM_QP_A);
    h.a.ring_sq(FENCED_QP_A);
    h.wait_quiet(2_000_000);

    // stream frames that left between each READ request and its fenced WQE
    fences_seen        = 0;
    fences_with_stream = 0;
    in_fence           = 1'b0;
    stream_between     = 0;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn == FENCED_QP_B) begin
        if (h.a_frame_starts[i].opcode == OP_READ_REQUEST) begin
          in_fence       = 1'b1;
          stream_between = 0;
          read_start     = h.a_frame_starts[i].cycle;
        end else if (in_fence) begin
          in_fence     = 1'b0;
          fenced_start = h.a_frame_starts[i].cycle;
          fences_seen++;
          if (stream_between > 0) begin
            fences_with_stream++;
          end
          $display("top_fence_read: fence held %0d cycles, %0d stream frames passed it",
                   fenced_start - read_start, stream_between);
        end
      end else if (h.a_frame_starts[i].dqpn == STREAM_QP_B && in_fence) begin
        stream_between++;
      end
    end
    if (fences_seen != ROUNDS) begin
      $error("top_fence_read: %0d fenced WQEs seen after their READs, expected %0d",
             fences_seen, ROUNDS);
    end
    if (fences_with_stream == 0) begin
      $error("top_fence_read: no stream frame left while a fenced WQE waited");
    end

    h.check_counters();
    h.finish();
  end

endmodule
