// ----------------------------------------------------------------------------
// tb.sv
// Retransmit timer held off by a long send
// ----------------------------------------------------------------------------
// A 256 KB WRITE leaves through a MAC limited to 8 bytes a cycle, so it takes
// eight times the retransmit timeout, and B acknowledges only its last
// packet. The timer restarts with every packet sent, so it must never
// expire, and nothing is sent twice.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     LONG_QP_A      = 170;
  localparam int unsigned     LONG_QP_B      = 770;
  localparam longint unsigned WRITE_BYTES    = 262144;
  localparam int unsigned     TICK_CYCLES    = 64;
  localparam bit [4:0]        TIMEOUT_CODE   = 5'd6;
  localparam int unsigned     MAC_MILLIBYTES = 8000;
  localparam int unsigned     CNT_RETRANSMIT = 10;
  localparam int unsigned     CNT_TIMEOUT    = 11;

  dn_harness h ();

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    bit [31:0]       value;
    longint unsigned first_frame;
    longint unsigned last_frame;

    h.test_name      = "top_timer_restart";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.open_captures("top_timer_restart");
    h.a.mem.set_latency(100, 100, 20);
    h.b.mem.set_latency(100, 100, 20);
    h.link.a_to_b.sink.set_backpressure_rate(MAC_MILLIBYTES);

    // short ticks; AckReq and ACKs only at the message end
    h.a.model.cfg.timer_tick   = TICK_CYCLES;
    h.b.model.cfg.timer_tick   = TICK_CYCLES;
    h.a.model.cfg.ack_req_intv = 64;
    h.b.model.cfg.ack_coalesce = 64;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'h12_3400, 24'd5, 1);
    cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'd5, 24'h12_3400, 1);
    cfg_a.timeout = TIMEOUT_CODE;
    h.connect(LONG_QP_A, LONG_QP_B, cfg_a, cfg_b);

    h.meter_log = 1'b1;
    h.post_transfer(0, LONG_QP_A, LONG_QP_B, WOP_WRITE, WRITE_BYTES, 2);
    h.a.ring_sq(LONG_QP_A);
    h.wait_quiet(400_000);

    first_frame = h.a_frame_starts[0].cycle;
    last_frame  = h.a_frame_starts[h.a_frame_starts.size() - 1].cycle;
    $display("top_timer_restart: %0d frames over %0d cycles against a timeout of %0d cycles",
             h.a_frame_starts.size(), last_frame - first_frame,
             TICK_CYCLES << TIMEOUT_CODE);
    if (last_frame - first_frame < 2 * (TICK_CYCLES << TIMEOUT_CODE)) begin
      h.fail($sformatf("the WRITE took %0d cycles, too short to outlast the timeout",
                       last_frame - first_frame));
    end
    h.a.read_counter(CNT_TIMEOUT, value);
    if (value != 0) begin
      h.fail($sformatf("A counted %0d timeouts while the QP was sending", value));
    end
    h.a.read_counter(CNT_RETRANSMIT, value);
    if (value != 0) begin
      h.fail($sformatf("A rewound %0d times without a loss", value));
    end

    h.check_counters();
    h.finish();
  end

endmodule
