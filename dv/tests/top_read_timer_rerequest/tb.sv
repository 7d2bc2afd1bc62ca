// ----------------------------------------------------------------------------
// tb.sv
// READ re-requested by the timer as a QP's first request
// ----------------------------------------------------------------------------
// A QP whose first request is a READ of 4 to 7 packets loses the READ's last
// response. Nothing else is in flight, so the retransmit timer rewinds it and
// the READ is asked again from that response's PSN with the remaining length
// (rule R9). The port checker has seen no SEND or WRITE of the QP, so it must
// take the PSN span of the READ from the QP's path MTU.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned QP_A           = 100;
  localparam int unsigned QP_B           = 700;
  localparam int unsigned MTU_BYTES      = 1024;
  localparam int unsigned TICK_CYCLES    = 64;
  localparam bit [4:0]    TIMEOUT_CODE   = 5'd6;
  localparam int unsigned CNT_RX_DUP     = 7;
  localparam int unsigned CNT_RETRANSMIT = 10;
  localparam int unsigned CNT_TIMEOUT    = 11;

  dn_harness h ();

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    bit [23:0]   first_psn;
    bit [23:0]   last_psn;
    int unsigned packets;
    int unsigned length;
    int unsigned asked_first;
    int unsigned asked_last;
    bit [31:0]   value;

    h.test_name      = "top_read_timer_rerequest";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.open_captures("top_read_timer_rerequest");
    h.a.mem.set_latency(200, 200, 40);
    h.b.mem.set_latency(200, 200, 40);
    h.set_lossy();
    h.a.model.cfg.timer_tick = TICK_CYCLES;
    h.b.model.cfg.timer_tick = TICK_CYCLES;

    // READ length and first PSN, across the wrap in some seeds
    packets   = h.random.range(4, 7);
    length    = (packets - 1) * MTU_BYTES + h.random.range(1, MTU_BYTES);
    first_psn = 24'(h.random.range(24'hff_fff8, 24'hff_ffff) + h.random.range(0, 1) * 24'h1000);
    last_psn  = first_psn + 24'(packets - 1);
    $display("top_read_timer_rerequest: READ of %0d bytes in %0d responses from PSN %06x",
             length, packets, first_psn);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    cfg_a             = h.pair_config(PMTU_1024, 1'b0, first_psn, 24'd40, 1);
    cfg_b             = h.pair_config(PMTU_1024, 1'b0, 24'd40, first_psn, 1);
    cfg_a.slot_budget = 8'd0;
    cfg_a.timeout     = TIMEOUT_CODE;
    h.connect(QP_A, QP_B, cfg_a, cfg_b);

    h.meter_log = 1'b1;
    h.post_transfer(0, QP_A, QP_B, WOP_READ, length, 1);
    h.link.b_to_a.drop_match(OP_READ_RESPONSE_LAST, QP_A, int'(last_psn));
    h.a.ring_sq(QP_A);
    h.wait_quiet(500_000);

    // the last response was lost, and the READ was asked again from it
    if (h.link.b_to_a.rule_hits(0) != 1) begin
      h.fail($sformatf("the link dropped %0d READ responses, the test needs 1",
                       h.link.b_to_a.rule_hits(0)));
    end
    asked_first = 0;
    asked_last  = 0;
    foreach (h.a_frame_starts[i]) begin
      if (h.a_frame_starts[i].dqpn == QP_B && h.a_frame_starts[i].opcode == OP_READ_REQUEST) begin
        asked_first += int'(h.a_frame_starts[i].psn == first_psn);
        asked_last  += int'(h.a_frame_starts[i].psn == last_psn);
      end
    end
    $display("top_read_timer_rerequest: READ requests at PSN %06x %0d, at PSN %06x %0d",
             first_psn, asked_first, last_psn, asked_last);
    if (asked_first != 1 || asked_last != 1) begin
      h.fail($sformatf("READ requested %0d times at its first PSN and %0d at %06x, expected once each",
                       asked_first, asked_last, last_psn));
    end

    // one timeout and its rewind at A, one duplicate READ answered at B
    h.a.read_counter(CNT_TIMEOUT, value);
    $display("top_read_timer_rerequest: A timeouts %0d", value);
    if (value != 1) begin
      h.fail($sformatf("A counted %0d timeouts, expected 1", value));
    end
    h.a.read_counter(CNT_RETRANSMIT, value);
    if (value != 1) begin
      h.fail($sformatf("A counted %0d rewinds, expected 1", value));
    end
    h.b.read_counter(CNT_RX_DUP, value);
    if (value != 1) begin
      h.fail($sformatf("B answered %0d duplicates, expected 1", value));
    end
    h.finish();
  end

endmodule
