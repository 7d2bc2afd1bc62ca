// ----------------------------------------------------------------------------
// tb.sv
// Send CQE of an unknown OP above 15
// ----------------------------------------------------------------------------
// Each QP posts one WRITE-shaped WQE with an unknown OP (0x33, 0x80, 0xFE)
// and a valid RADDR, RKEY and SGE, then a WRITE behind it. Nothing of either
// may leave A. The first completes with status 2 and a CQE whose OPCODE is
// the WQE's whole OP, the WRITE is flushed, and A writes one QP error event
// with syndrome 2 for each QP.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned QP_A           = 260;
  localparam int unsigned QP_B           = 860;
  localparam int unsigned CASES          = 3;
  localparam bit [7:0]    LOCAL_QP_OP    = 8'd2;
  localparam bit [7:0]    EVENT_QP_ERROR = 8'd2;
  localparam bit [7:0]    BAD_OPS[CASES] = '{8'h33, 8'h80, 8'hfe};

  dn_harness h ();

  dn_model_region remote[CASES];

  function automatic dn_send_wqe_t write_wqe(int unsigned c, int unsigned length);
    dn_model_region source;
    dn_send_wqe_t   wqe;
    source = h.a.create_region(length);
    h.fill_region(0, source);
    wqe         = '{default: 0};
    wqe.op      = WOP_WRITE;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(source, 0, length);
    wqe.raddr   = remote[c].base_va;
    wqe.rkey    = remote[c].key();
    return wqe;
  endfunction

  initial begin
    dn_qp_config  cfg_a;
    dn_qp_config  cfg_b;
    dn_send_wqe_t wqe;
    dn_cqe_t      cqes[$];
    bit [127:0]   entry;
    bit [7:0]     syndrome[int unsigned];
    int unsigned  found;

    h.test_name      = "top_wqe_op_high";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.open_captures("top_wqe_op_high");
    h.a.mem.set_latency(100, 300, 50);
    h.b.mem.set_latency(100, 300, 50);
    h.meter_log = 1'b1;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    h.board.keep_cqes = 1'b1;
    for (int unsigned c = 0; c < CASES; c++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(c * 800 + 3), 24'(c * 60 + 1), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(c * 60 + 1), 24'(c * 800 + 3), 1);
      h.connect(QP_A + c, QP_B + c, cfg_a, cfg_b);
      remote[c] = h.b.create_region(4096);
      h.fill_region(1, remote[c]);
    end

    // The model is told of each failure before the doorbell, so it expects
    // no frame. Its CQE opcode is left to the check below.
    for (int unsigned c = 0; c < CASES; c++) begin
      wqe    = write_wqe(c, 200 + 100 * c);
      wqe.op = BAD_OPS[c];
      h.a.post_send(QP_A + c, wqe);
      h.a.post_send(QP_A + c, write_wqe(c, 100));
      h.a.model.doorbell_sq(QP_A + c, h.a.rings[QP_A + c].sq_producer);
      h.a.model.fail_next_send(QP_A + c, LOCAL_QP_OP);
      h.a.model.qps[QP_A + c].expected_send_cqes[0].opcode_free = 1'b1;
    end
    for (int unsigned c = 0; c < CASES; c++) begin
      h.a.ring_sq(QP_A + c);
    end
    h.wait_quiet(200_000);

    // nothing sent
    for (int i = 0; i < h.a_frame_starts.size(); i++) begin
      h.fail($sformatf("A sent %s PSN %06x to QP %0d at cycle %0d, but a WQE with an unknown OP sends nothing (specification, section 9.2)",
                       opcode_name(h.a_frame_starts[i].opcode), h.a_frame_starts[i].psn,
                       h.a_frame_starts[i].dqpn, h.a_frame_starts[i].cycle));
    end

    // the CQE of index 0 names the WQE's whole OP
    cqes = h.board.cqe_log[0];
    for (int unsigned c = 0; c < CASES; c++) begin
      found = 0;
      foreach (cqes[i]) begin
        if (cqes[i].qpn == 24'(QP_A + c) && cqes[i].flags[CQEF_SEND] &&
            cqes[i].wqe_index == 0) begin
          found++;
          $display("top_wqe_op_high: QP %0d OP %02x completed with OPCODE %02x status %0d",
                   QP_A + c, BAD_OPS[c], cqes[i].opcode, cqes[i].status);
          if (cqes[i].opcode != BAD_OPS[c]) begin
            h.fail($sformatf("QP %0d send CQE OPCODE %02x, expected the WQE's OP %02x (specification, section 5.4)",
                             QP_A + c, cqes[i].opcode, BAD_OPS[c]));
          end
        end
      end
      if (found != 1) begin
        h.fail($sformatf("QP %0d SQ index 0 completed %0d times, expected once", QP_A + c,
                         found));
      end
    end

    // one QP error event with syndrome 2 for each QP
    while (h.a.take_event(entry)) begin
      $display("top_wqe_op_high: A event type %0d syndrome %0d QP %0d", entry[7:0],
               entry[15:8], entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || syndrome.exists(int'(entry[55:32]))) begin
        h.fail($sformatf("A wrote event type %0d for QP %0d, expected one QP error event a QP",
                         entry[7:0], entry[55:32]));
      end else begin
        syndrome[int'(entry[55:32])] = entry[15:8];
      end
    end
    for (int unsigned c = 0; c < CASES; c++) begin
      if (!syndrome.exists(QP_A + c) || syndrome[QP_A + c] != LOCAL_QP_OP) begin
        h.fail($sformatf("A has no QP error event with syndrome %0d for QP %0d", LOCAL_QP_OP,
                         QP_A + c));
      end
    end

    h.check_counters();
    h.finish();
  end

endmodule
