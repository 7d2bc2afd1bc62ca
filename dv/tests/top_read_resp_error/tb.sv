// ----------------------------------------------------------------------------
// tb.sv
// Host memory error on a READ response's payload read
// ----------------------------------------------------------------------------
// B READs from A, and A's host answers the read of the first line of each
// READ with an error. A must send no READ response for it, only a NAK
// remote operational error at the READ's PSN, and its QP goes to ERROR.
// The READs span one to four packets. The models do not follow the error,
// so A's frames of these QPs are set aside and checked here.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned READS      = 6;
  localparam int unsigned QP_BASE    = 90;
  localparam int unsigned PEER_BASE  = 690;
  localparam int unsigned ERROR_CQ   = 1;
  localparam int unsigned LINE_BYTES = 128;
  localparam int unsigned REM_OP_CQS = 9;

  dn_harness h ();

  int unsigned errors = 0;

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("top_read_resp_error: %s", what);
    end
  endtask

  function automatic bit [127:0] event_entry(input int unsigned n);
    dn_bytes_t  bytes;
    bit [127:0] entry;
    bytes = h.a.mem.read_bytes(h.a.EQ_BASE + 16 * n, 16);
    for (int i = 0; i < 16; i++) entry[8*i+:8] = bytes[i];
    return entry;
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  region;
    dn_bytes_t       cqe;
    longint unsigned lengths[READS];
    bit [23:0]       read_psn[READS];
    int unsigned     index;
    int unsigned     naks;
    int unsigned     responses;
    bit [127:0]      entry;
    bit              found;
    bit              event_seen;

    h.test_name      = "top_read_resp_error";
    h.watchdog_limit = 600_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(ERROR_CQ, 10);
    h.b.create_cq(ERROR_CQ, 10);

    lengths = '{100, 511, 1500, 2048, 2600, 3100};
    for (int unsigned r = 0; r < READS; r++) begin
      read_psn[r] = 24'(1000 * (r + 1));
      cfg_a       = h.pair_config(PMTU_1024, 1'b0, 24'(50 * r), read_psn[r], ERROR_CQ);
      cfg_b       = h.pair_config(PMTU_1024, 1'b0, read_psn[r], 24'(50 * r), ERROR_CQ);
      h.connect(QP_BASE + r, PEER_BASE + r, cfg_a, cfg_b);
      h.board.set_aside(0, QP_BASE + r);
    end

    // The READ's remote region is the second one the transfer creates, and
    // the first line of it fails.
    h.meter_log = 1'b1;
    for (int unsigned r = 0; r < READS; r++) begin
      index = h.a.mpt_next;
      h.post_transfer(1, PEER_BASE + r, QP_BASE + r, WOP_READ, lengths[r], 1);
      region = h.a.model.regions[index];
      h.a.mem.add_error_range(region.pages[0], region.pages[0] + LINE_BYTES - 1, 1'b1, 1'b0);
      h.b.ring_sq(PEER_BASE + r);
    end
    repeat (30_000) @(posedge h.clk);

    for (int unsigned r = 0; r < READS; r++) begin
      // frames A sent for this READ
      naks      = 0;
      responses = 0;
      foreach (h.a_frame_starts[f]) begin
        if (h.a_frame_starts[f].dqpn == 24'(PEER_BASE + r)) begin
          if (h.a_frame_starts[f].opcode inside {OP_READ_RESPONSE_FIRST, OP_READ_RESPONSE_MIDDLE,
                                                 OP_READ_RESPONSE_LAST, OP_READ_RESPONSE_ONLY}) begin
            responses++;
          end else if (h.a_frame_starts[f].opcode == OP_ACKNOWLEDGE &&
                       h.a_frame_starts[f].psn == read_psn[r]) begin
            naks++;
          end
        end
      end
      expect_true(responses == 0, $sformatf("QP %0d sent %0d READ responses for a %0d-byte READ",
                                            QP_BASE + r, responses, lengths[r]));
      expect_true(naks == 1, $sformatf("QP %0d sent %0d NAKs at the READ's PSN %0d", QP_BASE + r,
                                       naks, read_psn[r]));

      // the requester's READ fails with the remote operational error
      found = h.b.take_cqe(ERROR_CQ, cqe);
      while (found && cqe[0] != 8'(PEER_BASE + r)) begin
        found = h.b.take_cqe(ERROR_CQ, cqe);
      end
      expect_true(found && cqe[5] == 8'(REM_OP_CQS),
                  $sformatf("B's QP %0d READ CQE %s, expected status %0d", PEER_BASE + r,
                            found ? $sformatf("has status %0d", cqe[5]) : "missing",
                            REM_OP_CQS));

      // A's QP error event, with syndrome 6
      event_seen = 1'b0;
      for (int unsigned n = 0; n < 2 * READS; n++) begin
        entry = event_entry(n);
        if (entry[127] && entry[7:0] == 8'd2 && entry[55:32] == 24'(QP_BASE + r)) begin
          event_seen = (entry[15:8] == 8'd6);
        end
      end
      expect_true(event_seen, $sformatf("no QP error event with syndrome 6 for QP %0d",
                                        QP_BASE + r));
    end
    h.a.mem.report();

    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
