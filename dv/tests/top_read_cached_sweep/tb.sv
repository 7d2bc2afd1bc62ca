// ----------------------------------------------------------------------------
// tb.sv
// Cached READ response placement bound, swept over QPs and PMTUs
// ----------------------------------------------------------------------------
// One to four QPs of A warm their lkey and every page of their landing buffer
// with ten 8 KB READs, then read into it again in six READs of up to three
// PMTUs each. B answers at once, and its frames reach A at up to line rate,
// a beat in about 61% of cycles. With the context, lkey and translation
// cached, every response must be placed and its cells released within 108
// cycles of its first beat at A's receive port (specification, section
// 10.4), at a host read latency of 400 cycles and write responses after 20
// with the write channel always ready.
//
// A response is timed from the first cycle its first beat is offered at the
// receive port to the host write beat that carries the last of its payload
// bytes, taken at the host memory port when both its address and its data
// have been accepted. Placement reads a response's payload out of its cells
// to issue those writes, so the last payload write is the earliest mark at
// the ports by which its cells can have been released. The ports show a
// release itself only when a later response waits for cells with tready
// low, and the test reports every such stall of the measured phase.
//
// The second case, on seeds 3 and 4 or with +sends, adds a QP of A that
// receives 16 to 64 KB SENDs through cold receive WQEs beside the READs.
`include "dn_defs.vh"

module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam string           NAME            = "top_read_cached_sweep";
  localparam int unsigned     QPN_A           = 300;
  localparam int unsigned     QPN_B           = 800;
  localparam int unsigned     SEND_QP         = 8;
  localparam int unsigned     SENDS           = 6;
  localparam int unsigned     WARM_READS      = 10;
  localparam int unsigned     MEASURED_READS  = 6;
  localparam longint unsigned WARM_BYTES      = 8192;
  localparam longint unsigned BUFFER_BYTES    = MEASURED_READS * 3 * 4096;
  localparam longint unsigned WARM_STEP       = (BUFFER_BYTES - WARM_BYTES) / (WARM_READS - 1);
  localparam longint unsigned PLACE_BOUND     = 108;
  localparam int unsigned     LINE_MILLIBYTES = 78125;

  dn_harness h ();

  // ==========================================================================
  // Response timeline at A's ports
  // ==========================================================================
  typedef struct {
    int unsigned     qpn;
    bit [23:0]       psn;
    longint unsigned offered;
    longint unsigned taken;
    longint unsigned last_beat;
    longint unsigned first_write;
    longint unsigned last_write;
    longint unsigned bytes;
    bit              timed;
    bit              placed;
  } response_t;

  bit              metering        = 1'b0;
  response_t       responses[$];
  int unsigned     by_arrival[longint unsigned];
  int unsigned     tracked[int unsigned];
  longint unsigned first_remaining[int unsigned];
  bit              in_frame        = 1'b0;
  bit              offered         = 1'b0;
  int              current         = -1;
  longint unsigned send_messages   = 0;
  longint unsigned first_send      = 0;
  longint unsigned last_send       = 0;
  longint unsigned stall_cycles    = 0;
  longint unsigned stall_run       = 0;
  longint unsigned stall_longest   = 0;
  longint unsigned beats_taken     = 0;
  longint unsigned beats_to_last   = 0;
  longint unsigned beats_ahead     = 0;

  // Frame starts, first and last beats of A's received READ responses
  always @(posedge h.clk) begin
    int unsigned bth;
    bit [7:0]    opcode;
    if (metering && h.a_rx_tvalid === 1'b1) begin
      if (!in_frame && !offered) begin
        offered = 1'b1;
        current = -1;
        bth     = h.bth_offset(h.a_rx_tdata);
        opcode  = h.a_rx_tdata[8*bth+:8];
        if (opcode inside {OP_READ_RESPONSE_FIRST, OP_READ_RESPONSE_MIDDLE,
                           OP_READ_RESPONSE_LAST, OP_READ_RESPONSE_ONLY}) begin
          current = responses.size();
          if (current == 0) begin
            beats_ahead = beats_taken;
          end
          responses.push_back('{qpn: h.field_of(h.a_rx_tdata, bth + 5, 3),
                                psn: 24'(h.field_of(h.a_rx_tdata, bth + 9, 3)),
                                offered: h.cycle, default: 0});
          by_arrival[h.cycle] = current;
        end else if (opcode inside {OP_SEND_FIRST, OP_SEND_ONLY, OP_SEND_ONLY_IMM}) begin
          if (send_messages == 0) begin
            first_send = h.cycle;
          end
          send_messages++;
          last_send = h.cycle;
        end
      end
      if (h.a_rx_tready === 1'b1) begin
        beats_taken++;
        if (current >= 0 && !in_frame) begin
          responses[current].taken = h.cycle;
        end
        if (current >= 0 && h.a_rx_tlast === 1'b1) begin
          responses[current].last_beat = h.cycle;
          beats_to_last                = beats_taken;
        end
        in_frame  = !(h.a_rx_tlast === 1'b1);
        offered   = 1'b0;
        stall_run = 0;
      end else begin
        stall_cycles++;
        stall_run++;
        if (stall_run > stall_longest) begin
          stall_longest = stall_run;
        end
      end
    end
  end

  // The harness charges A's host write beats to the waiting responses at
  // the rising edge, so its waiting list is read back at the falling edge,
  // when the cycle count has already moved on by one.
  always @(negedge h.clk) begin
    int unsigned index;
    int unsigned done[$];
    done = {};
    foreach (h.place_waiting[id]) begin
      if (h.place_waiting[id].side != 0) begin
        continue;
      end
      if (!tracked.exists(id)) begin
        if (metering && by_arrival.exists(h.place_waiting[id].arrival)) begin
          index                   = by_arrival[h.place_waiting[id].arrival];
          tracked[id]             = index;
          first_remaining[id]     = h.place_waiting[id].remaining;
          responses[index].bytes  = h.place_waiting[id].remaining;
          responses[index].timed  = 1'b1;
        end
      end else if (h.place_waiting[id].remaining < first_remaining[id] &&
                   responses[tracked[id]].first_write == 0) begin
        responses[tracked[id]].first_write = h.cycle - 1;
      end
    end
    foreach (tracked[id]) begin
      if (!h.place_waiting.exists(id)) begin
        index                         = tracked[id];
        responses[index].last_write   = h.cycle - 1;
        responses[index].placed       = 1'b1;
        if (responses[index].first_write == 0) begin
          responses[index].first_write = h.cycle - 1;
        end
        done.push_back(id);
      end
    end
    foreach (done[i]) begin
      tracked.delete(done[i]);
      first_remaining.delete(done[i]);
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic post_read(int unsigned q, dn_model_region source, dn_model_region landing,
                           longint unsigned offset, longint unsigned length);
    dn_send_wqe_t wqe;
    wqe         = '{default: 0};
    wqe.op      = WOP_READ;
    wqe.flags   = 8'h01;
    wqe.num_sge = 1;
    wqe.sge0    = h.sge_of(landing, offset, length);
    wqe.raddr   = source.base_va + offset;
    wqe.rkey    = source.key();
    h.a.post_send(QPN_A + q, wqe);
    h.note_read(0, QPN_A + q, wqe);
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  source[4];
    dn_model_region  landing[4];
    int unsigned     sweep_seed;
    int unsigned     qps;
    bit              sends;
    bit [2:0]        pmtu;
    longint unsigned mtu;
    longint unsigned waits[$];
    longint unsigned wait_cycles;
    int unsigned     over;
    int unsigned     unplaced;
    int unsigned     untimed;
    longint unsigned differ;

    h.test_name      = NAME;
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures(NAME);
    h.a.mem.set_latency(400, 20);
    h.a.mem.set_backpressure(100, 100, 100, 100, 100);
    h.b.mem.set_latency(40, 20);
    h.link.b_to_a.sink.set_backpressure_rate(LINE_MILLIBYTES);

    // Seeds 1 to 4 cover one to four QPs and every PMTU, with the SENDs on
    // seeds 3 and 4. Other seeds draw their shape.
    if (!$value$plusargs("sweep_seed=%d", sweep_seed)) begin
      sweep_seed = 0;
    end
    case (sweep_seed)
      1: begin
        qps  = 4;
        pmtu = PMTU_4096;
      end
      2: begin
        qps  = 1;
        pmtu = PMTU_2048;
      end
      3: begin
        qps  = 3;
        pmtu = PMTU_4096;
      end
      4: begin
        qps  = 2;
        pmtu = PMTU_1024;
      end
      default: begin
        qps  = h.random.range(1, 4);
        pmtu = 3'(PMTU_1024 + h.random.range(0, 2));
      end
    endcase
    sends = sweep_seed inside {3, 4} || $test$plusargs("sends");
    mtu   = pmtu_bytes(pmtu);
    $display("%s: %0d QPs, PMTU %0d, %s", NAME, qps, mtu,
             sends ? "SENDs beside the READs" : "READs alone");

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned q = 0; q < qps; q++) begin
      cfg_a = h.pair_config(pmtu, 1'b0, 24'(q * 5000 + 7), 24'(q * 13), 1);
      cfg_b = h.pair_config(pmtu, 1'b0, 24'(q * 13), 24'(q * 5000 + 7), 1);
      h.connect(QPN_A + q, QPN_B + q, cfg_a, cfg_b);
      source[q]  = h.b.create_region(BUFFER_BYTES);
      landing[q] = h.a.create_region(BUFFER_BYTES);
      h.fill_region(1, source[q]);
    end
    if (sends) begin
      cfg_a = h.pair_config(pmtu, 1'b0, 24'd90_000, 24'd70_000, 1);
      cfg_b = h.pair_config(pmtu, 1'b0, 24'd70_000, 24'd90_000, 1);
      h.connect(QPN_A + SEND_QP, QPN_B + SEND_QP, cfg_a, cfg_b);
    end

    // warm the lkey and the translation of every page of each landing buffer
    h.place_meter = 1'b1;
    for (int unsigned r = 0; r < WARM_READS; r++) begin
      for (int unsigned q = 0; q < qps; q++) begin
        post_read(q, source[q], landing[q], r * WARM_STEP, WARM_BYTES);
        h.a.ring_sq(QPN_A + q);
      end
    end
    h.wait_quiet(600_000);

    // measured READs, each into bytes of its own, beside B's SENDs; every
    // SEND's receive WQE is read only when the SEND arrives
    h.place_waits[0] = {};
    metering         = 1'b1;
    if (sends) begin
      for (int unsigned n = 0; n < SENDS; n++) begin
        h.post_transfer(1, QPN_B + SEND_QP, QPN_A + SEND_QP, WOP_SEND,
                        longint'(h.random.range(16_384, 65_536)), 1);
      end
      h.b.ring_sq(QPN_B + SEND_QP);
    end
    for (int unsigned r = 0; r < MEASURED_READS; r++) begin
      for (int unsigned q = 0; q < qps; q++) begin
        post_read(q, source[q], landing[q], r * 3 * mtu,
                  longint'(h.random.range(1, 3 * int'(mtu))));
        h.a.ring_sq(QPN_A + q);
      end
    end
    h.wait_quiet(600_000);
    metering = 1'b0;

    // ========================================================================
    // Results
    // ========================================================================
    over     = 0;
    unplaced = 0;
    untimed  = 0;
    foreach (responses[i]) begin
      if (!responses[i].timed) begin
        untimed++;
        continue;
      end
      if (!responses[i].placed) begin
        unplaced++;
        continue;
      end
      wait_cycles = responses[i].last_write - responses[i].offered;
      waits.push_back(wait_cycles);
      if (wait_cycles > PLACE_BOUND) begin
        over++;
      end
      $display("%s: QP %0d PSN %06x %0d bytes, first beat %0d, taken +%0d, last beat +%0d, first write +%0d, last write +%0d",
               NAME, responses[i].qpn, responses[i].psn, responses[i].bytes, responses[i].offered,
               responses[i].taken - responses[i].offered,
               responses[i].last_beat - responses[i].offered,
               responses[i].first_write - responses[i].offered, wait_cycles);
    end
    $display("%s: %0d READ responses placed, max %0d median %0d cycles, %0d over %0d", NAME,
             waits.size(), h.percentile_of(waits, 100), h.percentile_of(waits, 50), over,
             PLACE_BOUND);
    $display("%s: %0d response frames carried no payload bytes to time", NAME, untimed);
    if (responses.size() > 0) begin
      $display("%s: responses arrived from cycle %0d to %0d, the port taking %0d beats in the %0d cycles to the last one's end",
               NAME, responses[0].offered, responses[$].offered, beats_to_last - beats_ahead,
               responses[$].last_beat - responses[0].offered + 1);
    end
    $display("%s: %0d first or only SEND frames from cycle %0d to %0d", NAME, send_messages,
             first_send, last_send);
    $display("%s: receive port held tready low against a beat in %0d cycles, at most %0d in a row",
             NAME, stall_cycles, stall_longest);
    h.place_report();
    h.check_counters();

    // Data and completions are judged before the bound, so a run that stops
    // at the simulator's error limit has still compared them.
    h.drain_cqs();
    differ = h.a.compare_memory(0) + h.b.compare_memory(0);
    if (differ != 0 || h.board.mismatches != 0 || !h.board.idle()) begin
      h.finish();
    end

    if (waits.size() == 0) begin
      h.fail("no READ response was measured");
    end
    if (unplaced != 0) begin
      h.fail($sformatf("%0d READ responses were never placed", unplaced));
    end
    foreach (responses[i]) begin
      if (responses[i].placed &&
          responses[i].last_write - responses[i].offered > PLACE_BOUND) begin
        h.fail($sformatf("READ response of QP %0d PSN %06x placed %0d cycles after its first beat at cycle %0d, over the bound of %0d",
                         responses[i].qpn, responses[i].psn,
                         responses[i].last_write - responses[i].offered, responses[i].offered,
                         PLACE_BOUND));
      end
    end
    h.finish();
  end

endmodule
