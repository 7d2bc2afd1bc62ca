// ----------------------------------------------------------------------------
// tb.sv
// QP_MODIFY PSN bits against running traffic
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned NEIGHBOURS  = 4;
  localparam int unsigned ROUNDS      = 6;
  localparam int unsigned NEIGHBOUR_A = 70;
  localparam int unsigned NEIGHBOUR_B = 770;
  localparam int unsigned BUSY_A      = 80;
  localparam int unsigned BUSY_B      = 780;
  localparam int unsigned RTR_A       = 81;
  localparam int unsigned RTR_B       = 781;
  localparam int unsigned INIT_A      = 82;
  localparam int unsigned INIT_B      = 782;

  localparam bit [23:0] RTR_LINE_SQ_PSN = 24'h20_0040;
  localparam bit [23:0] RTR_NEW_SQ_PSN  = 24'hff_fff8;
  localparam bit [23:0] INIT_LINE_EPSN  = 24'h00_0200;
  localparam bit [23:0] INIT_NEW_EPSN   = 24'h7f_fffc;
  localparam bit [23:0] STRAY_PSN       = 24'h3c_3c3c;
  localparam bit [3:0]  CMD_QP_MODIFY   = 4'd2;

  dn_harness h ();

  int unsigned refused;
  int unsigned accepted;

  // ==========================================================================
  // Rule of the command
  // ==========================================================================
  // Status of a modify by the changes of the specification, sections 4.2
  // and 8.1, written apart from the model.
  function automatic bit [7:0] rule_status(bit [2:0] from, bit [2:0] to, bit set_sq_psn,
                                           bit set_epsn);
    if (set_epsn && !(from == QPS_INIT && to == QPS_RTR)) begin
      return 8'd2;
    end
    if (set_sq_psn && !(from == QPS_RTR && to == QPS_RTS)) begin
      return 8'd2;
    end
    return 8'd0;
  endfunction

  // ==========================================================================
  // Steps
  // ==========================================================================
  // The model takes the new state and PSNs only for an accepted modify.
  task automatic modify(int side, int unsigned qpn, bit [2:0] to, bit set_sq_psn,
                        bit [23:0] sq_psn, bit set_epsn, bit [23:0] epsn);
    dn_model_qp qp;
    bit [31:0]  arg1;
    bit [7:0]   status;
    bit [7:0]   expected;
    qp       = side ? h.b.model.qp_of(qpn) : h.a.model.qp_of(qpn);
    expected = rule_status(qp.state, to, set_sq_psn, set_epsn);
    arg1     = {22'h0, set_epsn, set_sq_psn, 5'h0, to};
    if (side) begin
      h.b.command(CMD_QP_MODIFY, qpn, arg1, sq_psn, epsn, 0, status);
    end else begin
      h.a.command(CMD_QP_MODIFY, qpn, arg1, sq_psn, epsn, 0, status);
    end
    $display("top_modify_psn_rule: %s QP %0d from %0d to %0d, SQ PSN bit %0d, expected PSN bit %0d: status %0d, rule %0d",
             side ? "B" : "A", qpn, qp.state, to, set_sq_psn, set_epsn, status, expected);
    if (status != expected) begin
      h.fail($sformatf("%s QP %0d modify from %0d to %0d ended with status %0d, expected %0d",
                       side ? "B" : "A", qpn, qp.state, to, status, expected));
    end
    if (expected != 0) begin
      refused++;
      return;
    end
    accepted++;
    if (set_sq_psn) begin
      qp.next_psn   = sq_psn;
      qp.wire_next  = sq_psn;
      qp.una_seen   = sq_psn;
      qp.cfg.sq_psn = sq_psn;
    end
    if (set_epsn) begin
      qp.epsn         = epsn;
      qp.last_ack_psn = epsn - 24'd1;
      qp.received_end = epsn - 24'd1;
      qp.cfg.epsn     = epsn;
    end
    if (side) begin
      h.b.model.set_state(qpn, to);
    end else begin
      h.a.model.set_state(qpn, to);
    end
  endtask

  task automatic traffic(int unsigned round);
    for (int unsigned n = 0; n < NEIGHBOURS; n++) begin
      h.post_random(0, NEIGHBOUR_A + n, NEIGHBOUR_B + n, 1'b1, 6000);
      h.post_random(1, NEIGHBOUR_B + n, NEIGHBOUR_A + n, 1'b1, 6000);
      h.a.ring_sq(NEIGHBOUR_A + n);
      h.b.ring_sq(NEIGHBOUR_B + n);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      h.post_random(0, BUSY_A, BUSY_B, 1'b1, 6000);
      h.post_random(1, BUSY_B, BUSY_A, 1'b1, 6000);
    end
    h.a.ring_sq(BUSY_A);
    h.b.ring_sq(BUSY_B);

    // a stream of requests into B's QP while it is still in RTR
    for (int unsigned k = 0; k < 3; k++) begin
      h.post_transfer(0, RTR_A, RTR_B, h.random.percent(50) ? WOP_SEND : WOP_WRITE,
                      h.random.range(1, 4000), h.random.range(1, 3));
    end
    h.a.ring_sq(RTR_A);
    if (round >= 2) begin
      h.post_random(1, RTR_B, RTR_A, 1'b1, 6000);
      h.b.ring_sq(RTR_B);
    end
    if (round >= 3) begin
      h.post_random(0, INIT_A, INIT_B, 1'b1, 6000);
      h.post_random(1, INIT_B, INIT_A, 1'b1, 6000);
      h.a.ring_sq(INIT_A);
      h.b.ring_sq(INIT_B);
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;

    h.test_name      = "top_modify_psn_rule";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_modify_psn_rule");
    h.a.mem.set_latency(200, 200, 60);
    h.b.mem.set_latency(200, 200, 60);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    for (int unsigned n = 0; n < NEIGHBOURS; n++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(n * 577 + 3), 24'(n * 211 + 17), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(n * 211 + 17), 24'(n * 577 + 3), 1);
      h.connect(NEIGHBOUR_A + n, NEIGHBOUR_B + n, cfg_a, cfg_b);
    end
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'hff_fe80, 24'h01_0000, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'h01_0000, 24'hff_fe80, 1);
    h.connect(BUSY_A, BUSY_B, cfg_a, cfg_b);

    // A expects the SQ PSN that B's modify sets, not the one in B's line
    cfg_a = h.pair_config(PMTU_2048, 1'b0, 24'h50_0000, RTR_NEW_SQ_PSN, 1);
    cfg_b = h.pair_config(PMTU_2048, 1'b0, RTR_LINE_SQ_PSN, 24'h50_0000, 1);
    h.connect_states(RTR_A, RTR_B, cfg_a, cfg_b, QPS_RTS, QPS_RTR);

    // A sends from the expected PSN that B's modify sets
    cfg_a = h.pair_config(PMTU_1024, 1'b0, INIT_NEW_EPSN, 24'h00_0777, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'h00_0777, INIT_LINE_EPSN, 1);
    h.connect_states(INIT_A, INIT_B, cfg_a, cfg_b, QPS_RTS, QPS_INIT);

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      traffic(round);
      repeat (h.random.range(150, 700)) @(posedge h.clk);

      case (round)
        // refused while requests flow
        0: begin
          modify(0, BUSY_A, QPS_RTS, 1'b1, STRAY_PSN, 1'b0, 0);
          modify(1, BUSY_B, QPS_RTS, 1'b0, 0, 1'b1, STRAY_PSN);
          modify(1, RTR_B, QPS_RTR, 1'b0, 0, 1'b1, STRAY_PSN);
          modify(1, RTR_B, QPS_RTS, 1'b0, 0, 1'b1, STRAY_PSN);
          modify(1, RTR_B, QPS_RTS, 1'b1, RTR_NEW_SQ_PSN, 1'b1, STRAY_PSN);
          modify(1, INIT_B, QPS_INIT, 1'b0, 0, 1'b1, STRAY_PSN);
          modify(1, INIT_B, QPS_RTR, 1'b1, STRAY_PSN, 1'b0, 0);
          modify(1, INIT_B, QPS_RTR, 1'b1, STRAY_PSN, 1'b1, INIT_NEW_EPSN);
          modify(0, BUSY_A, QPS_ERROR, 1'b1, STRAY_PSN, 1'b0, 0);
          modify(1, BUSY_B, QPS_RESET, 1'b0, 0, 1'b1, STRAY_PSN);
        end
        // allowed, B's RTR QP still taking A's requests
        1: begin
          modify(1, RTR_B, QPS_RTS, 1'b1, RTR_NEW_SQ_PSN, 1'b0, 0);
          modify(1, INIT_B, QPS_RTR, 1'b0, 0, 1'b1, INIT_NEW_EPSN);
        end
        2: begin
          modify(1, INIT_B, QPS_RTS, 1'b0, 0, 1'b1, STRAY_PSN);
          modify(1, INIT_B, QPS_RTS, 1'b1, 24'h00_0777, 1'b0, 0);
          modify(1, RTR_B, QPS_RTS, 1'b1, STRAY_PSN, 1'b0, 0);
        end
        default: begin
          modify(0, BUSY_A, QPS_RTS, 1'b1, STRAY_PSN + 24'(round), 1'b1, STRAY_PSN);
          modify(1, BUSY_B, QPS_RTS, 1'b1, STRAY_PSN + 24'(round), 1'b0, 0);
          modify(1, INIT_B, QPS_RTS, 1'b0, 0, 1'b1, STRAY_PSN);
          modify(0, RTR_A, QPS_RTS, 1'b0, 0, 1'b1, STRAY_PSN);
        end
      endcase
    end

    h.wait_quiet(2_500_000);
    $display("top_modify_psn_rule: %0d modifies refused and %0d accepted", refused, accepted);
    if (refused != 24 || accepted != 3) begin
      h.fail($sformatf("%0d refused and %0d accepted, the rounds give 24 and 3", refused,
                       accepted));
    end
    h.check_counters();
    h.finish();
  end

endmodule
