// ----------------------------------------------------------------------------
// tb.sv
// Cold receive QP at line rate beside READ responses
// ----------------------------------------------------------------------------
// A sends 4 KB SENDs at line rate to a QP on B whose context, receive WQEs,
// keys and translations are all cold, while B's other QPs read from A and
// write to A, so READ responses and ACKs share B's receive port with the
// SENDs. B may drop the cold QP's requests before commit, and A then sends
// them again, so the model commits that QP's requests only as B's ACKs and
// NAKs show them committed.
//
// Latency bound. Response packets have their own RX cells and the receive
// stream never waits on one QP's condition, so a READ on B is slowed only by
// sharing the link from A, where the response class gets at least its
// RESP_SHARE of 128/256 while it has packets, and B's host write port. Each
// READ under load must therefore complete within twice the slowest idle READ,
// plus 2,000 cycles for one 4 KB frame ahead of it on each port and the host
// write queue. A receive path held up by the cold QP would cost a retransmit
// timeout of the READ's responses, tens of thousands of cycles.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     COLD_A        = 140;
  localparam int unsigned     COLD_B        = 740;
  localparam int unsigned     READER_A      = 141;
  localparam int unsigned     READER_B      = 741;
  localparam int unsigned     WRITER_A      = 142;
  localparam int unsigned     WRITER_B      = 742;
  localparam int unsigned     READER_CQ     = 5;
  localparam int unsigned     COLD_SENDS    = 192;
  localparam int unsigned     READS         = 8;
  localparam int unsigned     WRITES        = 24;
  localparam longint unsigned READ_BYTES    = 8192;
  localparam longint unsigned SEND_BYTES    = 4096;
  localparam int unsigned     TICK_CYCLES   = 64;
  localparam bit [4:0]        TIMEOUT_CODE  = 5'd8;
  localparam int unsigned     SLACK_CYCLES  = 2000;
  localparam int unsigned     CNT_PARK_DROP = 6;
  localparam int unsigned     CNT_SEQ_NAK   = 8;

  dn_harness h ();

  int unsigned reads_done = 0;

  // One READ on B's reader, from the doorbell to its CQE found on READER_CQ.
  task automatic timed_read(output longint unsigned latency);
    longint unsigned start;
    longint unsigned base;
    int unsigned     index;
    h.post_transfer(1, READER_B, READER_A, WOP_READ, READ_BYTES, 1);
    index = reads_done;
    base  = h.b.cqs[READER_CQ].base + CQE_BYTES * index;
    start = h.cycle;
    h.b.ring_sq(READER_B);
    while (h.b.mem.peek(base + 63) < 8'h80) begin
      @(posedge h.clk);
      if (h.cycle - start > 200_000) begin
        h.board.mismatch($sformatf("READ %0d on QP %0d did not complete in 200000 cycles",
                                   index, READER_B));
        break;
      end
    end
    latency = h.cycle - start;
    reads_done++;
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    longint unsigned latency;
    longint unsigned idle_worst;
    longint unsigned loaded_worst;
    longint unsigned bound;
    longint unsigned cold_start;
    longint unsigned cold_frames;
    bit [31:0]       value;

    h.test_name      = "top_rx_cold_qp";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_rx_cold_qp");
    h.a.mem.set_latency(150, 150, 30);
    h.b.mem.set_latency(150, 300, 60);
    h.set_lossy();
    h.a.model.cfg.timer_tick = TICK_CYCLES;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    h.b.create_cq(READER_CQ, 10);

    cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'hff_ff80, 24'd17, 1);
    cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'd17, 24'hff_ff80, 1);
    cfg_a.timeout     = TIMEOUT_CODE;
    cfg_a.slot_budget = 32;
    cfg_a.prefetch    = 15;
    h.connect(COLD_A, COLD_B, cfg_a, cfg_b);
    h.b.model.qps[COLD_B].commit_on_ack = 1'b1;

    cfg_a = h.pair_config(PMTU_2048, 1'b1, 24'd500, 24'd600, 1);
    cfg_b = h.pair_config(PMTU_2048, 1'b1, 24'd600, 24'd500, 1);
    cfg_b.scqn     = 10'(READER_CQ);
    cfg_b.class_id = 3'd2;
    h.connect(READER_A, READER_B, cfg_a, cfg_b);

    cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'd900, 24'd1000, 1);
    cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'd1000, 24'd900, 1);
    cfg_b.class_id = 3'd3;
    h.connect(WRITER_A, WRITER_B, cfg_a, cfg_b);

    // idle READ latency
    idle_worst = 0;
    for (int unsigned r = 0; r < READS; r++) begin
      timed_read(latency);
      if (latency > idle_worst) begin
        idle_worst = latency;
      end
    end
    h.wait_quiet(200_000);
    $display("top_rx_cold_qp: idle READ latency at most %0d cycles", idle_worst);

    // cold SENDs, each with its own fresh buffers and keys on B
    for (int unsigned n = 0; n < COLD_SENDS; n++) begin
      h.post_transfer(0, COLD_A, COLD_B, WOP_SEND, SEND_BYTES, 1);
    end
    for (int unsigned n = 0; n < WRITES; n++) begin
      h.post_transfer(1, WRITER_B, WRITER_A, WOP_WRITE, 16384, 2);
    end
    cold_frames = h.link.a_to_b.frames_in;
    cold_start  = h.cycle;
    h.b.ring_sq(WRITER_B);
    h.a.ring_sq(COLD_A);

    // READs while the cold QP's SENDs arrive
    bound        = 2 * idle_worst + SLACK_CYCLES;
    loaded_worst = 0;
    for (int unsigned r = 0; r < READS; r++) begin
      timed_read(latency);
      $display("top_rx_cold_qp: READ %0d under load took %0d cycles", r, latency);
      if (latency > loaded_worst) begin
        loaded_worst = latency;
      end
      if (latency > bound) begin
        h.board.mismatch($sformatf("READ %0d beside the cold QP took %0d cycles, the bound is %0d (idle worst %0d)",
                                   r, latency, bound, idle_worst));
      end
    end
    $display("top_rx_cold_qp: READs under load at most %0d cycles, bound %0d, %0d frames from A in %0d cycles",
             loaded_worst, bound, h.link.a_to_b.frames_in - cold_frames, h.cycle - cold_start);

    // the cold QP's data arrives whole, retransmitted or not
    h.wait_quiet(2_000_000);
    h.b.read_counter(CNT_PARK_DROP, value);
    $display("top_rx_cold_qp: B dropped %0d requests for RX room", value);
    h.b.read_counter(CNT_SEQ_NAK, value);
    $display("top_rx_cold_qp: B sent %0d sequence NAKs, the cold QP was resent %0d frames",
             value, h.a.model.qps[COLD_A].resent_frames);
    h.finish();
  end

endmodule
