// ----------------------------------------------------------------------------
// tb.sv
// QP moved to ERROR just after a SEND took its receive WQE
// ----------------------------------------------------------------------------
// For each delay d from 0 to 300 cycles in steps of 12, a fresh QP pair is
// connected with three receive WQEs posted on B. A sends one SEND of 0 or 200
// bytes, and d cycles after B's receive port takes its frame, B's QP is
// moved to ERROR. WQE 0 must complete with success if an ACK of B covers the
// SEND, before or after the error, and with a flush otherwise, and then WQEs
// 1 and 2 with a flush, exactly once each and in post order (specification,
// sections 8.2 and 8.5).
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned FIRST_QP = 100;
  localparam int unsigned PEER     = 600;
  localparam int unsigned CQ       = 1;
  localparam int unsigned STEPS    = 26;
  localparam int unsigned STEP     = 12;

  dn_harness h ();

  int unsigned errors = 0;

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("top_error_flush_taken: %s", what);
    end
  endtask

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_recv_wqe_t   rwqe;
    dn_model_region spare;
    dn_bytes_t      cqe;
    int unsigned    qa;
    int unsigned    qb;
    int unsigned    length;
    int unsigned    seen;
    int unsigned    waited;
    bit [15:0]      index;
    bit [7:0]       status;
    bit [7:0]       first_status;
    bit             acked;

    h.test_name      = "top_error_flush_taken";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.board.expect_mismatches = 1'b1;
    h.a.create_cq(CQ, 10);
    h.b.create_cq(CQ, 10);
    spare = h.b.create_region(4096);

    for (int unsigned step = 0; step < STEPS; step++) begin
      qa     = FIRST_QP + step;
      qb     = PEER + qa;
      length = (step % 2) ? 200 : 0;

      // A never times out, so it sends nothing more after the SEND
      cfg_a         = h.pair_config(PMTU_1024, 1'b0, 24'd100, 24'd200, CQ);
      cfg_b         = h.pair_config(PMTU_1024, 1'b0, 24'd200, 24'd100, CQ);
      cfg_a.timeout = 5'd0;
      h.connect(qa, qb, cfg_a, cfg_b);
      h.post_transfer(0, qa, qb, WOP_SEND, length, 1, 0, 1'b0, 1'b1);
      for (int unsigned w = 0; w < 2; w++) begin
        rwqe      = '{default: 0};
        rwqe.sge0 = h.sge_of(spare, 0, 4096);
        h.b.post_recv(qb, rwqe);
      end
      h.b.ring_rq(qb);
      h.a.ring_sq(qa);

      // d cycles after B's receive port takes the SEND's last beat
      while (!(h.b.s_axis_rx_tvalid && h.b.s_axis_rx_tready && h.b.s_axis_rx_tlast)) begin
        @(posedge h.clk);
      end
      repeat (step * STEP) @(posedge h.clk);
      h.b.modify_qp(qb, QPS_ERROR, 1'b0, 0, 1'b0, 0);

      // three CQEs of B's QP, WQE 0 first
      seen   = 0;
      waited = 0;
      while (seen < 3 && waited < 20_000) begin
        if (h.b.take_cqe(CQ, cqe)) begin
          index  = {cqe[7], cqe[6]};
          status = cqe[5];
          expect_true({cqe[2], cqe[1], cqe[0]} == 24'(qb),
                      $sformatf("d %0d: a CQE of QP %0d", step * STEP,
                                {cqe[2], cqe[1], cqe[0]}));
          expect_true(index == 16'(seen),
                      $sformatf("d %0d: CQE %0d names WQE %0d", step * STEP, seen, index));
          expect_true(status == 8'd4 || (seen == 0 && status == 8'd0),
                      $sformatf("d %0d: WQE %0d completes with status %0d", step * STEP,
                                index, status));
          if (seen == 0) begin
            first_status = status;
          end
          seen++;
        end else begin
          @(posedge h.clk);
          waited++;
        end
      end
      $display("top_error_flush_taken: d %0d, SEND of %0d bytes, %0d CQEs", step * STEP,
               length, seen);
      expect_true(seen == 3, $sformatf("d %0d: %0d CQEs for three receive WQEs", step * STEP,
                                       seen));

      // an ACK may still leave after the CQEs
      repeat (2000) @(posedge h.clk);
      acked = psn_diff(h.b.model.qps[qb].covered_psn, cfg_a.sq_psn) >= 0;
      expect_true(seen == 0 || (first_status == 8'd0) == acked,
                  $sformatf("d %0d: WQE 0 completes with status %0d, and B %s the SEND",
                            step * STEP, first_status,
                            acked ? "acknowledged" : "did not acknowledge"));
      h.b.return_cqes(CQ);
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
