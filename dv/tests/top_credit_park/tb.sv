// ----------------------------------------------------------------------------
// tb.sv
// READ credit returned while its QP is being parked
// ----------------------------------------------------------------------------
// Each QP allows one READ or atomic. A second one is posted at a swept delay
// behind the first, so for some delays the first one's credit comes back
// between the staging step that finds no credit and the park that follows.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned FIRST_DELAY = 340;
  localparam int unsigned LAST_DELAY  = 400;
  localparam int unsigned DELAY_STEP  = 1;
  localparam int unsigned QP_BASE     = 100;
  localparam int unsigned PEER_BASE   = 1000;

  dn_harness h ();

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    int unsigned qpn;
    bit [7:0]    second;
    bit          stuck;

    h.test_name      = "top_credit_park";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // one fresh QP for each delay, with an atomic and then a READ behind
    qpn   = QP_BASE;
    stuck = 1'b0;
    for (int unsigned pass = 0; pass < 2 && !stuck; pass++) begin
      second = pass ? WOP_READ : WOP_FETCH_ADD;
      for (int unsigned delay = FIRST_DELAY; delay <= LAST_DELAY && !stuck;
           delay += DELAY_STEP) begin
        cfg_a             = h.pair_config(PMTU_2048, 1'b0, 24'(qpn * 16), 24'(qpn), 1);
        cfg_b             = h.pair_config(PMTU_2048, 1'b0, 24'(qpn), 24'(qpn * 16), 1);
        cfg_a.sq_log      = 3;
        cfg_a.prefetch    = 4;
        cfg_a.slot_budget = 5;
        cfg_a.max_rd_atom = 1;
        h.connect(qpn, PEER_BASE + qpn, cfg_a, cfg_b);

        h.post_transfer(0, qpn, PEER_BASE + qpn, WOP_SEND, 91, 4);
        h.post_transfer(0, qpn, PEER_BASE + qpn, WOP_FETCH_ADD, 8, 1);
        h.post_transfer(0, qpn, PEER_BASE + qpn, WOP_SEND_IMM, 40, 1, 0, 1'b0, 1'b0);
        h.a.ring_sq(qpn);
        repeat (delay) @(posedge h.clk);
        h.post_transfer(0, qpn, PEER_BASE + qpn, WOP_SEND, 72, 1);
        h.post_transfer(0, qpn, PEER_BASE + qpn, second, 64, 1);
        h.a.ring_sq(qpn);

        h.wait_quiet(20_000);
        $display("top_credit_park: QP %0d, second %s posted %0d cycles later", qpn,
                 pass ? "READ" : "FETCH_ADD", delay);
        stuck = !h.board.idle();
        qpn++;
      end
    end

    h.check_counters();
    h.finish();
  end

endmodule
