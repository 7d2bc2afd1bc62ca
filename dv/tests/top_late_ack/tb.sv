// ----------------------------------------------------------------------------
// tb.sv
// ACK held past the retransmit timeout
// ----------------------------------------------------------------------------
// The ACK of a 32-packet SEND is held on the link until the requester has
// timed out and has resent a packet of the SEND ahead of its last. When it
// lands it acknowledges PSNs the resend has not reached, so the send point
// must move past them, the SEND must be delivered and completed once, and the
// WQE slots it frees are refilled by busy neighbours while staged packets may
// still use them. The ACK is released on the resend, not after a fixed time,
// because receive cap drops (rule R22) move the timeout by a varying amount.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     LATE_QP_A      = 90;
  localparam int unsigned     LATE_QP_B      = 690;
  localparam int unsigned     NEIGHBOURS     = 6;
  localparam int unsigned     NEIGHBOUR_WQES = 30;
  localparam int unsigned     ROUNDS         = 2;
  localparam int unsigned     TICK_CYCLES    = 64;
  localparam bit [4:0]        TIMEOUT_CODE   = 5'd5;
  localparam int unsigned     HOLD_CYCLES    = 40_000;
  localparam int unsigned     RESENT_AT_RELEASE = 1;
  localparam int unsigned     SETTLE_CYCLES  = 1000;
  localparam longint unsigned WRITE_BYTES    = 16384;
  localparam longint unsigned SEND_BYTES     = 131072;
  localparam int unsigned     CNT_TIMEOUT    = 11;

  dn_harness h ();

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    bit [23:0]       first_psn;
    bit [23:0]       last_psn;
    bit [31:0]       value;
    longint unsigned released;
    int unsigned     resent_before;
    int unsigned     resent_late;
    bit              last_resent_before;
    bit              seen_psn[int unsigned];
    longint unsigned held_at;
    bit              held;
    int unsigned     scanned;
    int unsigned     resent_held;

    h.test_name      = "top_late_ack";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_late_ack");
    h.a.mem.set_latency(150, 150, 30);
    h.b.mem.set_latency(150, 150, 30);
    h.set_lossy();

    // short timer ticks; AckReq and ACKs only at message ends
    h.a.model.cfg.timer_tick   = TICK_CYCLES;
    h.a.model.cfg.ack_req_intv = 64;
    h.b.model.cfg.ack_coalesce = 64;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'hff_fff0, 24'd77, 1);
    cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'd77, 24'hff_fff0, 1);
    cfg_a.timeout     = TIMEOUT_CODE;
    cfg_a.slot_budget = 2;
    h.connect(LATE_QP_A, LATE_QP_B, cfg_a, cfg_b);
    for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
      cfg_a = h.pair_config(PMTU_2048, q % 2, 24'(q * 3000), 24'(q * 7), 1);
      cfg_b = h.pair_config(PMTU_2048, q % 2, 24'(q * 7), 24'(q * 3000), 1);
      cfg_a.class_id = 3'(q % 3);
      h.connect(LATE_QP_A + 1 + q, LATE_QP_B + 1 + q, cfg_a, cfg_b);
    end

    // requests may meet the receive cap (rule R22) on any QP
    h.commit_on_answers();

    first_psn   = 24'hff_fff0;
    h.meter_log = 1'b1;
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      // a WRITE, then the SEND whose ACK is held
      h.post_transfer(0, LATE_QP_A, LATE_QP_B, WOP_WRITE, WRITE_BYTES, 1);
      h.post_transfer(0, LATE_QP_A, LATE_QP_B, WOP_SEND, SEND_BYTES, 2);
      first_psn = first_psn + 24'd4;
      last_psn  = first_psn + 24'd31;
      h.link.b_to_a.delay_match(OP_ACKNOWLEDGE, LATE_QP_A, int'(last_psn), HOLD_CYCLES);
      for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
        for (int unsigned w = 0; w < NEIGHBOUR_WQES; w++) begin
          h.post_random(0, LATE_QP_A + 1 + q, LATE_QP_B + 1 + q, 1'b0, 6000);
        end
      end
      h.a_frame_starts = {};
      h.a.ring_sq(LATE_QP_A);
      for (int unsigned q = 0; q < NEIGHBOURS; q++) begin
        h.a.ring_sq(LATE_QP_A + 1 + q);
      end

      // release the ACK once the SEND's resend has begun
      held        = 1'b0;
      held_at     = 0;
      scanned     = 0;
      resent_held = 0;
      seen_psn.delete();
      for (int unsigned waited = 0; waited < 2 * HOLD_CYCLES; waited++) begin
        @(posedge h.clk);
        if (!held && h.link.b_to_a.rule_hits(r) == 1) begin
          held    = 1'b1;
          held_at = h.cycle;
        end
        while (scanned < h.a_frame_starts.size()) begin
          if (h.a_frame_starts[scanned].dqpn == LATE_QP_B) begin
            if (held && seen_psn.exists(int'(h.a_frame_starts[scanned].psn)) &&
                psn_diff(h.a_frame_starts[scanned].psn, first_psn) >= 0 &&
                psn_diff(last_psn, h.a_frame_starts[scanned].psn) > 0) begin
              resent_held++;
            end
            seen_psn[int'(h.a_frame_starts[scanned].psn)] = 1'b1;
          end
          scanned++;
        end
        if (resent_held >= RESENT_AT_RELEASE) begin
          h.link.b_to_a.release_held();
          break;
        end
        if (held && h.link.b_to_a.late_queue.size() == 0) begin
          break;
        end
      end
      h.wait_quiet(1_000_000);

      // the ACK landed during the resend, and the resend stopped soon after
      if (h.link.b_to_a.rule_hits(r) != 1) begin
        $error("top_late_ack: round %0d: the ACK of PSN %06x was not held", r, last_psn);
      end
      released           = h.link.b_to_a.last_late_cycle;
      resent_before      = 0;
      resent_late        = 0;
      last_resent_before = 1'b0;
      seen_psn.delete();
      foreach (h.a_frame_starts[i]) begin
        if (h.a_frame_starts[i].dqpn != LATE_QP_B) begin
          continue;
        end
        // resends before the ACK was held follow receive cap drops
        if (seen_psn.exists(int'(h.a_frame_starts[i].psn)) &&
            h.a_frame_starts[i].cycle >= held_at) begin
          if (h.a_frame_starts[i].cycle < released) begin
            resent_before++;
            if (h.a_frame_starts[i].psn == last_psn) begin
              last_resent_before = 1'b1;
            end
          end else if (h.a_frame_starts[i].cycle > released + SETTLE_CYCLES) begin
            resent_late++;
          end
        end
        seen_psn[int'(h.a_frame_starts[i].psn)] = 1'b1;
      end
      $display("top_late_ack: round %0d: %0d frames resent before the late ACK, %0d more than %0d cycles after it",
               r, resent_before, resent_late, SETTLE_CYCLES);
      if (resent_before == 0 || last_resent_before) begin
        $error("top_late_ack: round %0d: the late ACK did not land during the resend (%0d frames resent before it, last PSN resent %0d)",
               r, resent_before, last_resent_before);
      end
      if (resent_late != 0) begin
        $error("top_late_ack: round %0d: %0d acknowledged frames were resent after the late ACK",
               r, resent_late);
      end
      first_psn = last_psn + 24'd1;
    end

    h.a.read_counter(CNT_TIMEOUT, value);
    $display("top_late_ack: A timeouts %0d, QP rewinds seen on the wire %0d, skips %0d", value,
             h.a.model.qps[LATE_QP_A].restarts, h.a.model.qps[LATE_QP_A].skips);
    if (value < ROUNDS) begin
      $error("top_late_ack: A counted %0d timeouts for %0d held ACKs", value, ROUNDS);
    end

    h.finish();
  end

endmodule
