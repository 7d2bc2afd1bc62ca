// ----------------------------------------------------------------------------
// tb.sv
// Source key invalidated while a long WQE is in flight
// ----------------------------------------------------------------------------
// One QP posts a SEND and another a WRITE of 200,000 bytes from one region,
// each with a SEND of 100 bytes behind it. Once A's first frame has left,
// A's MAC holds tready low for 3,000 cycles, in which both source regions
// get their MPT valid bit cleared and KEY_INVALIDATE. The packets checked
// before the command may still leave, and a later packet's check fails
// (specification, section 10.5). Each long WQE must then complete exactly
// once with status 3, the SEND behind it be flushed once, and A write one
// QP error event with syndrome 3 for each QP. The model follows every
// frame A sends and is told of the failure once A has stopped sending.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned QP_A             = 280;
  localparam int unsigned QP_B             = 880;
  localparam int unsigned CASES            = 2;
  localparam int unsigned MESSAGE_BYTES    = 200_000;
  localparam int unsigned TAIL_BYTES       = 100;
  localparam int unsigned HOLD_CYCLES      = 3000;
  localparam int unsigned QUIET_CYCLES     = 4000;
  localparam int unsigned SEND_CYCLES      = 200_000;
  localparam bit [3:0]    KEY_INVALIDATE   = 4'd4;
  localparam int unsigned ACCESS_BYTE      = 17;
  localparam bit [7:0]    LOCAL_PROTECTION = 8'd3;
  localparam bit [7:0]    EVENT_QP_ERROR   = 8'd2;
  localparam bit [7:0]    OPS[CASES]       = '{WOP_SEND, WOP_WRITE};

  dn_harness h ();

  function automatic string op_name(bit [7:0] op);
    return (op == WOP_SEND) ? "SEND" : "WRITE";
  endfunction

  function automatic int unsigned frames_of(int unsigned c);
    int unsigned frames;
    frames = 0;
    for (int i = 0; i < h.a_frame_starts.size(); i++) begin
      if (h.a_frame_starts[i].dqpn == 24'(QP_B + c)) begin
        frames++;
      end
    end
    return frames;
  endfunction

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  tail;
    dn_send_wqe_t    wqe;
    dn_bytes_t       entry_bytes;
    dn_cqe_t         cqes[$];
    bit [127:0]      entry;
    bit [7:0]        syndrome[int unsigned];
    bit [7:0]        status;
    bit [31:0]       lkey;
    longint unsigned hold_start;
    longint unsigned frames_seen;
    longint unsigned last_change;
    int unsigned     completions[2];
    string           statuses[2];
    int unsigned     delays[CASES];

    h.test_name      = "top_key_invalidate_mid_wqe";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_key_invalidate_mid_wqe");
    h.a.mem.set_latency(100, 300, 50);
    h.b.mem.set_latency(100, 300, 50);
    h.meter_log = 1'b1;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    h.board.keep_cqes = 1'b1;
    for (int unsigned c = 0; c < CASES; c++) begin
      cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'(c * 9000 + 17), 24'(c * 90 + 4), 1);
      cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'(c * 90 + 4), 24'(c * 9000 + 17), 1);
      h.connect(QP_A + c, QP_B + c, cfg_a, cfg_b);
    end

    // the long WQE with its receive WQE on B, then the SEND behind it
    for (int unsigned c = 0; c < CASES; c++) begin
      h.post_transfer(0, QP_A + c, QP_B + c, OPS[c], MESSAGE_BYTES, 1);
      tail = h.a.create_region(TAIL_BYTES);
      h.fill_region(0, tail);
      wqe         = '{default: 0};
      wqe.op      = WOP_SEND;
      wqe.flags   = 8'h01;
      wqe.num_sge = 1;
      wqe.sge0    = h.sge_of(tail, 0, TAIL_BYTES);
      h.a.post_send(QP_A + c, wqe);
    end
    for (int unsigned c = 0; c < CASES; c++) begin
      h.a.ring_sq(QP_A + c);
    end

    // First frame out, then the MAC holds while both keys are invalidated,
    // the first early in the hold and the second once more is staged.
    delays = '{h.random.range(0, 1200), h.random.range(1300, 2500)};
    h.link.a_to_b.sink.wait_frames(1);
    h.link.a_to_b.sink.set_backpressure_random(0);
    hold_start = h.cycle;
    $display("top_key_invalidate_mid_wqe: MAC held from cycle %0d", hold_start);
    for (int unsigned c = 0; c < CASES; c++) begin
      while (h.cycle - hold_start < delays[c]) begin
        @(posedge h.clk);
      end
      lkey        = h.a.model.qps[QP_A + c].sq[0].sge0.lkey;
      entry_bytes = h.a.mem.read_bytes(h.a.MPT_BASE + MPT_BYTES * lkey[31:8], MPT_BYTES);
      entry_bytes[ACCESS_BYTE][ACC_VALID] = 1'b0;
      h.a.mem.write_bytes(h.a.MPT_BASE + MPT_BYTES * lkey[31:8], entry_bytes);
      h.a.command(KEY_INVALIDATE, 32'(lkey[31:8]), 0, 0, 0, 0, status);
      $display("top_key_invalidate_mid_wqe: KEY_INVALIDATE of key %08x (QP %0d) done at cycle %0d, %0d frames of the QP out",
               lkey, QP_A + c, h.cycle, frames_of(c));
      if (status != 0) begin
        h.fail($sformatf("KEY_INVALIDATE of key index %0d ended with status %0d", lkey[31:8],
                         status));
      end
    end
    if (h.cycle - hold_start > HOLD_CYCLES) begin
      h.fail($sformatf("the key invalidations took %0d cycles, longer than the MAC hold of %0d",
                       h.cycle - hold_start, HOLD_CYCLES));
    end
    while (h.cycle - hold_start < HOLD_CYCLES) begin
      @(posedge h.clk);
    end
    h.link.a_to_b.sink.set_backpressure_none();

    // A sends what it staged, then stops
    frames_seen = h.link.a_to_b.sink.frame_count;
    last_change = h.cycle;
    while (h.cycle - last_change < QUIET_CYCLES) begin
      @(posedge h.clk);
      if (h.link.a_to_b.sink.frame_count != frames_seen) begin
        frames_seen = h.link.a_to_b.sink.frame_count;
        last_change = h.cycle;
      end
      if (h.cycle - hold_start > SEND_CYCLES) begin
        h.fail($sformatf("A still sends %0d cycles after the keys were invalidated",
                         SEND_CYCLES));
        break;
      end
    end
    for (int unsigned c = 0; c < CASES; c++) begin
      $display("top_key_invalidate_mid_wqe: QP %0d sent %0d frames of its %s of %0d bytes",
               QP_A + c, frames_of(c), op_name(OPS[c]), MESSAGE_BYTES);
      h.a.model.fail_next_send(QP_A + c, LOCAL_PROTECTION);
    end
    h.wait_quiet(200_000);

    // each WQE completes exactly once: status 3, then the flush
    cqes = h.board.cqe_log[0];
    for (int unsigned c = 0; c < CASES; c++) begin
      completions = '{0, 0};
      statuses    = '{"", ""};
      foreach (cqes[i]) begin
        if (cqes[i].qpn == 24'(QP_A + c) && cqes[i].flags[CQEF_SEND] &&
            cqes[i].wqe_index < 2) begin
          completions[cqes[i].wqe_index]++;
          statuses[cqes[i].wqe_index] = $sformatf("%s %0d", statuses[cqes[i].wqe_index],
                                                  cqes[i].status);
        end
      end
      if (completions[0] != 1 || statuses[0] != $sformatf(" %0d", LOCAL_PROTECTION)) begin
        h.fail($sformatf("QP %0d SQ index 0 completed %0d times with status%s, expected once with status %0d (each WQE completes exactly once)",
                         QP_A + c, completions[0], statuses[0], LOCAL_PROTECTION));
      end
      if (completions[1] != 1 || statuses[1] != $sformatf(" %0d", CQE_FLUSHED)) begin
        h.fail($sformatf("QP %0d SQ index 1 completed %0d times with status%s, expected one flush with status %0d",
                         QP_A + c, completions[1], statuses[1], CQE_FLUSHED));
      end
    end

    // one QP error event with syndrome 3 for each QP, none on B
    while (h.a.take_event(entry)) begin
      $display("top_key_invalidate_mid_wqe: A event type %0d syndrome %0d QP %0d", entry[7:0],
               entry[15:8], entry[55:32]);
      if (entry[7:0] != EVENT_QP_ERROR || syndrome.exists(int'(entry[55:32]))) begin
        h.fail($sformatf("A wrote event type %0d for QP %0d, expected one QP error event a QP",
                         entry[7:0], entry[55:32]));
      end else begin
        syndrome[int'(entry[55:32])] = entry[15:8];
      end
    end
    for (int unsigned c = 0; c < CASES; c++) begin
      if (!syndrome.exists(QP_A + c) || syndrome[QP_A + c] != LOCAL_PROTECTION) begin
        h.fail($sformatf("A has no QP error event with syndrome %0d for QP %0d",
                         LOCAL_PROTECTION, QP_A + c));
      end
    end
    if (h.b.take_event(entry)) begin
      h.fail($sformatf("B wrote event type %0d for QP %0d", entry[7:0], entry[55:32]));
    end

    // RX_QP_DROP counts the ACKs that reach a QP of A already in ERROR, a
    // number the test does not know, so the counters are not compared.
    h.finish();
  end

endmodule
