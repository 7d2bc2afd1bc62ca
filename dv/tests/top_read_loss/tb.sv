// ----------------------------------------------------------------------------
// tb.sv
// Lost READ responses with one retry to spend
// ----------------------------------------------------------------------------
// Three QPs each lose one READ response on the link: a middle one, the last
// one ahead of a SEND's ACK (an implied NAK), and the first one behind a
// WRITE, the last two across the PSN wrap. With a retry count of 1 each loss
// must cost exactly one rewind, the READ must be asked again from its first
// missing response, and every WQE must complete once, in order.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned LOSSES         = 3;
  localparam int unsigned CNT_RX_DUP     = 7;
  localparam int unsigned CNT_RETRANSMIT = 10;
  localparam int unsigned CNT_TIMEOUT    = 11;

  dn_harness h ();

  function automatic dn_qp_config one_retry(bit [23:0] sq_psn, bit [23:0] epsn);
    dn_qp_config cfg;
    cfg           = h.pair_config(PMTU_1024, 1'b0, sq_psn, epsn, 1);
    cfg.retry_cnt = 3'd1;
    return cfg;
  endfunction

  initial begin
    bit [31:0] value;
    int unsigned dropped;

    h.test_name      = "top_read_loss";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_read_loss");
    h.a.mem.set_latency(200, 200, 40);
    h.b.mem.set_latency(200, 200, 40);
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    h.connect(80, 680, one_retry(24'hff_fffe, 24'd10), one_retry(24'd10, 24'hff_fffe));
    h.connect(81, 681, one_retry(24'd5000, 24'd20), one_retry(24'd20, 24'd5000));
    h.connect(82, 682, one_retry(24'hff_fffe, 24'd30), one_retry(24'd30, 24'hff_fffe));

    // middle response: WRITE ffffffe, READ ffffff to 000002, WRITE 000003
    h.post_transfer(0, 80, 680, WOP_WRITE, 1000, 1);
    h.post_transfer(0, 80, 680, WOP_READ, 4096, 2);
    h.post_transfer(0, 80, 680, WOP_WRITE, 500, 1);
    h.link.b_to_a.drop_match(OP_READ_RESPONSE_MIDDLE, 80, 0);

    // last response before the SEND's ACK: READ 5000 to 5002, SEND 5003
    h.post_transfer(0, 81, 681, WOP_READ, 3072, 1);
    h.post_transfer(0, 81, 681, WOP_SEND, 200, 1);
    h.link.b_to_a.drop_match(OP_READ_RESPONSE_LAST, 81, 5002);

    // first response behind a WRITE: WRITE fffffe, READ ffffff and 000000
    h.post_transfer(0, 82, 682, WOP_WRITE, 800, 1);
    h.post_transfer(0, 82, 682, WOP_READ, 2048, 1);
    h.link.b_to_a.drop_match(OP_READ_RESPONSE_FIRST, 82, 24'hff_ffff);

    h.a.ring_sq(80);
    h.a.ring_sq(81);
    h.a.ring_sq(82);
    h.wait_quiet(1_500_000);

    // one rewind per loss, and no timeout
    dropped = 0;
    for (int unsigned r = 0; r < LOSSES; r++) begin
      dropped += h.link.b_to_a.rule_hits(r);
    end
    if (dropped != LOSSES) begin
      $error("top_read_loss: the link dropped %0d READ responses, the test needs %0d", dropped,
             LOSSES);
    end
    h.a.read_counter(CNT_RETRANSMIT, value);
    $display("top_read_loss: A rewinds %0d", value);
    if (value != LOSSES) begin
      $error("top_read_loss: A rewound %0d times for %0d losses", value, LOSSES);
    end
    h.a.read_counter(CNT_TIMEOUT, value);
    if (value != 0) begin
      $error("top_read_loss: A counted %0d timeouts, expected none", value);
    end
    h.b.read_counter(CNT_RX_DUP, value);
    $display("top_read_loss: B answered %0d duplicates", value);
    for (int unsigned q = 80; q <= 82; q++) begin
      $display("top_read_loss: QP %0d rewinds seen on the wire %0d, resent frames %0d", q,
               h.a.model.qps[q].restarts, h.a.model.qps[q].resent_frames);
    end

    h.finish();
  end

endmodule
