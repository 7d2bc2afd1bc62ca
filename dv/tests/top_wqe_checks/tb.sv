// ----------------------------------------------------------------------------
// tb.sv
// Local WQE checks before the first packet
// ----------------------------------------------------------------------------
// Each failing WQE sits on its own QP with a WRITE behind it. Nothing of the
// failing WQE may leave A, it completes once with the status of
// specification, section 9.2, and the WRITE is flushed. The lkey cases fail
// on an SGE that the WQE's first packet does not gather, or on the local
// buffer of a READ or atomic. The last QP sends a WRITE whose second packet
// gathers four SGE pieces, two of them crossing a page, and succeeds.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned QP_A             = 200;
  localparam int unsigned QP_B             = 800;
  localparam bit [7:0]    LOCAL_QP_OP      = 8'd2;
  localparam bit [7:0]    LOCAL_PROTECTION = 8'd3;
  localparam bit [7:0]    NO_LOCAL_WRITE   = 8'h8e;
  localparam bit [15:0]   OTHER_PD         = 16'd2;
  localparam int unsigned KEY_CASES        = 8;
  localparam int unsigned OP_CASES         = 2;
  localparam int unsigned SGE_CASES        = 4;
  localparam int unsigned GATHER_QP        = KEY_CASES + OP_CASES + SGE_CASES;
  localparam bit [7:0]    BAD_OPS[OP_CASES] = '{8'h33, 8'h80};
  localparam bit [7:0]    SGE_COUNTS[SGE_CASES] = '{5, 9, 8'h21, 8'hff};

  dn_harness h ();

  dn_model_region remote[GATHER_QP + 1];

  function automatic dn_send_wqe_t read_wqe(int unsigned c, dn_sge_t sge);
    dn_send_wqe_t wqe;
    wqe         = '{default: 0};
    wqe.op      = WOP_READ;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = sge;
    wqe.raddr   = remote[c].base_va;
    wqe.rkey    = remote[c].key();
    return wqe;
  endfunction

  function automatic dn_send_wqe_t write_wqe(int unsigned c, dn_model_region source,
                                             int unsigned length);
    dn_send_wqe_t wqe;
    wqe         = '{default: 0};
    wqe.op      = WOP_WRITE;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(source, 0, length);
    wqe.raddr   = remote[c].base_va;
    wqe.rkey    = remote[c].key();
    return wqe;
  endfunction

  // The failing WQE, a WRITE behind it, and the model told of the failure
  // before the engine's doorbell, so no frame of either is expected.
  task automatic post_failing(int unsigned c, dn_send_wqe_t wqe, bit [7:0] status);
    dn_model_region source;
    source = h.a.create_region(100);
    h.fill_region(0, source);
    h.a.post_send(QP_A + c, wqe);
    h.a.post_send(QP_A + c, write_wqe(c, source, 100));
    h.a.model.doorbell_sq(QP_A + c, h.a.rings[QP_A + c].sq_producer);
    h.a.model.fail_next_send(QP_A + c, status);
  endtask

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region buffer;
    dn_model_region pieces[4];
    dn_send_wqe_t   wqe;
    int unsigned    offsets[4];
    int unsigned    lengths[4];
    int unsigned    total;

    h.test_name      = "top_wqe_checks";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.open_captures("top_wqe_checks");
    h.a.mem.set_latency(100, 300, 50);
    h.b.mem.set_latency(100, 300, 50);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    for (int unsigned c = 0; c <= GATHER_QP; c++) begin
      cfg_a = h.pair_config((c == GATHER_QP) ? PMTU_4096 : PMTU_1024, 1'b0, 24'(c * 900 + 7),
                            24'(c * 40), 1);
      cfg_b = h.pair_config((c == GATHER_QP) ? PMTU_4096 : PMTU_1024, 1'b0, 24'(c * 40),
                            24'(c * 900 + 7), 1);
      h.connect(QP_A + c, QP_B + c, cfg_a, cfg_b);
      remote[c] = h.b.create_region(12288);
      h.fill_region(1, remote[c]);
    end

    // lkey checks: the local buffer of an atomic or READ without local
    // write, in another PD, or running 4 bytes past the region's end
    buffer = h.a.create_region(64, 0, 1'b0, 1'b1, NO_LOCAL_WRITE);
    post_failing(0, h.fetch_add_wqe(buffer, 0, remote[0].base_va + 8, remote[0].key(), 64'd5),
                 LOCAL_PROTECTION);
    buffer = h.a.create_region(3000, 0, 1'b0, 1'b1, NO_LOCAL_WRITE);
    post_failing(1, read_wqe(1, h.sge_of(buffer, 0, 3000)), LOCAL_PROTECTION);
    buffer = h.a.create_region(64, 0, 1'b0, 1'b1, 8'h8f, OTHER_PD);
    post_failing(2, h.fetch_add_wqe(buffer, 0, remote[2].base_va + 8, remote[2].key(), 64'd5),
                 LOCAL_PROTECTION);
    buffer = h.a.create_region(3000, 0, 1'b0, 1'b1, 8'h8f, OTHER_PD);
    post_failing(3, read_wqe(3, h.sge_of(buffer, 0, 3000)), LOCAL_PROTECTION);
    buffer = h.a.create_region(12);
    h.fill_region(0, buffer);
    post_failing(4, h.fetch_add_wqe(buffer, 1, remote[4].base_va + 8, remote[4].key(), 64'd5),
                 LOCAL_PROTECTION);
    buffer = h.a.create_region(2996);
    post_failing(5, read_wqe(5, h.sge_of(buffer, 0, 3000)), LOCAL_PROTECTION);

    // a SEND of 2,548 bytes whose second SGE has a wrong key tag
    buffer = h.a.create_region(2548);
    h.fill_region(0, buffer);
    wqe         = '{default: 0};
    wqe.op      = WOP_SEND;
    wqe.flags   = 8'h01;
    wqe.num_sge = 2;
    wqe.sge0    = h.sge_of(buffer, 0, 2048);
    wqe.sge1    = h.sge_of(buffer, 2048, 500);
    wqe.sge1.lkey[7:0] = ~wqe.sge1.lkey[7:0];
    post_failing(6, wqe, LOCAL_PROTECTION);

    // a WRITE of 5,000 bytes whose one SGE ends 4 bytes past its region
    buffer = h.a.create_region(4996);
    h.fill_region(0, buffer);
    wqe              = write_wqe(7, buffer, 4996);
    wqe.sge0.length  = 5000;
    post_failing(7, wqe, LOCAL_PROTECTION);

    // unknown OPs whose low four bits name a WRITE with immediate and a SEND
    for (int unsigned n = 0; n < OP_CASES; n++) begin
      buffer = h.a.create_region(200);
      h.fill_region(0, buffer);
      wqe    = write_wqe(KEY_CASES + n, buffer, 200);
      wqe.op = BAD_OPS[n];
      post_failing(KEY_CASES + n, wqe, LOCAL_QP_OP);
    end

    // WRITEs with more than four SGEs
    for (int unsigned n = 0; n < SGE_CASES; n++) begin
      buffer = h.a.create_region(200);
      h.fill_region(0, buffer);
      wqe         = write_wqe(KEY_CASES + OP_CASES + n, buffer, 200);
      wqe.num_sge = SGE_COUNTS[n];
      post_failing(KEY_CASES + OP_CASES + n, wqe, LOCAL_QP_OP);
    end

    // The CQE carries only the low four bits of an unknown OP, so the
    // opcode of those two CQEs is not compared.
    for (int unsigned n = 0; n < OP_CASES; n++) begin
      foreach (h.a.model.qps[QP_A + KEY_CASES + n].expected_send_cqes[i]) begin
        if (h.a.model.qps[QP_A + KEY_CASES + n].expected_send_cqes[i].opcode == BAD_OPS[n]) begin
          h.a.model.qps[QP_A + KEY_CASES + n].expected_send_cqes[i].opcode_free = 1'b1;
        end
      end
    end

    // a WRITE whose second 4,096-byte packet gathers four pieces
    offsets = '{32'h378, 32'h419, 32'h1e7, 32'h32e};
    lengths = '{4241, 3518, 319, 1002};
    total   = 0;
    wqe     = '{default: 0};
    for (int unsigned s = 0; s < 4; s++) begin
      pieces[s] = h.a.create_region(lengths[s], offsets[s]);
      h.fill_region(0, pieces[s]);
      total += lengths[s];
    end
    wqe.op      = WOP_WRITE;
    wqe.flags   = 8'h01;
    wqe.num_sge = 4;
    wqe.sge0    = h.sge_of(pieces[0], 0, lengths[0]);
    wqe.sge1    = h.sge_of(pieces[1], 0, lengths[1]);
    wqe.sge2    = h.sge_of(pieces[2], 0, lengths[2]);
    wqe.sge3    = h.sge_of(pieces[3], 0, lengths[3]);
    wqe.raddr   = remote[GATHER_QP].base_va;
    wqe.rkey    = remote[GATHER_QP].key();
    h.a.post_send(QP_A + GATHER_QP, wqe);

    $display("top_wqe_checks: %0d QPs posted", GATHER_QP + 1);
    for (int unsigned c = 0; c <= GATHER_QP; c++) begin
      h.a.ring_sq(QP_A + c);
    end
    h.wait_quiet(200_000);
    $display("top_wqe_checks: quiet");
    h.finish();
  end

endmodule
