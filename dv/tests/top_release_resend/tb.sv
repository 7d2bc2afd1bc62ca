// ----------------------------------------------------------------------------
// tb.sv
// Resends of QPs whose WQE slots were released
// ----------------------------------------------------------------------------
// Class 0 is kept short of WQE slots by QPs whose READ responses B holds
// back, and which therefore cannot be released. QPs of class 1 that wait on
// their peer are released meanwhile, and then learn of their progress:
//
// * an ACK moves una, and no PSN below una may be sent again
//   (specification, section 8.3 and rule R4)
// * a sequence NAK in the middle of a message, and the resend must start at
//   the NAKed PSN
// * rate-limited QPs released with a packet staged and waiting for tokens,
//   at a sweep of ACK delays, and each must go on without waiting for its
//   retransmit timeout. Their tokens space the packets about 50 ticks
//   apart, so a gap of half the timeout (256 ticks) counts as a wait.
//
// A release shows at the host port as a second read of the QP's WQEs.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     TICK_CYCLES      = 64;
  localparam int unsigned     HOST_LATENCY     = 300;
  localparam int unsigned     GRACE_CYCLES     = 100;

  // class 0 kept short
  localparam int unsigned     FILLERS          = 95;
  localparam int unsigned     FILLER_A         = 1000;
  localparam int unsigned     FILLER_B         = 5000;
  localparam int unsigned     FILLER_HOLD      = 40_000;
  localparam bit [4:0]        FILLER_TIMEOUT   = 5'd11;
  localparam int unsigned     FILL_CYCLES      = 5000;

  // released QPs of class 1
  localparam bit [4:0]        TIMEOUT          = 5'd9;
  localparam longint unsigned TIMEOUT_CYCLES   = longint'(TICK_CYCLES) << TIMEOUT;
  localparam int unsigned     ACK_HOLD         = 5000;
  localparam int unsigned     ACKED_A          = 60;
  localparam int unsigned     ACKED_B          = 660;
  localparam bit [23:0]       ACKED_PSN        = 24'hff_fff8;
  localparam int unsigned     NAKED_A          = 61;
  localparam int unsigned     NAKED_B          = 661;
  localparam bit [23:0]       NAKED_PSN        = 24'h01_0000;
  localparam int unsigned     NAKED_LOST       = 5;
  localparam int unsigned     RATED            = 12;
  localparam int unsigned     RATED_A          = 70;
  localparam int unsigned     RATED_B          = 670;
  localparam int unsigned     RATED_STEP       = 600;
  localparam longint unsigned RATED_BYTES      = 4 * 4096;

  dn_harness h ();

  int unsigned rated_hold[RATED];

  // ==========================================================================
  // Logs
  // ==========================================================================
  function automatic int unsigned peer_of(int unsigned qpn_a);
    return int'(h.a.model.qps[qpn_a].cfg.dqpn);
  endfunction

  // Reads of a QP's send ring, one per WQE line read
  function automatic int unsigned wqe_reads(int unsigned qpn_a, output int unsigned most);
    longint unsigned base;
    longint unsigned size;
    longint unsigned line;
    int unsigned     count[int unsigned];
    int unsigned     total;
    base  = h.a.rings[qpn_a].sq_base;
    size  = longint'(SEND_WQE_BYTES) << h.a.rings[qpn_a].sq_log;
    total = 0;
    most  = 0;
    foreach (h.a_host_reads[i]) begin
      for (int unsigned l = 0; l < h.a_host_reads[i].lines; l++) begin
        line = h.a_host_reads[i].address + 128 * l;
        if (line >= base && line < base + size) begin
          count[int'((line - base) / SEND_WQE_BYTES)]++;
          total++;
        end
      end
    end
    foreach (count[slot]) begin
      if (count[slot] > most) begin
        most = count[slot];
      end
    end
    return total;
  endfunction

  // What A had been told of the QP's una GRACE_CYCLES before a cycle
  function automatic bit [23:0] una_told(int unsigned qpn_a, longint unsigned cycle,
                                         bit [23:0] start, output bit any);
    bit [23:0] una;
    bit [23:0] covered;
    una = start;
    any = 1'b0;
    foreach (h.a_ack_arrivals[i]) begin
      if (h.a_ack_arrivals[i].dqpn != qpn_a || h.a_ack_arrivals[i].cycle + GRACE_CYCLES > cycle) begin
        continue;
      end
      // an ACK covers its PSN, a NAK the PSNs before it
      covered = (h.a_ack_arrivals[i].syndrome[7:5] == 3'b000) ? h.a_ack_arrivals[i].psn + 24'd1
                                                              : h.a_ack_arrivals[i].psn;
      if (psn_diff(covered, una) > 0) begin
        una = covered;
        any = 1'b1;
      end
    end
    return una;
  endfunction

  // No request frame below the una A knew, and the count of frames checked
  function automatic int unsigned check_below_una(int unsigned qpn_a, bit [23:0] start,
                                                  output int unsigned checked);
    bit [23:0]   una;
    bit          any;
    int unsigned below;
    below   = 0;
    checked = 0;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn != peer_of(qpn_a)) begin
        continue;
      end
      una = una_told(qpn_a, h.a_frame_starts[i].cycle, start, any);
      if (!any) begin
        continue;
      end
      checked++;
      if (psn_diff(h.a_frame_starts[i].psn, una) < 0) begin
        if (below < 4) begin
          $display("top_release_resend: QP %0d sent PSN %06x at cycle %0d, una %06x was known %0d cycles before",
                   qpn_a, h.a_frame_starts[i].psn, h.a_frame_starts[i].cycle, una, GRACE_CYCLES);
        end
        below++;
      end
    end
    return below;
  endfunction

  // ==========================================================================
  // Set-up
  // ==========================================================================
  task automatic make_pair(int unsigned qpn_a, int unsigned qpn_b, bit [2:0] class_id,
                           bit [2:0] pmtu, bit [23:0] psn, bit [4:0] timeout, bit rated);
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    cfg_a = h.pair_config(pmtu, 1'b0, psn, psn ^ 24'h5a_5a5a, 1);
    cfg_b = h.pair_config(pmtu, 1'b0, psn ^ 24'h5a_5a5a, psn, 1);
    cfg_a.class_id = class_id;
    cfg_a.timeout  = timeout;
    cfg_a.sq_log   = 6;
    if (rated) begin
      cfg_a.flags = cfg_a.flags | 8'h20;
      cfg_a.rate  = 16'd1;
    end
    h.connect(qpn_a, qpn_b, cfg_a, cfg_b);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    int unsigned     reads;
    int unsigned     most;
    int unsigned     below;
    int unsigned     checked;
    int unsigned     released;
    bit [23:0]       first_resend;
    bit              seen;
    bit [23:0]       highest;
    longint unsigned nak_cycle;
    longint unsigned gap;
    longint unsigned last;
    longint unsigned widest;
    int unsigned     waited;
    int unsigned     resent_below;

    h.test_name      = "top_release_resend";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_release_resend");
    h.a.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 100);
    h.b.mem.set_latency(150, 150, 40);
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    for (int unsigned f = 0; f < FILLERS; f++) begin
      make_pair(FILLER_A + f, FILLER_B + f, 3'd0, PMTU_1024, 24'(f * 97), FILLER_TIMEOUT, 1'b0);
    end
    make_pair(ACKED_A, ACKED_B, 3'd1, PMTU_1024, ACKED_PSN, TIMEOUT, 1'b0);
    make_pair(NAKED_A, NAKED_B, 3'd1, PMTU_1024, NAKED_PSN, TIMEOUT, 1'b0);
    for (int unsigned r = 0; r < RATED; r++) begin
      make_pair(RATED_A + r, RATED_B + r, 3'd1, PMTU_4096, 24'(r * 1000 + 40), TIMEOUT, 1'b1);
    end
    h.commit_on_answers();

    // B answers the fillers late, so their READs keep them from release
    for (int unsigned f = 0; f < FILLERS; f++) begin
      h.link.b_to_a.delay_match(-1, FILLER_A + f, -1, FILLER_HOLD, 0, 0);
      h.post_transfer(0, FILLER_A + f, FILLER_B + f, WOP_READ, 64, 1);
      for (int unsigned w = 0; w < 3; w++) begin
        h.post_transfer(0, FILLER_A + f, FILLER_B + f, WOP_WRITE, 256, 1);
      end
      h.a.ring_sq(FILLER_A + f);
    end
    repeat (FILL_CYCLES) @(posedge h.clk);

    // released QPs: held ACKs, a lost packet and rate-limited sends
    h.link.b_to_a.delay_match(-1, ACKED_A, -1, ACK_HOLD, 0, 0);
    h.link.b_to_a.delay_match(-1, NAKED_A, -1, ACK_HOLD, 0, 0);
    h.link.a_to_b.drop_match(-1, NAKED_B, int'(NAKED_PSN) + NAKED_LOST, 0);
    for (int unsigned r = 0; r < RATED; r++) begin
      rated_hold[r] = RATED_STEP * r;
      if (rated_hold[r] > 0) begin
        h.link.b_to_a.delay_match(-1, RATED_A + r, -1, rated_hold[r], 0, 0);
      end
    end
    h.meter_log      = 1'b1;
    h.a_frame_starts = {};
    h.post_transfer(0, ACKED_A, ACKED_B, WOP_WRITE, 12 * 1024, 2);
    h.post_transfer(0, ACKED_A, ACKED_B, WOP_SEND, 2 * 1024, 1);
    h.post_transfer(0, NAKED_A, NAKED_B, WOP_WRITE, 8 * 1024, 1);
    h.post_transfer(0, NAKED_A, NAKED_B, WOP_SEND, 1024, 1);
    for (int unsigned r = 0; r < RATED; r++) begin
      h.post_transfer(0, RATED_A + r, RATED_B + r, WOP_WRITE, RATED_BYTES, 1);
    end
    h.a.ring_sq(ACKED_A);
    h.a.ring_sq(NAKED_A);
    for (int unsigned r = 0; r < RATED; r++) begin
      h.a.ring_sq(RATED_A + r);
    end

    h.wait_quiet(1_500_000);
    h.meter_log = 1'b0;

    // ACK in mid-message after the release
    reads = wqe_reads(ACKED_A, most);
    below = check_below_una(ACKED_A, ACKED_PSN, checked);
    $display("top_release_resend: ACKed QP %0d: %0d WQE line reads (at most %0d of one WQE), %0d frames after its first ACK, %0d below una",
             ACKED_A, reads, most, checked, below);
    if (most < 2) begin
      h.fail($sformatf("QP %0d was never released, so the ACK case did not run", ACKED_A));
    end
    // B coalesces its answers into one ACK of the whole work, so a QP that
    // resumes at una has nothing left to send; top_release_una covers an
    // una in the middle of a message.
    if (checked == 0) begin
      $display("top_release_resend: QP %0d sent nothing after its first ACK", ACKED_A);
    end
    if (below != 0) begin
      h.fail($sformatf("QP %0d sent %0d frames below the una it had been told", ACKED_A, below));
    end

    // sequence NAK in mid-message after the release
    reads = wqe_reads(NAKED_A, most);
    below = check_below_una(NAKED_A, NAKED_PSN, checked);
    nak_cycle = 0;
    foreach (h.a_ack_arrivals[i]) begin
      if (h.a_ack_arrivals[i].dqpn == NAKED_A && h.a_ack_arrivals[i].syndrome == 8'h60) begin
        nak_cycle = h.a_ack_arrivals[i].cycle;
        break;
      end
    end
    seen = 1'b0;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn == NAKED_B && nak_cycle != 0 &&
          h.a_frame_starts[i].cycle > nak_cycle) begin
        first_resend = h.a_frame_starts[i].psn;
        seen         = 1'b1;
        break;
      end
    end
    $display("top_release_resend: NAKed QP %0d: %0d WQE line reads (at most %0d of one WQE), NAK at cycle %0d, first frame after it PSN %06x, NAKed PSN %06x, %0d of %0d frames below una",
             NAKED_A, reads, most, nak_cycle, seen ? first_resend : 24'h0,
             NAKED_PSN + 24'(NAKED_LOST), below, checked);
    if (most < 2) begin
      h.fail($sformatf("QP %0d was never released, so the NAK case did not run", NAKED_A));
    end
    if (!seen) begin
      h.fail($sformatf("QP %0d got no sequence NAK or sent nothing after it", NAKED_A));
    end else if (first_resend != NAKED_PSN + 24'(NAKED_LOST)) begin
      h.fail($sformatf("QP %0d resent from PSN %06x after a NAK of PSN %06x", NAKED_A,
                       first_resend, NAKED_PSN + 24'(NAKED_LOST)));
    end
    if (below != 0) begin
      h.fail($sformatf("QP %0d sent %0d frames below the una it had been told", NAKED_A, below));
    end

    // staged packets at the release, resumed without a timeout
    released     = 0;
    waited       = 0;
    resent_below = 0;
    for (int unsigned r = 0; r < RATED; r++) begin
      reads   = wqe_reads(RATED_A + r, most);
      widest  = 0;
      last    = 0;
      highest = 0;
      foreach (h.a_frame_starts[i]) begin
        if (h.a_frame_starts[i].dqpn != RATED_B + r) begin
          continue;
        end
        if (last != 0) begin
          gap = h.a_frame_starts[i].cycle - last;
          if (gap > widest) begin
            widest = gap;
          end
        end
        last = h.a_frame_starts[i].cycle;
      end
      below = check_below_una(RATED_A + r, 24'(r * 1000 + 40), checked);
      if (most >= 2) begin
        released++;
      end
      $display("top_release_resend: rated QP %0d, ACKs held %0d cycles: %s, widest gap between its frames %0d cycles, timeout %0d, %0d frames below una",
               RATED_A + r, rated_hold[r], (most >= 2) ? "released" : "not released", widest,
               TIMEOUT_CYCLES, below);
      if (widest >= TIMEOUT_CYCLES / 2) begin
        waited++;
      end
      if (below != 0) begin
        resent_below++;
      end
    end
    $display("top_release_resend: %0d of %0d rated QPs released, %0d waited half a timeout or more, %0d sent frames below una",
             released, RATED, waited, resent_below);
    if (released == 0) begin
      h.fail("no rated QP was released, so the staged case did not run");
    end
    if (waited != 0) begin
      h.fail($sformatf("%0d rated QPs waited at least half of their timeout of %0d cycles",
                       waited, TIMEOUT_CYCLES));
    end
    if (resent_below != 0) begin
      h.fail($sformatf("%0d rated QPs sent frames below the una they had been told",
                       resent_below));
    end

    h.finish();
  end

endmodule
