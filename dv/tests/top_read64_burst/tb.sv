// ----------------------------------------------------------------------------
// tb.sv
// READ responses offered at the requester's event rate
// ----------------------------------------------------------------------------
// A posts 7 64-byte READs on each of 64 QPs, 448 in all, which the 512-slot
// WQE buffer holds at once. The link drops the requests, and once all of
// them have left A the testbench answers every one itself, one single-beat
// response every two cycles, the event rate the requester must sustain. A's
// receive port must never refuse a beat and no RX drop counter may move. A's
// model takes each response as it is offered.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     PAIRS        = 64;
  localparam int unsigned     READS        = 7;
  localparam longint unsigned READ_BYTES   = 64;
  localparam int unsigned     QPN_A        = 2400;
  localparam int unsigned     QPN_B        = 3400;
  localparam int unsigned     CNT_RX_FIRST = 2;
  localparam int unsigned     CNT_RX_LAST  = 6;

  dn_harness h ();

  dn_model_region  remote_buffers[PAIRS];
  bit              offering      = 1'b0;
  longint unsigned offered_beats = 0;
  longint unsigned stalled_beats = 0;
  longint unsigned first_offer   = 0;
  longint unsigned last_offer    = 0;

  // beats offered to A while the responses go in, and those A refuses
  always @(posedge h.clk) begin
    if (offering && h.a_rx_tvalid === 1'b1) begin
      if (offered_beats == 0) begin
        first_offer = h.cycle;
      end
      offered_beats++;
      last_offer = h.cycle;
      if (h.a_rx_tready !== 1'b1) begin
        stalled_beats++;
      end
    end
  end

  // The response B would send for READ number index of pair at psn
  function automatic dn_bytes_t response(int unsigned pair, int unsigned index, bit [23:0] psn);
    dn_model_qp    qp;
    dn_roce_packet packet;
    qp                   = h.b.model.qps[QPN_B + pair];
    packet               = h.b.model.skeleton(qp);
    packet.opcode        = OP_READ_RESPONSE_ONLY;
    packet.psn           = psn;
    packet.aeth_syndrome = AETH_ACK_NO_CREDIT;
    packet.aeth_msn      = 24'(index + 1);
    packet.payload       = h.b.model.read_virtual(remote_buffers[pair].key(),
                                                  remote_buffers[pair].base_va +
                                                  index * READ_BYTES, READ_BYTES,
                                                  ACC_REM_READ, 1'b1, qp.cfg.pd);
    return packet.pack();
  endfunction

  // every READ request of A is matched in the model
  function automatic bit requests_matched();
    for (int unsigned i = 0; i < PAIRS; i++) begin
      if (h.a.model.qps[QPN_A + i].sq_built != READS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_send_wqe_t    wqe;
    dn_model_region  local_buffer;
    dn_bytes_t       frame;
    bit [31:0]       value;
    int unsigned     seen[int unsigned];
    int unsigned     requests;
    int unsigned     waited;
    longint unsigned span;

    h.test_name      = "top_read64_burst";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.open_captures("top_read64_burst");
    h.a.mem.set_latency(60, 60, 20);
    h.b.mem.set_latency(60, 60, 20);
    h.set_lossy();
    h.link.b_to_a.source.set_gap(1, 1);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned i = 0; i < PAIRS; i++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(i * 1000 + 7), 24'(i * 3), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(i * 3), 24'(i * 1000 + 7), 1);
      cfg_a.class_id = 3'(i % 8);
      h.connect(QPN_A + i, QPN_B + i, cfg_a, cfg_b);
      remote_buffers[i] = h.b.create_region(READS * READ_BYTES);
      h.fill_region(1, remote_buffers[i]);
      h.link.a_to_b.drop_all(QPN_B + i);
    end

    // every READ request leaves A and is lost on the link
    h.meter_log = 1'b1;
    for (int unsigned i = 0; i < PAIRS; i++) begin
      local_buffer = h.a.create_region(READS * READ_BYTES);
      h.fill_region(0, local_buffer);
      for (int unsigned r = 0; r < READS; r++) begin
        wqe         = '{default: 0};
        wqe.op      = WOP_READ;
        wqe.flags   = 8'h01;
        wqe.num_sge = 1;
        wqe.sge0    = h.sge_of(local_buffer, r * READ_BYTES, READ_BYTES);
        wqe.raddr   = remote_buffers[i].base_va + r * READ_BYTES;
        wqe.rkey    = remote_buffers[i].key();
        h.a.post_send(QPN_A + i, wqe);
      end
      h.a.ring_sq(QPN_A + i);
    end
    waited = 0;
    while (h.a_frame_starts.size() < PAIRS * READS) begin
      repeat (64) @(posedge h.clk);
      waited += 64;
      if (waited > 200_000) begin
        $fatal(1, "top_read64_burst: %0d of %0d READ requests left A in %0d cycles",
               h.a_frame_starts.size(), PAIRS * READS, waited);
      end
    end

    // A frame start is logged at its first beat, but the model takes the
    // request only when the link has passed the whole frame. A response
    // ahead of that would find no READ in the model and be dropped there.
    while (!requests_matched()) begin
      @(posedge h.clk);
      waited++;
      if (waited > 200_000) begin
        $fatal(1, "top_read64_burst: the model has not matched every READ request in %0d cycles",
               waited);
      end
    end

    // the responses, in request order across QPs, one every two cycles
    requests = 0;
    offering = 1'b1;
    foreach (h.a_frame_starts[f]) begin
      int unsigned pair;
      if (h.a_frame_starts[f].opcode != OP_READ_REQUEST) begin
        continue;
      end
      pair = h.a_frame_starts[f].dqpn - QPN_B;
      if (!seen.exists(pair)) begin
        seen[pair] = 0;
      end
      frame = response(pair, seen[pair], h.a_frame_starts[f].psn);
      seen[pair]++;
      requests++;
      h.link.b_to_a.source.send(frame);
      h.board.deliver(1, frame);
    end
    if (requests != PAIRS * READS) begin
      h.fail($sformatf("%0d READ requests seen, expected %0d", requests, PAIRS * READS));
    end
    h.link.b_to_a.source.wait_idle();
    offering = 1'b0;
    h.wait_quiet(200_000);

    span = last_offer - first_offer + 1;
    $display("top_read64_burst: %0d response beats offered to A over %0d cycles (%.3f a cycle), %0d refused",
             offered_beats, span, real'(offered_beats) / real'(span), stalled_beats);
    if (stalled_beats != 0) begin
      h.fail($sformatf("A held tready low against %0d of %0d response beats", stalled_beats,
                       offered_beats));
    end
    for (int unsigned n = CNT_RX_FIRST; n <= CNT_RX_LAST; n++) begin
      h.a.read_counter(n, value);
      if (value != 0) begin
        h.fail($sformatf("A RX drop counter %0d reads %0d", n, value));
      end
    end

    h.finish();
  end

endmodule
