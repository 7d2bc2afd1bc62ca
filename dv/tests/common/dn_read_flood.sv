// ----------------------------------------------------------------------------
// dn_read_flood.sv
// Cached READ responses beside a flood of cold SENDs
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_read_flood
  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
#(
  parameter string NAME       = "top_read_flood",
  parameter bit    PORT_CHECK = 1'b0
) ();

  localparam int unsigned     QPN_A           = 300;
  localparam int unsigned     QPN_B           = 800;
  localparam int unsigned     SEND_QP         = 8;
  localparam int unsigned     SENDS           = 24;
  localparam longint unsigned RECV_BYTES      = 65_536;
  localparam longint unsigned RECV_REGION     = 8 * 1024 * 1024;
  localparam longint unsigned RECV_STRIDE     = RECV_REGION / SENDS / 4096 * 4096;
  localparam int unsigned     READ_DELAY      = 300;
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
  // A response is timed from the first cycle its first beat is offered at
  // A's receive port. Its first page is written when the last of its bytes
  // that land in the first page of its buffer is written, and it is placed
  // when the last of its payload bytes is written. Each write counts once
  // both its address and its data have been accepted at the host port.
  typedef struct {
    int unsigned     qpn;
    bit [23:0]       psn;
    longint unsigned offered;
    longint unsigned taken;
    longint unsigned last_beat;
    longint unsigned first_page;
    longint unsigned last_write;
    longint unsigned bytes;
    bit              timed;
    bit              placed;
  } response_t;

  bit              metering      = 1'b0;
  response_t       responses[$];
  int unsigned     by_arrival[longint unsigned];
  int unsigned     tracked[int unsigned];
  bit              in_frame      = 1'b0;
  bit              offered       = 1'b0;
  int              current       = -1;
  longint unsigned send_messages = 0;
  longint unsigned first_send    = 0;
  longint unsigned last_send     = 0;
  longint unsigned stall_cycles  = 0;
  longint unsigned stall_run     = 0;
  longint unsigned stall_longest = 0;
  longint unsigned write_beats   = 0;
  longint unsigned beats_before[longint unsigned];
  longint unsigned held_beats    = 0;
  int unsigned     held_frames   = 0;
  bit              frame_held    = 1'b0;

  // Frame starts, first and last beats of A's received READ responses
  always @(posedge h.clk) begin
    int unsigned bth;
    bit [7:0]    opcode;
    if (metering) begin
      beats_before[h.cycle] = write_beats;
      if (h.a.axi_wvalid === 1'b1 && h.a.axi_wready === 1'b1) begin
        write_beats++;
      end
    end
    if (metering && h.a_rx_tvalid === 1'b1) begin
      if (!in_frame && !offered) begin
        offered = 1'b1;
        current = -1;
        bth     = h.bth_offset(h.a_rx_tdata);
        opcode  = h.a_rx_tdata[8*bth+:8];
        if (opcode inside {OP_READ_RESPONSE_FIRST, OP_READ_RESPONSE_MIDDLE,
                           OP_READ_RESPONSE_LAST, OP_READ_RESPONSE_ONLY}) begin
          current = responses.size();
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
        if (current >= 0 && !in_frame) begin
          responses[current].taken = h.cycle;
        end
        if (current >= 0 && h.a_rx_tlast === 1'b1) begin
          responses[current].last_beat = h.cycle;
        end
        if (h.a_rx_tlast === 1'b1) begin
          frame_held = 1'b0;
        end
        in_frame  = !(h.a_rx_tlast === 1'b1);
        offered   = 1'b0;
        stall_run = 0;
      end else begin
        if (current >= 0) begin
          held_beats++;
          if (!frame_held) begin
            held_frames++;
            $display("%s: beat of the READ response of QP %0d PSN %06x held at cycle %0d", NAME,
                     responses[current].qpn, responses[current].psn, h.cycle);
          end
          frame_held = 1'b1;
        end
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
      if (h.place_waiting[id].side != 0 || tracked.exists(id)) begin
        continue;
      end
      if (metering && by_arrival.exists(h.place_waiting[id].arrival)) begin
        index                  = by_arrival[h.place_waiting[id].arrival];
        tracked[id]            = index;
        responses[index].bytes = h.place_waiting[id].remaining;
        responses[index].timed = 1'b1;
      end
    end
    foreach (tracked[id]) begin
      if (!h.place_waiting.exists(id)) begin
        index                       = tracked[id];
        responses[index].last_write = h.cycle - 1;
        responses[index].first_page = h.place_first_page.exists(id) ? h.place_first_page[id]
                                                                    : h.cycle - 1;
        responses[index].placed     = 1'b1;
        done.push_back(id);
      end
    end
    foreach (done[i]) begin
      tracked.delete(done[i]);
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

  // B's SENDs, each from a buffer of its own, into A's receive WQEs of
  // 64 KB spread over one fresh region
  task automatic post_sends(dn_model_region target);
    dn_send_wqe_t    wqe;
    dn_recv_wqe_t    rwqe;
    dn_model_region  source;
    longint unsigned length;
    for (int unsigned n = 0; n < SENDS; n++) begin
      rwqe      = '{default: 0};
      rwqe.sge0 = h.sge_of(target, n * RECV_STRIDE, RECV_BYTES);
      h.a.post_recv(QPN_A + SEND_QP, rwqe);
    end
    h.a.ring_rq(QPN_A + SEND_QP);

    for (int unsigned n = 0; n < SENDS; n++) begin
      length = longint'(h.random.range(16_384, 65_536));
      source = h.b.create_region(length);
      h.fill_region(1, source);
      wqe         = '{default: 0};
      wqe.op      = WOP_SEND;
      wqe.flags   = 8'h01;
      wqe.num_sge = 1;
      wqe.sge0    = h.sge_of(source, 0, length);
      h.b.post_send(QPN_B + SEND_QP, wqe);
    end
  endtask

  initial begin
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  source[4];
    dn_model_region  landing[4];
    dn_model_region  target;
    int unsigned     qps;
    bit [2:0]        pmtu[4];
    longint unsigned mtu[4];
    string           shape;
    longint unsigned page_waits[$];
    longint unsigned place_waits[$];
    longint unsigned page_cycles;
    longint unsigned place_cycles;
    longint unsigned other_beats;
    int unsigned     page_over;
    int unsigned     place_over;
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

    // shape of the warm QPs
    qps   = h.random.range(2, 4);
    shape = "";
    for (int unsigned q = 0; q < qps; q++) begin
      pmtu[q] = 3'(PMTU_1024 + h.random.range(0, 2));
      mtu[q]  = pmtu_bytes(pmtu[q]);
      shape   = $sformatf("%s%s%0d", shape, q == 0 ? "" : ", ", mtu[q]);
    end
    $display("%s: %0d warm QPs with PMTU %s, %0d SENDs to a PMTU 4096 QP", NAME, qps, shape,
             SENDS);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    for (int unsigned q = 0; q < qps; q++) begin
      cfg_a = h.pair_config(pmtu[q], 1'b0, 24'(q * 5000 + 7), 24'(q * 13), 1);
      cfg_b = h.pair_config(pmtu[q], 1'b0, 24'(q * 13), 24'(q * 5000 + 7), 1);
      h.connect(QPN_A + q, QPN_B + q, cfg_a, cfg_b);
      source[q]  = h.b.create_region(BUFFER_BYTES);
      landing[q] = h.a.create_region(BUFFER_BYTES);
      h.fill_region(1, source[q]);
    end
    cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'd90_000, 24'd70_000, 1);
    cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'd70_000, 24'd90_000, 1);
    h.connect(QPN_A + SEND_QP, QPN_B + SEND_QP, cfg_a, cfg_b);
    target = h.a.create_region(RECV_REGION);

    // warm the lkey and the translation of every page of each landing buffer
    h.place_meter = 1'b1;
    for (int unsigned r = 0; r < WARM_READS; r++) begin
      for (int unsigned q = 0; q < qps; q++) begin
        post_read(q, source[q], landing[q], r * WARM_STEP, WARM_BYTES);
        h.a.ring_sq(QPN_A + q);
      end
    end
    h.wait_quiet(600_000);

    // SENDs first, then the measured READs once the SENDs have started
    metering = 1'b1;
    post_sends(target);
    h.b.ring_sq(QPN_B + SEND_QP);
    wait (send_messages != 0);
    repeat (READ_DELAY) @(posedge h.clk);
    for (int unsigned r = 0; r < MEASURED_READS; r++) begin
      for (int unsigned q = 0; q < qps; q++) begin
        post_read(q, source[q], landing[q], r * 3 * mtu[q],
                  longint'(h.random.range(1, 3 * int'(mtu[q]))));
        h.a.ring_sq(QPN_A + q);
      end
    end
    h.wait_quiet(600_000);
    metering = 1'b0;

    // ========================================================================
    // Results
    // ========================================================================
    page_over  = 0;
    place_over = 0;
    unplaced   = 0;
    untimed    = 0;
    foreach (responses[i]) begin
      if (!responses[i].timed) begin
        untimed++;
        continue;
      end
      if (!responses[i].placed) begin
        unplaced++;
        continue;
      end
      page_cycles  = responses[i].first_page - responses[i].offered;
      place_cycles = responses[i].last_write - responses[i].offered;
      page_waits.push_back(page_cycles);
      place_waits.push_back(place_cycles);
      if (page_cycles > PLACE_BOUND) begin
        page_over++;
      end
      if (place_cycles > PLACE_BOUND) begin
        place_over++;
      end
      // host write beats of anything else in the response's wait
      other_beats = 0;
      if (beats_before.exists(responses[i].offered) &&
          beats_before.exists(responses[i].last_write + 1)) begin
        other_beats = beats_before[responses[i].last_write + 1] -
                      beats_before[responses[i].offered] - (responses[i].bytes + 127) / 128;
      end
      $display("%s: QP %0d PSN %06x %0d bytes, first beat %0d, taken +%0d, last beat +%0d, first page +%0d, last write +%0d, %0d other write beats",
               NAME, responses[i].qpn, responses[i].psn, responses[i].bytes, responses[i].offered,
               responses[i].taken - responses[i].offered,
               responses[i].last_beat - responses[i].offered, page_cycles, place_cycles,
               other_beats);
    end
    $display("%s: %0d READ responses, first page written max %0d median %0d cycles, %0d over %0d",
             NAME, page_waits.size(), h.percentile_of(page_waits, 100),
             h.percentile_of(page_waits, 50), page_over, PLACE_BOUND);
    $display("%s: %0d READ responses, last byte written max %0d median %0d cycles, %0d over %0d",
             NAME, place_waits.size(), h.percentile_of(place_waits, 100),
             h.percentile_of(place_waits, 50), place_over, PLACE_BOUND);
    $display("%s: %0d response frames carried no payload bytes to time", NAME, untimed);
    $display("%s: %0d first or only SEND frames from cycle %0d to %0d, READs posted from cycle %0d",
             NAME, send_messages, first_send, last_send, first_send + READ_DELAY);
    if (responses.size() > 0) begin
      $display("%s: responses arrived from cycle %0d to %0d", NAME, responses[0].offered,
               responses[$].offered);
    end
    $display("%s: receive port held tready low against a beat in %0d cycles, at most %0d in a row",
             NAME, stall_cycles, stall_longest);
    $display("%s: %0d beats of %0d READ response frames held at the receive port", NAME,
             held_beats, held_frames);
    h.place_report();
    h.check_counters();

    // Data and completions are judged before the bound, so a run that stops
    // at the simulator's error limit has still compared them.
    h.drain_cqs();
    differ = h.a.compare_memory(0) + h.b.compare_memory(0);
    if (differ != 0 || h.board.mismatches != 0 || !h.board.idle()) begin
      h.finish();
    end

    if (place_waits.size() == 0) begin
      h.fail("no READ response was measured");
    end
    if (unplaced != 0) begin
      h.fail($sformatf("%0d READ responses were never placed", unplaced));
    end
    if (PORT_CHECK && held_beats != 0) begin
      h.fail($sformatf("receive port held %0d beats of %0d READ response frames", held_beats,
                       held_frames));
    end
    foreach (responses[i]) begin
      if (responses[i].placed &&
          responses[i].last_write - responses[i].offered > PLACE_BOUND) begin
        h.fail($sformatf("READ response of QP %0d PSN %06x placed %0d cycles after its first beat at cycle %0d (first page written after %0d), over the bound of %0d",
                         responses[i].qpn, responses[i].psn,
                         responses[i].last_write - responses[i].offered, responses[i].offered,
                         responses[i].first_page - responses[i].offered, PLACE_BOUND));
      end
    end
    h.finish();
  end

endmodule
