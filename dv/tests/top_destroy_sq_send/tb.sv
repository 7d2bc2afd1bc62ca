// ----------------------------------------------------------------------------
// tb.sv
// SQ indices written back by QP_DESTROY of idle QPs
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned MOST_SENDS = 6;
  localparam int unsigned QP_BASE    = 80;
  localparam int unsigned PEER_BASE  = 680;

  // requester segment fields, as byte offsets into the context line
  localparam int unsigned SQ_FETCH_BYTE  = 64 + 8;
  localparam int unsigned SQ_RETIRE_BYTE = 64 + 10;
  localparam int unsigned SQ_SEND_BYTE   = 64 + 20;

  dn_harness h ();

  function automatic int unsigned index_at(int unsigned qpn, int unsigned byte_offset);
    dn_bytes_t bytes;
    bytes = h.a.mem.read_bytes(h.a.QPC_BASE + QPC_BYTES * qpn + byte_offset, 2);
    return {bytes[1], bytes[0]};
  endfunction

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    int unsigned qpn;

    h.test_name      = "top_destroy_sq_send";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);

    // Each QP sends its WQEs, goes idle and is destroyed. Every SQ index in
    // the written-back line is then the producer index.
    for (int unsigned sends = 1; sends <= MOST_SENDS; sends++) begin
      qpn   = QP_BASE + sends;
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(qpn * 32), 24'(qpn), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(qpn), 24'(qpn * 32), 1);
      h.connect(qpn, PEER_BASE + qpn, cfg_a, cfg_b);
      for (int unsigned n = 0; n < sends; n++) begin
        h.post_transfer(0, qpn, PEER_BASE + qpn, WOP_SEND, 100 + 300 * n, 1 + n % 4);
      end
      h.a.ring_sq(qpn);
      h.wait_quiet(100_000);

      h.a.command_ok(h.a.CMD_QP_DESTROY, qpn, 0, 0, 0, 0);
      if (index_at(qpn, SQ_FETCH_BYTE) != sends || index_at(qpn, SQ_RETIRE_BYTE) != sends ||
          index_at(qpn, SQ_SEND_BYTE) != sends) begin
        h.fail($sformatf("QP %0d after %0d SENDs: SQ_FETCH %0d, SQ_RETIRE %0d, SQ_SEND %0d", qpn,
                         sends, index_at(qpn, SQ_FETCH_BYTE), index_at(qpn, SQ_RETIRE_BYTE),
                         index_at(qpn, SQ_SEND_BYTE)));
      end
    end

    h.finish();
  end

endmodule
