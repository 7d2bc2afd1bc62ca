// ----------------------------------------------------------------------------
// tb.sv
// FETCH_ADDs from several QPs to one address
// ----------------------------------------------------------------------------
// Four QPs on A each post eight FETCH_ADDs of 1 to the same 8 bytes on B,
// back to back, while B's host write channel is slow. Atomics to one address
// execute one at a time, each reading the previous result, so the counter
// ends at the number of atomics, the original values returned are 0 to N-1
// each exactly once, and one QP's values rise in post order. Which QP gets
// which value is free, so the model takes the values the engine returns.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned QPS        = 4;
  localparam int unsigned PER_QP     = 8;
  localparam int unsigned ATOMICS    = QPS * PER_QP;
  localparam int unsigned FIRST_QP_A = 110;
  localparam int unsigned FIRST_QP_B = 710;

  dn_harness h ();

  initial begin
    dn_qp_config    cfg_a;
    dn_qp_config    cfg_b;
    dn_model_region counter;
    dn_model_region results[QPS];
    dn_send_wqe_t   wqe;
    dn_bytes_t      zeros;
    bit [63:0]      value;
    bit [63:0]      previous;
    int unsigned    seen[int unsigned];
    int unsigned    faults;

    h.test_name      = "top_atomic_same_addr";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_atomic_same_addr");

    // B's writes land late and its write channel stalls
    h.a.mem.set_latency(100, 100, 20);
    h.b.mem.set_latency(100, 800, 200);
    h.b.mem.set_backpressure(25, 25, 100, 100, 30);
    h.b.model.atomic_order_free = 1'b1;

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    for (int unsigned q = 0; q < QPS; q++) begin
      cfg_a = h.pair_config(3'(PMTU_1024 + q % 3), q % 2, 24'(q * 5000 + 3), 24'(q * 11), 1);
      cfg_b = h.pair_config(3'(PMTU_1024 + q % 3), q % 2, 24'(q * 11), cfg_a.sq_psn, 1);
      cfg_a.class_id = 3'(q % 2);
      h.connect(FIRST_QP_A + q, FIRST_QP_B + q, cfg_a, cfg_b);
    end

    // the counter on B starts at zero
    counter = h.b.create_region(64);
    for (int i = 0; i < 64; i++) begin
      zeros.push_back(8'h00);
    end
    h.b.write_virtual(counter.key(), counter.base_va, zeros);

    for (int unsigned q = 0; q < QPS; q++) begin
      results[q] = h.a.create_region(8 * PER_QP);
      h.fill_region(0, results[q]);
      for (int unsigned k = 0; k < PER_QP; k++) begin
        wqe          = '{default: 0};
        wqe.op       = WOP_FETCH_ADD;
        wqe.flags    = 8'h01;
        wqe.num_sge  = 1;
        wqe.raddr    = counter.base_va + 8;
        wqe.rkey     = counter.key();
        wqe.swap_add = 64'd1;
        wqe.sge0     = h.sge_of(results[q], 8 * k, 8);
        h.a.post_send(FIRST_QP_A + q, wqe);
      end
    end
    for (int unsigned q = 0; q < QPS; q++) begin
      h.a.ring_sq(FIRST_QP_A + q);
    end
    h.wait_quiet(1_500_000);

    // counter and original values
    faults = 0;
    value  = h.b.mem.read64(counter.pages[0] + 8);
    $display("top_atomic_same_addr: counter on B reads %0d after %0d atomics", value, ATOMICS);
    if (value != 64'(ATOMICS)) begin
      h.board.mismatch($sformatf("counter on B reads %0d, expected %0d", value, ATOMICS));
      faults++;
    end
    for (int unsigned q = 0; q < QPS; q++) begin
      for (int unsigned k = 0; k < PER_QP; k++) begin
        value = h.a.mem.read64(results[q].pages[0] + 8 * k);
        if (value >= 64'(ATOMICS)) begin
          h.board.mismatch($sformatf("QP %0d atomic %0d returned %0d, outside 0 to %0d",
                 FIRST_QP_A + q, k, value, ATOMICS - 1));
          faults++;
          continue;
        end
        if (seen.exists(int'(value))) begin
          h.board.mismatch($sformatf("original value %0d returned twice", value));
          faults++;
        end
        seen[int'(value)] = 1;
        if (k > 0 && value <= previous) begin
          h.board.mismatch($sformatf("QP %0d atomic %0d returned %0d after %0d",
                 FIRST_QP_A + q, k, value, previous));
          faults++;
        end
        previous = value;
      end
    end
    if (seen.num() != ATOMICS) begin
      h.board.mismatch($sformatf("%0d distinct original values, expected %0d", seen.num(),
             ATOMICS));
      faults++;
    end
    h.check_counters();
    $display("top_atomic_same_addr: %0d atomic ordering faults", faults);
    h.finish();
  end

endmodule
