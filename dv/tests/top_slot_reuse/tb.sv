// ----------------------------------------------------------------------------
// tb.sv
// WQEs of several QPs after a first round has freed its slots
// ----------------------------------------------------------------------------
// Four QPs each send one small WRITE, and once all of them have completed
// each posts six more. The slots the first round used are free again for
// the second, which must still send every QP's own WQEs in post order.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     QPS          = 4;
  localparam int unsigned     PER_QP       = 6;
  localparam int unsigned     QP_A         = 150;
  localparam int unsigned     QP_B         = 750;
  localparam longint unsigned WRITE_BYTES  = 64;

  dn_harness h ();

  dn_model_region source[QPS];
  dn_model_region target[QPS];

  function automatic dn_send_wqe_t write_of(int unsigned q, int unsigned slot);
    dn_send_wqe_t wqe;
    wqe         = '{default: 0};
    wqe.op      = WOP_WRITE;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(source[q], WRITE_BYTES * slot, WRITE_BYTES);
    wqe.raddr   = target[q].base_va + WRITE_BYTES * slot;
    wqe.rkey    = target[q].key();
    return wqe;
  endfunction

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;

    h.test_name      = "top_slot_reuse";
    h.watchdog_limit = 600_000;
    h.seed_from_simulator();
    h.open_captures("top_slot_reuse");
    h.a.mem.set_latency(100, 100, 0);
    h.b.mem.set_latency(300, 100, 0);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    for (int unsigned q = 0; q < QPS; q++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(q * 9000 + 7), 24'(q * 17), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(q * 17), 24'(q * 9000 + 7), 1);
      h.connect(QP_A + q, QP_B + q, cfg_a, cfg_b);
      source[q] = h.a.create_region(WRITE_BYTES * (PER_QP + 1));
      target[q] = h.b.create_region(WRITE_BYTES * (PER_QP + 1));
      h.fill_region(0, source[q]);
    end

    // first round, one WRITE a QP, all completed
    for (int unsigned q = 0; q < QPS; q++) begin
      h.a.post_send(QP_A + q, write_of(q, 0));
      h.a.ring_sq(QP_A + q);
    end
    h.wait_quiet(100_000);

    // second round on the freed slots
    for (int unsigned k = 1; k <= PER_QP; k++) begin
      for (int unsigned q = 0; q < QPS; q++) begin
        h.a.post_send(QP_A + q, write_of(q, k));
      end
    end
    for (int unsigned q = 0; q < QPS; q++) begin
      h.a.ring_sq(QP_A + q);
    end
    h.wait_quiet(200_000);

    h.check_counters();
    h.finish();
  end

endmodule
