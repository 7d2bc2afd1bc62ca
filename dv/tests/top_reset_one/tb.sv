// ----------------------------------------------------------------------------
// tb.sv
// Each engine reset alone in mid-traffic
// ----------------------------------------------------------------------------
// A is reset while both engines send, and later B. After each reset the
// engine that stayed up moves the QPs it had towards the reset one to ERROR
// and sees them flushed, both engines are connected again on fresh QPs, and
// traffic runs to completion against the models. The reset engine's register
// port is read from the first cycle after reset, and the side checkers hold
// every port idle through reset and initialization.
module tb;

  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;

  localparam int unsigned PAIRS         = 4;
  localparam int unsigned WQES          = 10;
  localparam int unsigned RESET_CYCLES  = 6;
  localparam int unsigned INIT_CYCLES   = 2048;
  localparam int unsigned MIDWAY_FRAMES = 40;
  localparam int unsigned SETTLE_CYCLES = 4000;
  localparam bit [19:0]   REG_ID        = 20'h00000;
  localparam bit [19:0]   REG_STATUS    = 20'h00008;
  localparam bit [31:0]   ID_VALUE      = 32'h444e_0100;

  dn_harness h ();

  int unsigned qpn_a[PAIRS];
  int unsigned qpn_b[PAIRS];

  // Fresh pairs for each set of QPs. The models commit requests as they are
  // delivered, because a message cut by a reset is placed as far as it came.
  task automatic connect_pairs(int unsigned set);
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    bit [23:0]   psn_a;
    bit [23:0]   psn_b;
    for (int unsigned i = 0; i < PAIRS; i++) begin
      qpn_a[i] = 160 + 16 * set + i;
      qpn_b[i] = 1600 + 16 * set + i;
      psn_a    = 24'(h.random.next64());
      psn_b    = (i == 0) ? 24'hff_fff0 : 24'(h.random.next64());
      cfg_a    = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, psn_a, psn_b, 1);
      cfg_b    = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, psn_b, psn_a, 1);
      h.connect(qpn_a[i], qpn_b[i], cfg_a, cfg_b);
    end
  endtask

  // Random work both ways on every pair
  task automatic post_traffic();
    for (int unsigned w = 0; w < WQES; w++) begin
      for (int unsigned i = 0; i < PAIRS; i++) begin
        h.post_random(0, qpn_a[i], qpn_b[i], 1'b1, 6000);
        h.post_random(1, qpn_b[i], qpn_a[i], 1'b1, 6000);
      end
    end
    for (int unsigned i = 0; i < PAIRS; i++) begin
      h.a.ring_sq(qpn_a[i]);
      h.b.ring_sq(qpn_b[i]);
    end
  endtask

  // Resets one side once traffic is well under way, reads its ID register
  // from the first cycle after reset, brings it up again and flushes the
  // other side's QPs towards it.
  task automatic reset_midway(int side);
    longint unsigned frames_at;
    logic [31:0]     value;
    logic [1:0]      resp;
    int unsigned     cycles;
    bit [31:0]       status;

    frames_at = h.link.a_to_b.sink.frame_count + h.link.b_to_a.sink.frame_count;
    while (h.link.a_to_b.sink.frame_count + h.link.b_to_a.sink.frame_count <
           frames_at + MIDWAY_FRAMES) begin
      repeat (16) @(posedge h.clk);
      h.drain_cqs();
    end
    $display("top_reset_one: %s reset at cycle %0d", side ? "B" : "A", h.cycle);
    h.reset_side(side, RESET_CYCLES);

    // the register port from the first cycle after reset
    @(posedge h.clk);
    if (side) begin
      h.b.axil.read32_immediate(REG_ID, value, resp, cycles);
    end else begin
      h.a.axil.read32_immediate(REG_ID, value, resp, cycles);
    end
    $display("top_reset_one: %s ID read accepted after %0d cycles", side ? "B" : "A", cycles);
    if (value !== ID_VALUE || resp != 0 || cycles > INIT_CYCLES + 1) begin
      $error("top_reset_one: %s ID read after reset gave %08h, response %0d, after %0d cycles",
             side ? "B" : "A", value, resp, cycles);
    end
    if (side) begin
      h.b.reg_read(REG_STATUS, status);
    end else begin
      h.a.reg_read(REG_STATUS, status);
    end
    if (status[1:0] != 2'b01) begin
      $error("top_reset_one: %s STATUS reads %08h after initialization", side ? "B" : "A",
             status);
    end

    // bring the reset side up again
    if (side) begin
      h.b.configure();
      h.b.create_cq(1, 12);
    end else begin
      h.a.configure();
      h.a.create_cq(1, 12);
    end

    // the other side's QPs lose their peer: ERROR, then their flush. The
    // frames that reached them before are left time to complete their WQEs.
    h.link.wait_idle();
    repeat (SETTLE_CYCLES) @(posedge h.clk);
    h.drain_cqs();
    for (int unsigned i = 0; i < PAIRS; i++) begin
      if (side) begin
        h.a.modify_qp(qpn_a[i], QPS_ERROR, 1'b0, 0, 1'b0, 0);
      end else begin
        h.b.modify_qp(qpn_b[i], QPS_ERROR, 1'b0, 0, 1'b0, 0);
      end
    end
    h.wait_quiet(300_000);
  endtask

  initial begin
    h.test_name      = "top_reset_one";
    h.watchdog_limit = 2_000_000;
    h.seed_from_simulator();
    h.open_captures("top_reset_one");
    h.a.mem.set_latency(80, 80, 30);
    h.b.mem.set_latency(80, 80, 30);
    h.set_lossy();

    h.reset_for(8);
    h.bring_up();
    h.a.create_cq(1, 12);
    h.b.create_cq(1, 12);

    // A reset in mid-traffic, then fresh pairs to completion
    connect_pairs(0);
    post_traffic();
    reset_midway(0);
    connect_pairs(1);
    post_traffic();
    h.wait_quiet(600_000);

    // B reset in mid-traffic, then fresh pairs to completion
    post_traffic();
    reset_midway(1);
    connect_pairs(2);
    post_traffic();
    h.wait_quiet(600_000);

    $display("top_reset_one: frames cut by the resets A %0d B %0d, stale frames dropped A %0d B %0d",
             h.link.a_to_b.sink.cut_frames, h.link.b_to_a.sink.cut_frames,
             h.a.model.stale_frames, h.b.model.stale_frames);
    h.finish();
  end

endmodule
