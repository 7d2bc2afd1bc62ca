// ----------------------------------------------------------------------------
// tb.sv
// READ and atomic answers of the wrong opcode or length
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned CNT_RX_QP_DROP = 5;

  dn_harness h ();

  task automatic connect_at(int unsigned qpn, bit [23:0] psn);
    h.connect(qpn, qpn + 600, h.pair_config(PMTU_1024, 1'b0, psn, 24'(qpn), 1),
              h.pair_config(PMTU_1024, 1'b0, 24'(qpn), psn, 1));
  endtask

  initial begin
    int unsigned length;
    int unsigned packets;
    int unsigned tail;
    int unsigned cut;
    bit [31:0]   value;
    longint unsigned dropped;

    h.test_name      = "top_read_bad_response";
    h.watchdog_limit = 300_000;
    h.seed_from_simulator();
    h.open_captures("top_read_bad_response");
    h.a.mem.set_latency(200, 20);
    h.b.mem.set_latency(200, 20);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    connect_at(60, 24'd100);
    connect_at(61, 24'd200);
    connect_at(62, 24'd300);
    connect_at(63, 24'd400);
    connect_at(64, 24'hff_ffff);

    // a READ answered with an atomic acknowledge: SEND 100, READ 101, SENDs
    h.post_transfer(0, 60, 660, WOP_SEND, 200, 1);
    h.post_transfer(0, 60, 660, WOP_READ, 512, 1);
    h.post_transfer(0, 60, 660, WOP_SEND, 300, 1);
    h.post_transfer(0, 60, 660, WOP_SEND, 400, 1);
    h.rewrite_b_answer(OP_READ_RESPONSE_ONLY, 60, 24'd101, OP_ATOMIC_ACKNOWLEDGE);

    // a fetch and add answered with an 8-byte READ response
    h.post_transfer(0, 61, 661, WOP_FETCH_ADD, 8, 1);
    h.rewrite_b_answer(OP_ATOMIC_ACKNOWLEDGE, 61, 24'd200, OP_READ_RESPONSE_ONLY);

    // a READ whose last response is 31 to 250 bytes short
    do begin
      length = h.random.range(300, 2600);
      tail   = length % 1024;
    end while (tail != 0 && tail < 251);
    packets = (length + 1023) / 1024;
    tail    = length - (packets - 1) * 1024;
    cut     = h.random.range(31, 250);
    $display("top_read_bad_response: READ of %0d bytes, the last of %0d responses %0d short",
             length, packets, cut);
    h.post_transfer(0, 62, 662, WOP_READ, length, h.random.range(1, 4));
    h.rewrite_b_answer((packets == 1) ? OP_READ_RESPONSE_ONLY : OP_READ_RESPONSE_LAST, 62,
                       24'(300 + packets - 1), (packets == 1) ? OP_READ_RESPONSE_ONLY :
                       OP_READ_RESPONSE_LAST, cut);

    // a READ whose middle response is short
    h.post_transfer(0, 63, 663, WOP_READ, 3000, 2);
    h.rewrite_b_answer(OP_READ_RESPONSE_MIDDLE, 63, 24'd401, OP_READ_RESPONSE_MIDDLE, 100);

    // a READ answered well, across the PSN wrap
    h.post_transfer(0, 64, 664, WOP_READ, 2500, 2);

    for (int unsigned q = 60; q <= 64; q++) begin
      h.a.ring_sq(q);
    end
    h.wait_quiet(150_000);

    // Frames that reach a QP in ERROR are dropped and counted in RX_QP_DROP
    // (specification, section 9.1). One right behind the response that ends
    // its QP may still be taken before the QP's state changes and ignored,
    // so the count lies between zero and the frames the model dropped.
    dropped = 0;
    for (int unsigned q = 60; q <= 64; q++) begin
      dropped += h.a.model.qps[q].dropped_in_error;
    end
    h.a.read_counter(CNT_RX_QP_DROP, value);
    $display("top_read_bad_response: A dropped %0d frames for QPs in ERROR, the model %0d",
             value, dropped);
    if (value > dropped) begin
      h.fail($sformatf("A dropped %0d frames for QPs in ERROR, more than the %0d sent to them",
                       value, dropped));
    end
    h.error_drops[0] = value;
    h.check_counters();
    h.finish();
  end

endmodule
