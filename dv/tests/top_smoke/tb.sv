// ----------------------------------------------------------------------------
// tb.sv
// Bring-up, registers, counters and reset in traffic
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;
  import dn_model_pkg::*;

  dn_harness h ();

  typedef struct {
    bit [19:0] offset;
    bit [31:0] reset_value;
    bit [31:0] mask;
  } register_t;

  localparam bit [31:0] ID_VALUE        = 32'h444e_0100;
  localparam bit [19:0] REG_ID          = 20'h00000;
  localparam bit [19:0] REG_STATUS      = 20'h00008;
  localparam bit [19:0] REG_CLASS_W0    = 20'h00060;

  register_t registers[$];

  // ==========================================================================
  // Register table of the specification
  // ==========================================================================
  function automatic void add(bit [19:0] offset, bit [31:0] reset_value, bit [31:0] mask);
    register_t entry;
    entry.offset      = offset;
    entry.reset_value = reset_value;
    entry.mask        = mask;
    registers.push_back(entry);
  endfunction

  function automatic void build_table();
    add(20'h00010, 0, 32'hffff_ff80);
    add(20'h00014, 0, 32'hffff_ffff);
    add(20'h00018, 0, 32'hffff_ffe0);
    add(20'h0001c, 0, 32'hffff_ffff);
    add(20'h00020, 0, 32'hffff_ff80);
    add(20'h00024, 0, 32'hffff_ffff);
    add(20'h00028, 0, 32'hffff_ff80);
    add(20'h0002c, 0, 32'hffff_ffff);
    add(20'h00030, 0, 32'hffff_fff0);
    add(20'h00034, 0, 32'hffff_ffff);
    add(20'h00038, 0, 32'h0001_03ff);
    add(20'h0003c, 0, 32'h0000_ffff);
    add(20'h00040, 0, 32'hffff_ffff);
    add(20'h00044, 0, 32'h0000_ffff);
    add(20'h00048, 0, 32'hffff_ffff);
    for (int w = 0; w < 4; w++) begin
      add(20'h00050 + 20'(4 * w), 0, 32'hffff_ffff);
    end
    for (int c = 0; c < 8; c++) begin
      add(20'h00060 + 20'(4 * c), 4096, 32'h0000_ffff);
      add(20'h000a0 + 20'(4 * c), 192, 32'h0000_03ff);
    end
    add(20'h00080, 128, 32'h0000_00ff);
    add(20'h00084, 176, 32'h0000_03ff);
    add(20'h00088, 4, 32'h0000_00ff);
    add(20'h0008c, 16, 32'h0000_00ff);
    add(20'h00090, 1024, 32'h0000_ffff);
    add(20'h00094, 8, 32'h0000_00ff);
    for (int n = 0; n < 6; n++) begin
      add(20'h00100 + 20'(4 * n), 0, 32'hffff_ffff);
    end
    for (int v = 0; v < 64; v += 21) begin
      add(20'h02000 + 20'(16 * v), 0, 32'hffff_fffc);
      add(20'h02004 + 20'(16 * v), 0, 32'hffff_ffff);
      add(20'h02008 + 20'(16 * v), 0, 32'hffff_ffff);
      add(20'h0200c + 20'(16 * v), 0, 32'h0000_0001);
    end
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  task automatic expect_read(int side, bit [19:0] offset, bit [31:0] mask, bit [31:0] value,
                             string what);
    bit [31:0] seen;
    if (side) begin
      h.b.reg_read(offset, seen);
    end else begin
      h.a.reg_read(offset, seen);
    end
    if ((seen & mask) != (value & mask)) begin
      $error("%s register %05h (%s) reads %08h, expected %08h under %08h", side ? "B" : "A",
             offset, what, seen, value, mask);
    end
  endtask

  task automatic check_reset_values(int side);
    expect_read(side, REG_ID, 32'hffff_ffff, ID_VALUE, "ID");
    expect_read(side, 20'h00004, 32'hffff_ffff, 0, "CTRL");
    expect_read(side, REG_STATUS, 32'h0000_0003, 32'h1, "STATUS");
    expect_read(side, 20'h0011c, 32'hffff_ffff, 0, "CMD_STATUS");
    expect_read(side, 20'h00118, 32'hffff_ffff, 0, "CMD_OP reads zero");
    for (int d = 0; d < 5; d++) begin
      expect_read(side, 20'h01000 + 20'(4 * d), 32'hffff_ffff, 0, "doorbell reads zero");
    end
    foreach (registers[r]) begin
      expect_read(side, registers[r].offset, 32'hffff_ffff, registers[r].reset_value,
                  "reset value");
    end
    for (int n = 0; n < 16; n++) begin
      expect_read(side, 20'h00200 + 20'(4 * n), 32'hffff_ffff,
                  (n == 1 || n == 5) ? 32'(h.stale_frames(side)) : 0, "counter after reset");
    end
  endtask

  task automatic check_unmapped(int side);
    bit [19:0] holes[$];
    holes = '{20'h0000c, 20'h0004c, 20'h00098, 20'h00120, 20'h00300, 20'h01100, 20'h02400,
              20'h03000, 20'hffffc};
    foreach (holes[i]) begin
      if (side) begin
        h.b.reg_write(holes[i], 32'hffff_ffff);
      end else begin
        h.a.reg_write(holes[i], 32'hffff_ffff);
      end
      expect_read(side, holes[i], 32'hffff_ffff, 0, "unmapped");
    end
  endtask

  // Each read-write register keeps what is written under its field mask.
  task automatic check_read_write(int side);
    bit [31:0] value;
    bit [1:0]  resp;
    foreach (registers[r]) begin
      value = 32'(h.random.next64()) & registers[r].mask;
      if (side) begin
        h.b.reg_write(registers[r].offset, value);
      end else begin
        h.a.reg_write(registers[r].offset, value);
      end
      expect_read(side, registers[r].offset, registers[r].mask, value, "written value");
      if (side) begin
        h.b.reg_write(registers[r].offset, registers[r].reset_value);
      end else begin
        h.a.reg_write(registers[r].offset, registers[r].reset_value);
      end
    end

    // one byte strobe writes one byte
    if (side) begin
      h.b.axil.write32_resp(REG_CLASS_W0, 32'habcd_ef56, 4'b0001, resp);
    end else begin
      h.a.axil.write32_resp(REG_CLASS_W0, 32'habcd_ef56, 4'b0001, resp);
    end
    expect_read(side, REG_CLASS_W0, 32'h0000_ffff, 32'h0000_1056, "byte strobe");
    if (side) begin
      h.b.reg_write(REG_CLASS_W0, 4096);
    end else begin
      h.a.reg_write(REG_CLASS_W0, 4096);
    end
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================
  task automatic small_traffic(int unsigned first_qpn, int unsigned wqes);
    dn_qp_config cfg_a;
    dn_qp_config cfg_b;
    for (int unsigned i = 0; i < 4; i++) begin
      cfg_a = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, 24'(100 * i), 24'(7 * i), 1);
      cfg_b = h.pair_config(3'(PMTU_1024 + i % 3), i % 2, 24'(7 * i), 24'(100 * i), 1);
      h.connect(first_qpn + i, first_qpn + 64 + i, cfg_a, cfg_b);
    end
    for (int unsigned w = 0; w < wqes; w++) begin
      for (int unsigned i = 0; i < 4; i++) begin
        h.post_random(0, first_qpn + i, first_qpn + 64 + i, 1'b0, 6000);
        h.post_random(1, first_qpn + 64 + i, first_qpn + i, 1'b0, 6000);
      end
    end
    for (int unsigned i = 0; i < 4; i++) begin
      h.a.ring_sq(first_qpn + i);
      h.b.ring_sq(first_qpn + 64 + i);
    end
  endtask

  // Reset during traffic with a read and a write presented in the first cycle
  // after rst falls; both must be taken together when initialization ends.
  task automatic reset_with_access();
    bit [31:0]   data;
    bit [1:0]    read_resp;
    bit [1:0]    write_resp;
    int unsigned read_cycles;
    int unsigned write_cycles;
    logic [31:0] value;

    @(posedge h.clk);
    h.rst <= 1'b1;
    repeat (5) @(posedge h.clk);
    h.rst <= 1'b0;
    h.forget_all();
    fork
      begin
        h.a.axil.read32_immediate(REG_ID, value, read_resp, read_cycles);
        data = value;
      end
      h.a.axil.write32_immediate(REG_CLASS_W0, 32'h0000_2345, write_resp, write_cycles);
    join
    if (data != ID_VALUE || read_resp != 0 || write_resp != 0) begin
      $error("first access after reset: ID %08h, responses %0d and %0d", data, read_resp,
             write_resp);
    end
    if (read_cycles != write_cycles || read_cycles > 2049) begin
      $error("first access after reset taken after %0d (read) and %0d (write) cycles",
             read_cycles, write_cycles);
    end
    $display("top_smoke: first access after reset accepted after %0d cycles", read_cycles);
    expect_read(0, REG_CLASS_W0, 32'hffff_ffff, 32'h0000_2345, "write in the first cycle");
    h.a.reg_write(REG_CLASS_W0, 4096);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    h.test_name      = "top_smoke";
    h.watchdog_limit = 600_000;
    build_table();
    h.seed_from_simulator();
    h.open_captures("top_smoke");
    h.a.axil.set_delays(2);
    h.b.axil.set_delays(3);
    h.reset_for(8);

    // registers after reset, then read and write
    h.a.wait_init();
    h.b.wait_init();
    for (int side = 0; side < 2; side++) begin
      check_reset_values(side);
      check_unmapped(side);
      check_read_write(side);
    end

    // traffic and counters
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    small_traffic(40, 4);
    h.wait_quiet(300_000);
    h.check_counters();

    // reset in mid-traffic, then everything again
    small_traffic(140, 8);
    h.link.a_to_b.sink.wait_frames(h.link.a_to_b.sink.frame_count + 6);
    reset_with_access();
    h.b.wait_init();
    h.link.wait_idle();
    $display("top_smoke: frames on the link at the reset, toward A %0d, toward B %0d",
             h.stale_frames(0), h.stale_frames(1));
    for (int side = 0; side < 2; side++) begin
      check_reset_values(side);
    end
    h.bring_up();
    h.a.create_cq(1, 10);
    h.b.create_cq(1, 10);
    small_traffic(240, 3);
    h.wait_quiet(300_000);
    h.check_counters();
    h.finish();
  end

endmodule
