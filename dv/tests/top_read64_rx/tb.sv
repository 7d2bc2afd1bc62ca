// ----------------------------------------------------------------------------
// tb.sv
// 64-byte READs over 64 QPs against the receive port
// ----------------------------------------------------------------------------
// The requester must take READ responses as fast as they arrive: A's
// receive port never holds tready low against a beat, and no RX drop counter
// of either engine moves.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     PAIRS        = 64;
  localparam int unsigned     READS        = 16;
  localparam longint unsigned READ_BYTES   = 64;
  localparam int unsigned     QPN_A        = 400;
  localparam int unsigned     QPN_B        = 1400;
  localparam int unsigned     CNT_RX_FIRST = 2;
  localparam int unsigned     CNT_RX_LAST  = 6;

  dn_harness h ();

  dn_model_region  local_buffers[PAIRS];
  dn_model_region  remote_buffers[PAIRS];
  longint unsigned offered_beats = 0;
  longint unsigned stalled_beats = 0;
  longint unsigned first_offer   = 0;
  longint unsigned last_offer    = 0;

  // beats B's responses offer to A, and those A refuses
  always @(posedge h.clk) begin
    if (!h.rst && h.a_rx_tvalid === 1'b1) begin
      if (offered_beats == 0) begin
        first_offer = h.cycle;
      end
      offered_beats++;
      last_offer = h.cycle;
      if (h.a_rx_tready !== 1'b1) begin
        stalled_beats++;
      end
    end
  end

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_send_wqe_t    wqe;
    bit [31:0]       value;
    longint unsigned span;

    h.test_name      = "top_read64_rx";
    h.watchdog_limit = 1_500_000;
    h.seed_from_simulator();
    h.open_captures("top_read64_rx");
    h.a.mem.set_latency(60, 60, 20);
    h.b.mem.set_latency(60, 60, 20);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned i = 0; i < PAIRS; i++) begin
      cfg_a = h.pair_config(PMTU_1024, i % 2, 24'(i * 1000), 24'(i * 3), 1);
      cfg_b = h.pair_config(PMTU_1024, i % 2, 24'(i * 3), 24'(i * 1000), 1);
      cfg_a.class_id = 3'(i % 8);
      h.connect(QPN_A + i, QPN_B + i, cfg_a, cfg_b);
      local_buffers[i]  = h.a.create_region(READS * READ_BYTES);
      remote_buffers[i] = h.b.create_region(READS * READ_BYTES);
      h.fill_region(0, local_buffers[i]);
      h.fill_region(1, remote_buffers[i]);
    end

    // one region per QP and side, so the keys stay cached
    for (int unsigned r = 0; r < READS; r++) begin
      for (int unsigned i = 0; i < PAIRS; i++) begin
        wqe         = '{default: 0};
        wqe.op      = WOP_READ;
        wqe.flags   = 8'h01;
        wqe.num_sge = 1;
        wqe.sge0    = h.sge_of(local_buffers[i], r * READ_BYTES, READ_BYTES);
        wqe.raddr   = remote_buffers[i].base_va + r * READ_BYTES;
        wqe.rkey    = remote_buffers[i].key();
        h.a.post_send(QPN_A + i, wqe);
      end
    end
    for (int unsigned i = 0; i < PAIRS; i++) begin
      h.a.ring_sq(QPN_A + i);
    end
    h.wait_quiet(1_000_000);

    span = last_offer - first_offer + 1;
    $display("top_read64_rx: %0d receive beats offered to A over %0d cycles (%.3f a cycle), %0d refused",
             offered_beats, span, real'(offered_beats) / real'(span), stalled_beats);
    if (stalled_beats != 0) begin
      $error("top_read64_rx: A held tready low against %0d of %0d receive beats", stalled_beats,
             offered_beats);
    end
    if (offered_beats < PAIRS * READS) begin
      $error("top_read64_rx: only %0d receive beats for %0d READs", offered_beats,
             PAIRS * READS);
    end
    for (int side = 0; side < 2; side++) begin
      for (int unsigned n = CNT_RX_FIRST; n <= CNT_RX_LAST; n++) begin
        if (side) begin
          h.b.read_counter(n, value);
        end else begin
          h.a.read_counter(n, value);
        end
        if (value != 0) begin
          $error("top_read64_rx: %s RX drop counter %0d reads %0d", side ? "B" : "A", n, value);
        end
      end
    end

    h.check_counters();
    h.finish();
  end

endmodule
