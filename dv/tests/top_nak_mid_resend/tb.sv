// ----------------------------------------------------------------------------
// tb.sv
// NAKs landing halfway through a retransmitted message
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     LATE_QP_A      = 120;
  localparam int unsigned     LATE_QP_B      = 720;
  localparam int unsigned     AGAIN_QP_A     = 121;
  localparam int unsigned     AGAIN_QP_B     = 721;
  localparam int unsigned     NEIGHBOURS     = 2;
  localparam int unsigned     NEIGHBOUR_WQES = 20;
  localparam bit [23:0]       LATE_PSN       = 24'd1000;
  localparam bit [23:0]       AGAIN_PSN      = 24'd5000;
  localparam int unsigned     PACKETS        = 32;
  localparam int unsigned     LOST_AT        = 4;
  localparam int unsigned     RELEASE_AT     = 16;
  localparam int unsigned     LOST_AGAIN_AT  = LOST_AT + 1;
  localparam int unsigned     LINK_CYCLES    = 600;
  localparam longint unsigned MESSAGE_BYTES  = PACKETS * 2048;
  localparam longint unsigned AGAIN_BYTES    = 12 * 1024;
  localparam int unsigned     TICK_CYCLES    = 64;
  localparam bit [4:0]        TIMEOUT_CODE   = 5'd8;
  localparam int unsigned     HOLD_CYCLES    = 1_000_000;
  localparam int unsigned     CNT_RETRANSMIT = 10;
  localparam int unsigned     CNT_TIMEOUT    = 11;

  dn_harness h ();

  // Whether dqpn has sent psn after its first rewind, from the log of A's
  // frame starts
  function automatic bit resent_after_rewind(int unsigned dqpn, bit [23:0] psn);
    bit        started;
    bit        rewound;
    bit [23:0] highest;
    started = 1'b0;
    rewound = 1'b0;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn != dqpn) begin
        continue;
      end
      if (started && psn_diff(h.a_frame_starts[i].psn, highest) <= 0) begin
        rewound = 1'b1;
      end
      if (rewound && h.a_frame_starts[i].psn == psn) begin
        return 1'b1;
      end
      if (!started || psn_diff(h.a_frame_starts[i].psn, highest) > 0) begin
        highest = h.a_frame_starts[i].psn;
      end
      started = 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    bit [31:0]   value;
    int unsigned waited;
    bit [23:0]   late_nak_psn;
    bit [23:0]   released_psn;

    h.test_name      = "top_nak_mid_resend";
    h.watchdog_limit = 1_500_000;
    h.seed_from_simulator();
    h.open_captures("top_nak_mid_resend");
    h.a.mem.set_latency(120, 120, 40);
    h.b.mem.set_latency(120, 120, 40);
    h.set_lossy();
    h.link.set_latency(LINK_CYCLES);
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    cfg_a = h.pair_config(PMTU_2048, 1'b0, LATE_PSN, 24'd11, 1);
    cfg_b = h.pair_config(PMTU_2048, 1'b0, 24'd11, LATE_PSN, 1);
    cfg_a.timeout = TIMEOUT_CODE;
    h.connect(LATE_QP_A, LATE_QP_B, cfg_a, cfg_b);
    cfg_a = h.pair_config(PMTU_1024, 1'b1, AGAIN_PSN, 24'd22, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b1, 24'd22, AGAIN_PSN, 1);
    cfg_a.timeout = TIMEOUT_CODE;
    h.connect(AGAIN_QP_A, AGAIN_QP_B, cfg_a, cfg_b);
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      cfg_a = h.pair_config(PMTU_4096, q % 2, 24'(q * 700), 24'(q * 13), 1);
      cfg_b = h.pair_config(PMTU_4096, q % 2, 24'(q * 13), 24'(q * 700), 1);
      h.connect(122 + q, 722 + q, cfg_a, cfg_b);
    end

    h.commit_on_answers();

    // Late QP: the loss's sequence NAK is held until the timer has rewound
    // the QP and the resend has reached the middle of the message, where the
    // NAK must be taken as old news and cost no second rewind.
    late_nak_psn = LATE_PSN + 24'(LOST_AT);
    h.post_transfer(0, LATE_QP_A, LATE_QP_B, WOP_WRITE, MESSAGE_BYTES, 3);
    h.post_transfer(0, LATE_QP_A, LATE_QP_B, WOP_SEND, 500, 1);
    h.link.a_to_b.drop_match(-1, LATE_QP_B, int'(late_nak_psn));
    h.link.b_to_a.delay_match(OP_ACKNOWLEDGE, LATE_QP_A, int'(late_nak_psn), HOLD_CYCLES);

    // Again QP: the NAK rewinds it at once, and the resent copy of the packet
    // behind the loss is lost too. Its NAK lands while the frames that were
    // in flight at the first NAK are being resent, and recovery ignores it,
    // so the timer must bring the QP back. The message is kept below the
    // responder's receive cap, so that no cap drop adds NAKs of its own.
    h.post_transfer(0, AGAIN_QP_A, AGAIN_QP_B, WOP_SEND, AGAIN_BYTES, 4);
    h.post_transfer(0, AGAIN_QP_A, AGAIN_QP_B, WOP_READ, 3000, 1);
    h.link.a_to_b.drop_match(-1, AGAIN_QP_B, int'(AGAIN_PSN + 24'(LOST_AT)));
    h.link.a_to_b.drop_match(-1, AGAIN_QP_B, int'(AGAIN_PSN + 24'(LOST_AGAIN_AT)), 1);

    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      for (int unsigned w = 0; w < NEIGHBOUR_WQES; w++) begin
        h.post_random(0, 122 + q, 722 + q, 1'b0, 6000);
      end
    end

    h.meter_log = 1'b1;
    h.a.ring_sq(LATE_QP_A);
    h.a.ring_sq(AGAIN_QP_A);
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      h.a.ring_sq(122 + q);
    end

    // release the held NAK once the resend has reached the middle
    released_psn = LATE_PSN + 24'(RELEASE_AT);
    waited       = 0;
    while (!resent_after_rewind(LATE_QP_B, released_psn)) begin
      repeat (8) @(posedge h.clk);
      h.drain_cqs();
      waited += 8;
      if (waited > 300_000) begin
        $fatal(1, "top_nak_mid_resend: PSN %06x was not sent after a rewind within %0d cycles (%0d NAKs held)",
               released_psn, waited, h.link.b_to_a.rule_hits(0));
      end
    end
    if (h.link.b_to_a.rule_hits(0) != 1) begin
      $error("top_nak_mid_resend: the NAK at PSN %06x was not held", late_nak_psn);
    end
    h.link.b_to_a.release_held();
    h.wait_quiet(400_000);

    // the late NAK changed nothing: the timer's rewind was the only one
    $display("top_nak_mid_resend: late QP rewinds %0d", h.a.model.qps[LATE_QP_A].restarts);
    if (h.a.model.qps[LATE_QP_A].restarts != 1) begin
      $error("top_nak_mid_resend: QP %0d rewound %0d times, the late NAK must not rewind it",
             LATE_QP_A, h.a.model.qps[LATE_QP_A].restarts);
    end
    $display("top_nak_mid_resend: second QP rewinds %0d", h.a.model.qps[AGAIN_QP_A].restarts);
    if (h.a.model.qps[AGAIN_QP_A].restarts != 2) begin
      $error("top_nak_mid_resend: QP %0d rewound %0d times for two losses", AGAIN_QP_A,
             h.a.model.qps[AGAIN_QP_A].restarts);
    end
    if (h.link.a_to_b.rule_hits(0) + h.link.a_to_b.rule_hits(1) +
        h.link.a_to_b.rule_hits(2) != 3) begin
      $error("top_nak_mid_resend: the link did not drop the three planned requests");
    end

    // each QP's timer fired once
    h.a.read_counter(CNT_RETRANSMIT, value);
    $display("top_nak_mid_resend: A rewinds %0d", value);
    if (value != 3) begin
      $error("top_nak_mid_resend: A rewound %0d times, expected 3", value);
    end
    h.a.read_counter(CNT_TIMEOUT, value);
    $display("top_nak_mid_resend: A timeouts %0d", value);
    if (value != 2) begin
      $error("top_nak_mid_resend: A counted %0d timeouts, expected 2", value);
    end

    h.finish();
  end

endmodule
