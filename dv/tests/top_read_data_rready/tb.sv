// ----------------------------------------------------------------------------
// tb.sv
// Read data channel beside streaming WRITEs and READ responses
// ----------------------------------------------------------------------------
// Eight QPs of A stream 64 KB WRITEs while four QPs of B keep 16 READs of
// 16 KB each posted to A, all from the start. Both hosts answer after 100 to
// 300 cycles and interleave the beats of different IDs. Each engine must hold
// m_axi_rready high in every cycle after initialization in which its read
// error notices have room.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     WRITERS      = 8;
  localparam int unsigned     WRITES       = 2;
  localparam longint unsigned WRITE_BYTES  = 65536;
  localparam int unsigned     READERS      = 4;
  localparam int unsigned     READS        = 16;
  localparam longint unsigned READ_BYTES   = 16384;
  localparam int unsigned     WRITER_QP_A  = 300;
  localparam int unsigned     WRITER_QP_B  = 900;
  localparam int unsigned     READER_QP_A  = 400;
  localparam int unsigned     READER_QP_B  = 1000;

  dn_harness h ();

  bit              watching       = 1'b0;
  longint unsigned held_cycles[2] = '{0, 0};
  longint unsigned first_held[2]  = '{0, 0};
  longint unsigned watched_cycles = 0;

  // rready low while the engine's read error notices have room
  always @(posedge h.clk) begin
    if (watching) begin
      watched_cycles++;
      if (h.a.rnic.u_dma.enable === 1'b1 && h.a.rnic.u_dma.rd_accept_room === 1'b1 &&
          h.a.axi_rready !== 1'b1) begin
        if (held_cycles[0] == 0) first_held[0] = h.cycle;
        held_cycles[0]++;
      end
      if (h.b.rnic.u_dma.enable === 1'b1 && h.b.rnic.u_dma.rd_accept_room === 1'b1 &&
          h.b.axi_rready !== 1'b1) begin
        if (held_cycles[1] == 0) first_held[1] = h.cycle;
        held_cycles[1]++;
      end
    end
  end

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;

    h.test_name      = "top_read_data_rready";
    h.watchdog_limit = 1_000_000;
    h.seed_from_simulator();
    h.a.mem.set_latency(100, 100, 200);
    h.b.mem.set_latency(100, 100, 200);
    h.a.mem.set_ordering(1'b1, 1'b1);
    h.b.mem.set_ordering(1'b1, 1'b1);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned q = 0; q < WRITERS; q++) begin
      cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'(q * 5000 + 11), 24'(q * 17), 1);
      cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'(q * 17), 24'(q * 5000 + 11), 1);
      cfg_a.class_id = 3'(q);
      h.connect(WRITER_QP_A + q, WRITER_QP_B + q, cfg_a, cfg_b);
    end
    for (int unsigned q = 0; q < READERS; q++) begin
      cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'(q * 29), 24'(q * 7000 + 3), 1);
      cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'(q * 7000 + 3), 24'(q * 29), 1);
      h.connect(READER_QP_A + q, READER_QP_B + q, cfg_a, cfg_b);
    end

    for (int unsigned q = 0; q < WRITERS; q++) begin
      for (int unsigned w = 0; w < WRITES; w++) begin
        h.post_transfer(0, WRITER_QP_A + q, WRITER_QP_B + q, WOP_WRITE, WRITE_BYTES, 1);
      end
    end
    for (int unsigned q = 0; q < READERS; q++) begin
      for (int unsigned r = 0; r < READS; r++) begin
        h.post_transfer(1, READER_QP_B + q, READER_QP_A + q, WOP_READ, READ_BYTES, 1);
      end
    end

    watching = 1'b1;
    fork
      for (int unsigned q = 0; q < WRITERS; q++) h.a.ring_sq(WRITER_QP_A + q);
      for (int unsigned q = 0; q < READERS; q++) h.b.ring_sq(READER_QP_B + q);
    join
    h.wait_quiet(600_000);
    watching = 1'b0;

    $display("top_read_data_rready: %0d cycles watched, rready held low for %0d cycles on A (first at %0d) and %0d on B (first at %0d)",
             watched_cycles, held_cycles[0], first_held[0], held_cycles[1], first_held[1]);
    if (held_cycles[0] != 0 || held_cycles[1] != 0) begin
      h.fail("m_axi_rready fell with room for every read error notice");
    end
    h.finish();
  end

endmodule
