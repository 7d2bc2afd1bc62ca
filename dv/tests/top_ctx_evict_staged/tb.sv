// ----------------------------------------------------------------------------
// tb.sv
// Context eviction with the QP's packets still staged
// ----------------------------------------------------------------------------
// A long READ, a long WRITE and a long SEND run on one QP pair, with slow
// payload reads on both engines, while 24 QPs of the same context cache set
// on each engine ring doorbells for small messages until the long QP is done.
// The responder holds its line only for each packet it receives and each
// response it sends, and the requester holds it long while it has send WQEs
// in flight (specification, section 10.6), so a line can be evicted between
// holds while packets wait in the builder for their payload. An eviction
// shows on the host port as the write-back of the line. A frame of the QP
// that leaves after it and before the data of the next read of the line has
// come back was staged before the eviction. Every packet must still carry the
// right PSN, address and data, and the counters must match the model.
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned     LONG_A     = 77;
  localparam int unsigned     LONG_B     = 333;
  localparam int unsigned     SETS       = 256;
  localparam int unsigned     NEIGHBOURS = 24;
  localparam int unsigned     ROUNDS     = 6;
  localparam int unsigned     ROUNDS_MAX = 120;
  localparam longint unsigned LONG_BYTES = 262144;

  dn_harness h ();

  // Host port events of each long QP's line, and the frames that QP sends
  longint unsigned write_backs[2][$];
  longint unsigned line_reads[2][$];
  longint unsigned frames[2][$];
  bit              in_frame[2];
  bit [7:0]        read_ids[2][$];

  function automatic bit on_line(int side, logic [63:0] address);
    longint unsigned base;
    base = side ? h.b.QPC_BASE + QPC_BYTES * LONG_B : h.a.QPC_BASE + QPC_BYTES * LONG_A;
    return address >= base && address < base + QPC_BYTES;
  endfunction

  function automatic bit [23:0] frame_dqpn(logic [1023:0] data);
    int unsigned bth;
    bth = ({data[12*8+:8], data[13*8+:8]} == 16'h86dd) ? 14 + 40 + 8 : 14 + 20 + 8;
    return {data[8*(bth+5)+:8], data[8*(bth+6)+:8], data[8*(bth+7)+:8]};
  endfunction

  always @(posedge h.clk) begin
    if (h.a.axi_awvalid === 1'b1 && h.a.axi_awready === 1'b1 && on_line(0, h.a.axi_awaddr)) begin
      write_backs[0].push_back(h.cycle);
    end
    if (h.b.axi_awvalid === 1'b1 && h.b.axi_awready === 1'b1 && on_line(1, h.b.axi_awaddr)) begin
      write_backs[1].push_back(h.cycle);
    end
    if (h.a.axi_rvalid === 1'b1 && h.a.axi_rready === 1'b1) begin
      line_data(0, h.a.axi_rid);
    end
    if (h.b.axi_rvalid === 1'b1 && h.b.axi_rready === 1'b1) begin
      line_data(1, h.b.axi_rid);
    end
    if (h.a.axi_arvalid === 1'b1 && h.a.axi_arready === 1'b1 && on_line(0, h.a.axi_araddr)) begin
      read_ids[0].push_back(h.a.axi_arid);
    end
    if (h.b.axi_arvalid === 1'b1 && h.b.axi_arready === 1'b1 && on_line(1, h.b.axi_araddr)) begin
      read_ids[1].push_back(h.b.axi_arid);
    end
    if (h.a_tx_tvalid === 1'b1 && h.a_tx_tready === 1'b1) begin
      if (!in_frame[0] && frame_dqpn(h.a_tx_tdata) == LONG_B) begin
        frames[0].push_back(h.cycle);
      end
      in_frame[0] = !h.a_tx_tlast;
    end
    if (h.b_tx_tvalid === 1'b1 && h.b_tx_tready === 1'b1) begin
      if (!in_frame[1] && frame_dqpn(h.b_tx_tdata) == LONG_A) begin
        frames[1].push_back(h.cycle);
      end
      in_frame[1] = !h.b_tx_tlast;
    end
  end

  // First data beat of a read of the long QP's line, matched by ID
  function automatic void line_data(int side, bit [7:0] id);
    for (int i = 0; i < read_ids[side].size(); i++) begin
      if (read_ids[side][i] == id) begin
        line_reads[side].push_back(h.cycle);
        read_ids[side].delete(i);
        return;
      end
    end
  endfunction

  // Frames of a side's long QP sent after a write-back of its line and
  // before the data of the next read of that line
  function automatic int unsigned staged_through_eviction(int side, output int unsigned evictions);
    longint unsigned reload;
    int unsigned     count;
    count     = 0;
    evictions = 0;
    for (int w = 0; w < write_backs[side].size(); w++) begin
      reload = '1;
      for (int r = 0; r < line_reads[side].size(); r++) begin
        if (line_reads[side][r] > write_backs[side][w]) begin
          reload = line_reads[side][r];
          break;
        end
      end
      for (int f = 0; f < frames[side].size(); f++) begin
        if (frames[side][f] > write_backs[side][w] && frames[side][f] < reload) begin
          count++;
        end
      end
      $display("top_ctx_evict_staged: %s write-back at cycle %0d, line data back at %0d",
               side ? "B" : "A", write_backs[side][w], reload);
      evictions++;
    end
    return count;
  endfunction

  function automatic int unsigned neighbour_a(int unsigned n);
    return LONG_A + SETS * (n + 1);
  endfunction

  function automatic int unsigned neighbour_b(int unsigned n);
    return LONG_B + SETS * (n + 1);
  endfunction

  initial begin
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    int unsigned staged[2];
    int unsigned evictions[2];

    in_frame         = '{1'b0, 1'b0};
    h.test_name      = "top_ctx_evict_staged";
    h.watchdog_limit = 3_000_000;
    h.seed_from_simulator();
    h.open_captures("top_ctx_evict_staged");

    // slow payload reads keep packets staged; slow writes delay write-backs
    h.a.mem.set_latency(700, 500, 200);
    h.b.mem.set_latency(700, 700, 200);

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);
    cfg_a = h.pair_config(PMTU_1024, 1'b0, 24'hff_ff00, 24'd5, 1);
    cfg_b = h.pair_config(PMTU_1024, 1'b0, 24'd5, 24'hff_ff00, 1);
    h.connect(LONG_A, LONG_B, cfg_a, cfg_b);
    for (int unsigned n = 0; n < NEIGHBOURS; n++) begin
      cfg_a = h.pair_config(3'(PMTU_1024 + n % 3), n % 2, 24'(n * 333), 24'(n * 17), 1);
      cfg_b = h.pair_config(3'(PMTU_1024 + n % 3), n % 2, 24'(n * 17), cfg_a.sq_psn, 1);
      cfg_a.class_id = 3'(1 + n % 3);
      h.connect(neighbour_a(n), neighbour_b(n), cfg_a, cfg_b);
    end

    h.post_transfer(0, LONG_A, LONG_B, WOP_READ, LONG_BYTES, 2);
    h.post_transfer(0, LONG_A, LONG_B, WOP_WRITE, LONG_BYTES, 3);
    h.post_transfer(0, LONG_A, LONG_B, WOP_SEND, LONG_BYTES, 2);
    h.a.ring_sq(LONG_A);

    // Doorbells on every neighbour until the long QP has sent everything.
    // ROUNDS_MAX keeps each neighbour's rings from overflowing.
    for (int unsigned r = 0; r < ROUNDS || (r < ROUNDS_MAX && h.unsent_wqes(LONG_A) != 0);
         r++) begin
      for (int unsigned n = 0; n < NEIGHBOURS; n++) begin
        h.post_random(0, neighbour_a(n), neighbour_b(n), 1'b0, 512);
        h.post_random(1, neighbour_b(n), neighbour_a(n), 1'b0, 512);
        h.a.ring_sq(neighbour_a(n));
        h.b.ring_sq(neighbour_b(n));
      end
      repeat (h.random.range(300, 1500)) @(posedge h.clk);
    end

    h.wait_quiet(2_500_000);

    // at least one long QP's line left the cache with its packets staged
    staged[0] = staged_through_eviction(0, evictions[0]);
    staged[1] = staged_through_eviction(1, evictions[1]);
    $display("top_ctx_evict_staged: A QP %0d sent %0d frames from cycle %0d to %0d, %0d write-backs, %0d frames staged through one",
             LONG_A, frames[0].size(), frames[0][0], frames[0][$], evictions[0], staged[0]);
    $display("top_ctx_evict_staged: B QP %0d sent %0d frames from cycle %0d to %0d, %0d write-backs, %0d frames staged through one",
             LONG_B, frames[1].size(), frames[1][0], frames[1][$], evictions[1], staged[1]);
    if (staged[0] + staged[1] == 0) begin
      h.fail("no frame of a long QP left between its line's write-back and the data of the line's next read");
    end
    h.check_counters();
    h.finish();
  end

endmodule
