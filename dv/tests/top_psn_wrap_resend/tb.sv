// ----------------------------------------------------------------------------
// tb.sv
// Retransmissions that run across the PSN wrap
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned NAK_QP_A       = 110;
  localparam int unsigned NAK_QP_B       = 710;
  localparam int unsigned TIMER_QP_A     = 111;
  localparam int unsigned TIMER_QP_B     = 711;
  localparam int unsigned READ_QP_A      = 112;
  localparam int unsigned READ_QP_B      = 712;
  localparam int unsigned TICK_CYCLES    = 64;
  localparam bit [4:0]    TIMEOUT_CODE   = 5'd8;
  localparam int unsigned REWINDS        = 3;
  localparam int unsigned TIMEOUTS       = 1;
  localparam int unsigned TIMER_LOSSES   = 12;
  localparam int unsigned LINK_CYCLES    = 300;
  localparam int unsigned CNT_RETRANSMIT = 10;
  localparam int unsigned CNT_TIMEOUT    = 11;

  dn_harness h ();

  // Whether the frames a QP sent after its first rewind carry PSNs on both
  // sides of the wrap
  function automatic bit resend_wraps(int unsigned dqpn);
    bit        started;
    bit        rewound;
    bit        below_wrap;
    bit        above_wrap;
    bit [23:0] highest;
    started    = 1'b0;
    rewound    = 1'b0;
    below_wrap = 1'b0;
    above_wrap = 1'b0;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn != dqpn) begin
        continue;
      end
      if (started && psn_diff(h.a_frame_starts[i].psn, highest) <= 0) begin
        rewound = 1'b1;
      end
      if (rewound) begin
        below_wrap = below_wrap || h.a_frame_starts[i].psn[23:8] == 16'hffff;
        above_wrap = above_wrap || h.a_frame_starts[i].psn[23:8] == 16'h0000;
      end
      if (!started || psn_diff(h.a_frame_starts[i].psn, highest) > 0) begin
        highest = h.a_frame_starts[i].psn;
      end
      started = 1'b1;
    end
    return below_wrap && above_wrap;
  endfunction

  function automatic dn_qp_config wrap_config(bit [23:0] sq_psn, bit [23:0] epsn);
    dn_qp_config cfg;
    cfg         = h.pair_config(PMTU_1024, 1'b0, sq_psn, epsn, 1);
    cfg.timeout = TIMEOUT_CODE;
    return cfg;
  endfunction

  initial begin
    bit [31:0]   value;
    int unsigned hits;

    h.test_name      = "top_psn_wrap_resend";
    h.watchdog_limit = 1_500_000;
    h.seed_from_simulator();
    h.open_captures("top_psn_wrap_resend");
    h.a.mem.set_latency(100, 100, 30);
    h.b.mem.set_latency(100, 100, 30);
    h.set_lossy();
    h.link.set_latency(LINK_CYCLES);
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    h.connect(NAK_QP_A, NAK_QP_B, wrap_config(24'hff_fff8, 24'd3), wrap_config(24'd3, 24'hff_fff8));
    h.connect(TIMER_QP_A, TIMER_QP_B, wrap_config(24'hff_fff6, 24'd7),
              wrap_config(24'd7, 24'hff_fff6));
    h.connect(READ_QP_A, READ_QP_B, wrap_config(24'hff_fffa, 24'd9),
              wrap_config(24'd9, 24'hff_fffa));

    h.commit_on_answers();

    // WRITE ff_fff8 to 00_0007 losing ff_ffff: the sequence NAK rewinds it
    // to ff_ffff, and the frames sent after the loss are resent across the wrap
    h.post_transfer(0, NAK_QP_A, NAK_QP_B, WOP_WRITE, 16 * 1024, 2);
    h.post_transfer(0, NAK_QP_A, NAK_QP_B, WOP_SEND, 300, 1);
    h.link.a_to_b.drop_match(-1, NAK_QP_B, 24'hff_ffff);

    // SEND ff_fff6 to 00_0009 losing everything from ff_fffe, so no later
    // packet draws a NAK and the timer resends from ff_fffe across the wrap
    h.post_transfer(0, TIMER_QP_A, TIMER_QP_B, WOP_SEND, 20 * 1024, 3);
    for (int unsigned p = 0; p < TIMER_LOSSES; p++) begin
      h.link.a_to_b.drop_match(-1, TIMER_QP_B, int'(24'hff_fffe + 24'(p)));
    end

    // READ ff_fffa to 00_0001 losing its response at ff_fffe, so the READ
    // is asked again from its middle, across the wrap
    h.post_transfer(0, READ_QP_A, READ_QP_B, WOP_READ, 8 * 1024, 2);
    h.post_transfer(0, READ_QP_A, READ_QP_B, WOP_WRITE, 2000, 1);
    h.link.b_to_a.drop_match(OP_READ_RESPONSE_MIDDLE, READ_QP_A, 24'hff_fffe);

    h.meter_log = 1'b1;
    h.a.ring_sq(NAK_QP_A);
    h.a.ring_sq(TIMER_QP_A);
    h.a.ring_sq(READ_QP_A);
    h.wait_quiet(400_000);

    // every planned loss happened, each cost one rewind
    hits = 0;
    for (int unsigned r = 0; r <= TIMER_LOSSES; r++) begin
      hits += h.link.a_to_b.rule_hits(r);
    end
    hits += h.link.b_to_a.rule_hits(0);
    if (hits != TIMER_LOSSES + 2) begin
      $error("top_psn_wrap_resend: the link dropped %0d planned frames, the test needs %0d", hits,
             TIMER_LOSSES + 2);
    end
    h.a.read_counter(CNT_RETRANSMIT, value);
    $display("top_psn_wrap_resend: A rewinds %0d", value);
    if (value != REWINDS) begin
      $error("top_psn_wrap_resend: A rewound %0d times, expected %0d", value, REWINDS);
    end
    h.a.read_counter(CNT_TIMEOUT, value);
    $display("top_psn_wrap_resend: A timeouts %0d", value);
    if (value != TIMEOUTS) begin
      $error("top_psn_wrap_resend: A counted %0d timeouts, expected %0d", value, TIMEOUTS);
    end
    foreach (h.a.model.qps[q]) begin
      $display("top_psn_wrap_resend: QP %0d rewinds on the wire %0d, resent frames %0d", q,
               h.a.model.qps[q].restarts, h.a.model.qps[q].resent_frames);
      if (h.a.model.qps[q].restarts != 1) begin
        $error("top_psn_wrap_resend: QP %0d rewound %0d times for one loss", q,
               h.a.model.qps[q].restarts);
      end
      if (!resend_wraps(h.a.model.qps[q].cfg.dqpn)) begin
        $error("top_psn_wrap_resend: QP %0d did not resend across the wrap", q);
      end
    end

    h.finish();
  end

endmodule
