// ----------------------------------------------------------------------------
// dn_shares.sv
// Byte shares of four backlogged classes weighted 4:2:1:1
// ----------------------------------------------------------------------------
// Each class's byte share must be within 3% of its own weight (50, 25, 12.5
// and 12.5% of the bytes, so 12.5 +/- 0.375 for the small classes), which is
// the stricter reading of the requirement. Shares mean something only while
// every class has work, so every QP must still hold an unsent WQE when the
// window closes.
module dn_shares
  import dn_tb_pkg::*;
  import dn_model_pkg::*;
#(
  parameter string NAME          = "top_shares",
  parameter bit    MANY_QP_PHASE = 1'b1
) ();

  localparam int unsigned     CLASSES         = 4;
  localparam longint unsigned MESSAGE_BYTES   = 1 << 20;
  localparam int unsigned     HOST_LATENCY    = 400;
  localparam int unsigned     WARM_FRAMES     = 64;
  localparam int unsigned     WARM_CYCLES     = 4000;
  localparam int unsigned     WINDOW_CYCLES   = 200_000;
  localparam int unsigned     LINE_MILLIBYTES = 78125;
  localparam real             TOLERANCE       = 0.03;
  localparam int unsigned     QPN_A           = 400;
  localparam int unsigned     QPN_B           = 1000;

  // CLASS_WEIGHT quanta in bytes, 4:2:1:1
  localparam int unsigned     QUANTUM[CLASSES] = '{32768, 16384, 8192, 8192};
  localparam real             TARGET[CLASSES]  = '{50.0, 25.0, 12.5, 12.5};

  dn_harness h ();

  int unsigned failures = 0;
  int unsigned mismatches = 0;

  // One configuration: qps_per_class QPs in each class, all backlogged.
  task automatic run_phase(int unsigned qps_per_class, string figure);
    dn_qp_config     cfg_a;
    dn_qp_config     cfg_b;
    dn_model_region  source;
    dn_model_region  target;
    dn_send_wqe_t    wqe;
    int unsigned     qpn;
    int unsigned     wqes;
    longint unsigned class_bytes[CLASSES];
    longint unsigned total;
    real             share[CLASSES];
    string           line;
    longint unsigned dropped[2];

    h.reset_all(8);
    h.bring_up();
    for (int unsigned c = 0; c < CLASSES; c++) begin
      h.a.reg_write(20'h00060 + 20'(4 * c), QUANTUM[c]);
    end
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    source = h.a.create_region(MESSAGE_BYTES);
    h.fill_region(0, source);

    // Each QP gets half as much again as its share of the window needs.
    for (int unsigned c = 0; c < CLASSES; c++) begin
      wqes = int'(1.5 * TARGET[c] / 100.0 * real'(WINDOW_CYCLES + 2 * WARM_CYCLES) * 78.125 /
                  real'(qps_per_class) / real'(MESSAGE_BYTES)) + 2;
      for (int unsigned k = 0; k < qps_per_class; k++) begin
        qpn   = QPN_A + 16 * c + k;
        cfg_a = h.pair_config(PMTU_4096, 1'b0, 24'(qpn * 4099), 24'(qpn * 3), 1);
        cfg_b = h.pair_config(PMTU_4096, 1'b0, 24'(qpn * 3), 24'(qpn * 4099), 1);
        cfg_a.class_id = 3'(c);
        h.connect(qpn, QPN_B + 16 * c + k, cfg_a, cfg_b);
        target = h.b.create_region(MESSAGE_BYTES);
        for (int unsigned w = 0; w < wqes; w++) begin
          wqe         = '{default: 0};
          wqe.op      = WOP_WRITE;
          wqe.flags   = 8'h01;
          wqe.num_sge = 1;
          wqe.sge0    = h.sge_of(source, 0, MESSAGE_BYTES);
          wqe.raddr   = target.base_va;
          wqe.rkey    = target.key();
          h.a.post_send(qpn, wqe);
        end
      end
    end
    for (int unsigned c = 0; c < CLASSES; c++) begin
      for (int unsigned k = 0; k < qps_per_class; k++) begin
        h.a.ring_sq(QPN_A + 16 * c + k);
      end
    end

    // window at A's transmit port
    h.link.a_to_b.sink.wait_frames(h.link.a_to_b.sink.frame_count + WARM_FRAMES);
    repeat (WARM_CYCLES) @(posedge h.clk);
    h.meter_begin();
    repeat (WINDOW_CYCLES) @(posedge h.clk);
    class_bytes = '{0, 0, 0, 0};
    total       = 0;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      for (int unsigned k = 0; k < qps_per_class; k++) begin
        dn_model_qp qp;
        qp = h.a.model.qps[QPN_A + 16 * c + k];
        if (qp.sq_built == qp.sq_doorbell) begin
          $error("%s: QP %0d of class %0d ran out of WQEs inside the window", NAME,
                 QPN_A + 16 * c + k, c);
          failures++;
        end
      end
    end
    foreach (h.a_bytes_by_dqpn[dqpn]) begin
      int unsigned c;
      c = (dqpn - QPN_B) / 16;
      if (dqpn < QPN_B || c >= CLASSES) begin
        $error("%s: A sent %0d bytes to QP %0d, which no class owns", NAME,
               h.a_bytes_by_dqpn[dqpn], dqpn);
        failures++;
        continue;
      end
      class_bytes[c] += h.a_bytes_by_dqpn[dqpn];
      total          += h.a_bytes_by_dqpn[dqpn];
    end
    if (total == 0) begin
      $error("%s: nothing was sent in the window", NAME);
      failures++;
      total = 1;
    end

    line = "";
    for (int unsigned c = 0; c < CLASSES; c++) begin
      share[c] = 100.0 * real'(class_bytes[c]) / real'(total);
      line     = {line, $sformatf(" %0.2f", share[c])};
    end
    $display("%s: %0d QPs per class, %0d frame bytes in %0d cycles (%0.2f a cycle)", NAME,
             qps_per_class, total, h.meter_cycles(), real'(total) / real'(h.meter_cycles()));
    $display("%s =%s", figure, line);
    for (int unsigned c = 0; c < CLASSES; c++) begin
      $display("%s: class %0d share %0.2f%%, weight %0.1f%%, off by %0.2f points (%0.1f%% of the weight)", NAME,
               c, share[c], TARGET[c], share[c] - TARGET[c],
               100.0 * (share[c] - TARGET[c]) / TARGET[c]);
      if (share[c] > TARGET[c] * (1.0 + TOLERANCE) || share[c] < TARGET[c] * (1.0 - TOLERANCE)) begin
        $error("%s: class %0d with %0d QPs per class took %0.2f%% of the bytes, outside %0.1f%% +/- %0.0f%% of it", NAME,
               c, qps_per_class, share[c], TARGET[c], 100.0 * TOLERANCE);
        failures++;
      end
    end

    // what was sent and completed so far against the model
    h.report_drops(dropped);
    h.drain_cqs();
    h.board.report();
    mismatches += h.board.mismatches + h.a.model.errors + h.b.model.errors + h.failures;
  endtask

  initial begin
    h.test_name      = NAME;
    h.watchdog_limit = 1_200_000;
    h.seed_from_simulator();
    h.a.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.b.mem.set_latency(HOST_LATENCY, HOST_LATENCY, 0);
    h.link.a_to_b.sink.set_backpressure_rate(LINE_MILLIBYTES);

    if (MANY_QP_PHASE) begin
      run_phase(4, "shares");
    end
    run_phase(1, "shares_one_qp_per_class");

    if (failures == 0 && mismatches == 0) begin
      $display("PASS");
    end else begin
      $error("%s: %0d share failures, %0d mismatches", NAME, failures, mismatches);
    end
    $finish;
  end

endmodule
