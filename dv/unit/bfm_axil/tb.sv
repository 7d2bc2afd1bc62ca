// ----------------------------------------------------------------------------
// tb.sv
// AXI4-Lite master against a register slave
// ----------------------------------------------------------------------------
module tb;

  import dn_tb_pkg::*;

  localparam int          ADDR_WIDTH = 20;
  localparam int          REGISTERS  = 64;
  localparam logic [1:0]  RESP_OKAY  = 2'b00;
  localparam logic [1:0]  RESP_SLVERR = 2'b10;

  logic                  clk = 1'b0;
  logic                  rst = 1'b1;
  logic                  awvalid;
  logic                  awready;
  logic [ADDR_WIDTH-1:0] awaddr;
  logic                  wvalid;
  logic                  wready;
  logic [31:0]           wdata;
  logic [3:0]            wstrb;
  logic                  bvalid;
  logic                  bready;
  logic [1:0]            bresp;
  logic                  arvalid;
  logic                  arready;
  logic [ADDR_WIDTH-1:0] araddr;
  logic                  rvalid;
  logic                  rready;
  logic [31:0]           rdata;
  logic [1:0]            rresp;

  int unsigned           failures = 0;

  always #5 clk = !clk;

  dn_axil_master #(
    .SEED (31)
  ) master (
    .clk            (clk),
    .rst            (rst),
    .m_axil_awvalid (awvalid),
    .m_axil_awready (awready),
    .m_axil_awaddr  (awaddr),
    .m_axil_wvalid  (wvalid),
    .m_axil_wready  (wready),
    .m_axil_wdata   (wdata),
    .m_axil_wstrb   (wstrb),
    .m_axil_bvalid  (bvalid),
    .m_axil_bready  (bready),
    .m_axil_bresp   (bresp),
    .m_axil_arvalid (arvalid),
    .m_axil_arready (arready),
    .m_axil_araddr  (araddr),
    .m_axil_rvalid  (rvalid),
    .m_axil_rready  (rready),
    .m_axil_rdata   (rdata),
    .m_axil_rresp   (rresp)
  );

  // --------------------------------------------------------------------------
  // Register slave with random ready
  // --------------------------------------------------------------------------
  dn_rand                random_slave = new(32);
  logic [31:0]           registers[REGISTERS];
  bit                    have_address;
  bit                    have_data;
  logic [ADDR_WIDTH-1:0] write_address;
  logic [31:0]           write_data;
  logic [3:0]            write_strobes;

  function automatic bit mapped(logic [ADDR_WIDTH-1:0] addr);
    return addr < REGISTERS * 4;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      awready      <= 1'b0;
      wready       <= 1'b0;
      bvalid       <= 1'b0;
      bresp        <= RESP_OKAY;
      arready      <= 1'b0;
      rvalid       <= 1'b0;
      rdata        <= '0;
      rresp        <= RESP_OKAY;
      have_address = 1'b0;
      have_data    = 1'b0;
      foreach (registers[i]) begin
        registers[i] = '0;
      end
    end else begin
      if (awvalid && awready) begin
        have_address  = 1'b1;
        write_address = awaddr;
      end
      if (wvalid && wready) begin
        have_data     = 1'b1;
        write_data    = wdata;
        write_strobes = wstrb;
      end
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if (have_address && have_data && (!bvalid || bready)) begin
        if (mapped(write_address)) begin
          for (int lane = 0; lane < 4; lane++) begin
            if (write_strobes[lane]) begin
              registers[write_address[7:2]][8*lane+:8] = write_data[8*lane+:8];
            end
          end
        end
        bvalid       <= 1'b1;
        bresp        <= mapped(write_address) ? RESP_OKAY : RESP_SLVERR;
        have_address = 1'b0;
        have_data    = 1'b0;
      end
      awready <= !have_address && random_slave.percent(50);
      wready  <= !have_data && random_slave.percent(50);

      if (rvalid && rready) begin
        rvalid <= 1'b0;
      end
      if (arvalid && arready) begin
        rvalid  <= 1'b1;
        rdata   <= mapped(araddr) ? registers[araddr[7:2]] : 32'hdead_beef;
        rresp   <= mapped(araddr) ? RESP_OKAY : RESP_SLVERR;
        arready <= 1'b0;
      end else begin
        arready <= !rvalid && !arready && random_slave.percent(50);
      end
    end
  end

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    logic [31:0] expected[REGISTERS];
    logic [31:0] value;
    logic [1:0]  resp;
    static dn_rand random = new(33);

    repeat (5) @(posedge clk);
    rst <= 1'b0;

    foreach (expected[i]) begin
      expected[i] = '0;
    end

    // random writes and reads with random channel delays
    master.set_delays(4);
    for (int i = 0; i < 400; i++) begin
      int unsigned index;
      index = random.below(REGISTERS);
      if (random.percent(50)) begin
        value = 32'(random.next64());
        master.write32(ADDR_WIDTH'(index * 4), value);
        expected[index] = value;
      end else begin
        master.read32(ADDR_WIDTH'(index * 4), value);
        if (value !== expected[index]) begin
          fail($sformatf("register %0d read %h, expected %h", index, value, expected[index]));
        end
      end
    end

    // strobes and error responses
    master.write32_resp(ADDR_WIDTH'(8), 32'h1122_3344, 4'b0101, resp);
    expected[2] = {expected[2][31:24], 8'h22, expected[2][15:8], 8'h44};
    master.read32(ADDR_WIDTH'(8), value);
    if (resp !== RESP_OKAY || value !== expected[2]) begin
      fail($sformatf("strobed write gave %h", value));
    end
    master.write32_resp(ADDR_WIDTH'(20'h8_0000), 32'h0, 4'hf, resp);
    if (resp !== RESP_SLVERR) begin
      fail("unmapped write not answered SLVERR");
    end
    master.read32_resp(ADDR_WIDTH'(20'h8_0000), value, resp);
    if (resp !== RESP_SLVERR) begin
      fail("unmapped read not answered SLVERR");
    end

    // concurrent callers are serialised
    fork
      master.write32(ADDR_WIDTH'(12), 32'haaaa_0001);
      master.write32(ADDR_WIDTH'(16), 32'hbbbb_0002);
      master.read32(ADDR_WIDTH'(0), value);
    join
    master.read32(ADDR_WIDTH'(12), value);
    if (value !== 32'haaaa_0001) begin
      fail("concurrent write to 12 lost");
    end
    master.read32(ADDR_WIDTH'(16), value);
    if (value !== 32'hbbbb_0002) begin
      fail("concurrent write to 16 lost");
    end

    $display("bfm_axil: %0d writes, %0d reads", master.write_count, master.read_count);
    if (failures == 0) begin
      $display("PASS");
    end else begin
      $error("FAIL: %0d failures", failures);
    end
    $finish;
  end

  initial begin
    #2000000;
    $error("FAIL: time-out");
    $finish;
  end

endmodule
