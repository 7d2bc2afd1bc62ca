// ----------------------------------------------------------------------------
// tb.sv
// Whole-SGE lkey check over an invalid translation entry
// ----------------------------------------------------------------------------
// Each QP posts a SEND or WRITE of 3,000 bytes from one SGE whose region has
// its translation entry of page 2 written invalid, with a SEND of 100 bytes
// behind it, and rings once. The SGE starts more than one PMTU before
// page 2, so the first packet's bytes lie in a valid page. The check over
// the SGE's whole length must fail before the first packet, so nothing of
// either WQE may leave A. The failing WQE completes once with status 3, the
// SEND behind it is flushed once, and A writes one QP error event with
// syndrome 3 for each QP.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned QP_A             = 240;
  localparam int unsigned QP_B             = 840;
  localparam int unsigned CASES            = 4;
  localparam int unsigned MESSAGE_BYTES    = 3000;
  localparam int unsigned TAIL_BYTES       = 100;
  localparam int unsigned REGION_BYTES     = 12288;
  localparam int unsigned INVALID_PAGE     = 2;
  localparam int unsigned FIXED_LEAD       = 1500;
  localparam bit [7:0]    LOCAL_PROTECTION = 8'd3;
  localparam bit [7:0]    EVENT_QP_ERROR   = 8'd2;

  dn_harness h ();

  bit [7:0]       ops[CASES];
  int unsigned    leads[CASES];
  dn_model_region remote[CASES];

  function automatic string op_name(bit [7:0] op);
    return (op == WOP_SEND) ? "SEND" : "WRITE";
  endfunction

  // Source region of pages 0 to 2 whose page 2 has its valid bit clear
  function automatic dn_model_region broken_region();
    dn_model_region region;
    region = h.a.create_region(REGION_BYTES);
    h.fill_region(0, region);
    h.a.mem.write64(h.a.MTT_BASE + MTT_BYTES * (region.mtt_base + INVALID_PAGE),
                    region.pages[INVALID_PAGE]);
    return region;
  endfunction

  // The failing WQE, the SEND behind it, and the model told of the failure
  // before the doorbell, so it expects no frame of either.
  task automatic post_case(int unsigned c);
    dn_model_region source;
    dn_model_region tail;
    dn_recv_wqe_t   rwqe;
    dn_send_wqe_t   wqe;
    longint unsigned start;

    source = broken_region();
    start  = longint'(INVALID_PAGE) * PAGE_4K - leads[c];
    wqe         = '{default: 0};
    wqe.op      = ops[c];
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(source, start, MESSAGE_BYTES);
    wqe.raddr   = remote[c].base_va;
    wqe.rkey    = remote[c].key();
    if (ops[c] == WOP_SEND) begin
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(remote[c], 0, REGION_BYTES);
      h.b.post_recv(QP_B + c, rwqe);
      h.b.ring_rq(QP_B + c);
    end
    h.a.post_send(QP_A + c, wqe);

    tail = h.a.create_region(TAIL_BYTES);
    h.fill_region(0, tail);
    wqe         = '{default: 0};
    wqe.op      = WOP_SEND;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(tail, 0, TAIL_BYTES);
    h.a.post_send(QP_A + c, wqe);

    h.a.model.doorbell_sq(QP_A + c, h.a.rings[QP_A + c].sq_producer);
    h.a.model.fail_next_send(QP_A + c, LOCAL_PROTECTION);
    $display("top_key_page_invalid: QP %0d %s of %0d bytes from %0d bytes before page %0d",
             QP_A + c, op_name(ops[c]), MESSAGE_BYTES, leads[c], INVALID_PAGE);
  endtask

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    bit [127:0]  entry;
    bit [7:0]    syndrome[int unsigned];
    int unsigned frames;
    int unsigned completions[2];
    string       statuses[2];
    bit [23:0]   dqpn;
    dn_cqe_t     cqes[$];

    h.test_name      = "top_key_page_invalid";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.open_captures("top_key_page_invalid");
    h.a.mem.set_latency(100, 300, 50);
    h.b.mem.set_latency(100, 300, 50);
    h.meter_log = 1'b1;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    h.board.keep_cqes = 1'b1;

    // a SEND and a WRITE from 1,500 bytes before page 2, then a SEND and a
    // WRITE from a distance drawn between one PMTU and the message length
    for (int unsigned c = 0; c < CASES; c++) begin
      ops[c]   = (c % 2 == 0) ? WOP_SEND : WOP_WRITE;
      leads[c] = (c < 2) ? FIXED_LEAD : h.random.range(1025, 2900);
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(c * 3000 + 11), 24'(c * 70 + 5), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(c * 70 + 5), 24'(c * 3000 + 11), 1);
      h.connect(QP_A + c, QP_B + c, cfg_a, cfg_b);
      remote[c] = h.b.create_region(REGION_BYTES);
      h.fill_region(1, remote[c]);
    end

    // every region and translation entry is in host memory before a doorbell
    for (int unsigned c = 0; c < CASES; c++) begin
      post_case(c);
    end
    for (int unsigned c = 0; c < CASES; c++) begin
      h.a.ring_sq(QP_A + c);
    end
    h.wait_quiet(200_000);

    // nothing of a failing WQE leaves A
    for (int unsigned c = 0; c < CASES; c++) begin
      frames = 0;
      for (int i = 0; i < h.a_frame_starts.size(); i++) begin
        dqpn = h.a_frame_starts[i].dqpn;
        if (dqpn == 24'(QP_B + c)) begin
          if (frames == 0) begin
            h.fail($sformatf("QP %0d sent %s PSN %06x at cycle %0d, but a %s that fails its lkey check over the whole SGE sends nothing (specification, section 7.3)",
                             QP_A + c, opcode_name(h.a_frame_starts[i].opcode),
                             h.a_frame_starts[i].psn, h.a_frame_starts[i].cycle,
                             op_name(ops[c])));
          end
          frames++;
        end
      end
      if (frames != 0) begin
        $display("top_key_page_invalid: QP %0d sent %0d frames", QP_A + c, frames);
      end
    end

    // each WQE completes exactly once: status 3, then the flush
    cqes = h.board.cqe_log[0];
    for (int unsigned c = 0; c < CASES; c++) begin
      completions = '{0, 0};
      statuses    = '{"", ""};
      foreach (cqes[i]) begin
        if (cqes[i].qpn == 24'(QP_A + c) && cqes[i].flags[CQEF_SEND] &&
            cqes[i].wqe_index < 2) begin
          completions[cqes[i].wqe_index]++;
          statuses[cqes[i].wqe_index] = $sformatf("%s %0d", statuses[cqes[i].wqe_index],
                                                  cqes[i].status);
        end
      end
      if (completions[0] != 1 || statuses[0] != $sformatf(" %0d", LOCAL_PROTECTION)) begin
        h.fail($sformatf("QP %0d SQ index 0 completed %0d times with status%s, expected once with status %0d (each WQE completes exactly once)",
                         QP_A + c, completions[0], statuses[0], LOCAL_PROTECTION));
      end
      if (completions[1] != 1 || statuses[1] != $sformatf(" %0d", CQE_FLUSHED)) begin
        h.fail($sformatf("QP %0d SQ index 1 completed %0d times with status%s, expected one flush with status %0d",
                         QP_A + c, completions[1], statuses[1], CQE_FLUSHED));
      end
    end

    // one QP error event with syndrome 3 for each QP, none on B
    while (h.a.take_event(entry)) begin
      $display("top_key_page_invalid: A event type %0d syndrome %0d QP %0d", entry[7:0],
               entry[15:8], entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || syndrome.exists(int'(entry[55:32]))) begin
        h.fail($sformatf("A wrote event type %0d for QP %0d, expected one QP error event a QP",
                         entry[7:0], entry[55:32]));
      end else begin
        syndrome[int'(entry[55:32])] = entry[15:8];
      end
    end
    for (int unsigned c = 0; c < CASES; c++) begin
      if (!syndrome.exists(QP_A + c) || syndrome[QP_A + c] != LOCAL_PROTECTION) begin
        h.fail($sformatf("A has no QP error event with syndrome %0d for QP %0d",
                         LOCAL_PROTECTION, QP_A + c));
      end
    end
    if (h.b.take_event(entry)) begin
      h.fail($sformatf("B wrote event type %0d for QP %0d", entry[7:0], entry[55:32]));
    end

    h.check_counters();
    h.finish();
  end

endmodule
