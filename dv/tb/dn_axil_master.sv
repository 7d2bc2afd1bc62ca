// ----------------------------------------------------------------------------
// dn_axil_master.sv
// AXI4-Lite register master with random channel delays
// ----------------------------------------------------------------------------
module dn_axil_master
  import dn_tb_pkg::*;
#(
  parameter int              ADDR_WIDTH = 20,
  parameter longint unsigned SEED       = 1
) (
  input  wire                  clk,
  input  wire                  rst,

  output logic                 m_axil_awvalid,
  input  wire                  m_axil_awready,
  output logic [ADDR_WIDTH-1:0] m_axil_awaddr,
  output logic                 m_axil_wvalid,
  input  wire                  m_axil_wready,
  output logic [31:0]          m_axil_wdata,
  output logic [3:0]           m_axil_wstrb,
  input  wire                  m_axil_bvalid,
  output logic                 m_axil_bready,
  input  wire [1:0]            m_axil_bresp,

  output logic                 m_axil_arvalid,
  input  wire                  m_axil_arready,
  output logic [ADDR_WIDTH-1:0] m_axil_araddr,
  input  wire                  m_axil_rvalid,
  output logic                 m_axil_rready,
  input  wire [31:0]           m_axil_rdata,
  input  wire [1:0]            m_axil_rresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  dn_rand          random     = new(SEED);
  int unsigned     delay_max  = 0;
  bit              write_busy = 0;
  bit              read_busy  = 0;
  longint unsigned write_count = 0;
  longint unsigned read_count  = 0;

  initial begin
    m_axil_awvalid <= 1'b0;
    m_axil_awaddr  <= '0;
    m_axil_wvalid  <= 1'b0;
    m_axil_wdata   <= '0;
    m_axil_wstrb   <= '0;
    m_axil_bready  <= 1'b0;
    m_axil_arvalid <= 1'b0;
    m_axil_araddr  <= '0;
    m_axil_rready  <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  function automatic void set_delays(int unsigned maximum);
    delay_max = maximum;
  endfunction

  function automatic void reseed(longint unsigned seed);
    random.reseed(seed);
  endfunction

  task automatic idle_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Write
  // --------------------------------------------------------------------------
  task automatic write32_resp(input  logic [ADDR_WIDTH-1:0] addr,
                              input  logic [31:0]           data,
                              input  logic [3:0]            strb,
                              output logic [1:0]            resp);
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned b_delay;

    while (write_busy || rst) begin
      @(posedge clk);
    end
    write_busy = 1'b1;
    aw_delay   = random.range(0, delay_max);
    w_delay    = random.range(0, delay_max);
    b_delay    = random.range(0, delay_max);

    // Address and data go out independently.
    fork
      begin
        repeat (aw_delay) @(posedge clk);
        @(posedge clk);
        m_axil_awvalid <= 1'b1;
        m_axil_awaddr  <= addr;
        do @(posedge clk); while (m_axil_awready !== 1'b1);
        m_axil_awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge clk);
        @(posedge clk);
        m_axil_wvalid <= 1'b1;
        m_axil_wdata  <= data;
        m_axil_wstrb  <= strb;
        do @(posedge clk); while (m_axil_wready !== 1'b1);
        m_axil_wvalid <= 1'b0;
      end
      begin
        repeat (b_delay) @(posedge clk);
        @(posedge clk);
        m_axil_bready <= 1'b1;
        do @(posedge clk); while (m_axil_bvalid !== 1'b1);
        resp = m_axil_bresp;
        m_axil_bready <= 1'b0;
      end
    join
    write_count++;
    write_busy = 1'b0;
  endtask

  task automatic write32(input logic [ADDR_WIDTH-1:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write32_resp(addr, data, 4'hf, resp);
    if (resp !== RESP_OKAY) begin
      $error("%m: write %h to %h answered %b", data, addr, resp);
    end
  endtask

  // --------------------------------------------------------------------------
  // Read
  // --------------------------------------------------------------------------
  task automatic read32_resp(input  logic [ADDR_WIDTH-1:0] addr,
                             output logic [31:0]           data,
                             output logic [1:0]            resp);
    int unsigned ar_delay;
    int unsigned r_delay;

    while (read_busy || rst) begin
      @(posedge clk);
    end
    read_busy = 1'b1;
    ar_delay  = random.range(0, delay_max);
    r_delay   = random.range(0, delay_max);

    fork
      begin
        repeat (ar_delay) @(posedge clk);
        @(posedge clk);
        m_axil_arvalid <= 1'b1;
        m_axil_araddr  <= addr;
        do @(posedge clk); while (m_axil_arready !== 1'b1);
        m_axil_arvalid <= 1'b0;
      end
      begin
        repeat (r_delay) @(posedge clk);
        @(posedge clk);
        m_axil_rready <= 1'b1;
        do @(posedge clk); while (m_axil_rvalid !== 1'b1);
        data = m_axil_rdata;
        resp = m_axil_rresp;
        m_axil_rready <= 1'b0;
      end
    join
    read_count++;
    read_busy = 1'b0;
  endtask

  task automatic read32(input logic [ADDR_WIDTH-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read32_resp(addr, data, resp);
    if (resp !== RESP_OKAY) begin
      $error("%m: read of %h answered %b", addr, resp);
    end
    if ($isunknown(data)) begin
      $error("%m: read of %h returned X", addr);
    end
  endtask

  // --------------------------------------------------------------------------
  // Immediate access
  // --------------------------------------------------------------------------
  // Called at a clock edge, these drive address, data and the response ready
  // at once and hold them, so an access can be presented in the very cycle a
  // reset ends. cycles returns the edges until the address was accepted.
  task automatic write32_immediate(input  logic [ADDR_WIDTH-1:0] addr,
                                   input  logic [31:0]           data,
                                   output logic [1:0]            resp,
                                   output int unsigned           cycles);
    bit address_done;
    bit data_done;

    write_busy     = 1'b1;
    m_axil_awvalid <= 1'b1;
    m_axil_awaddr  <= addr;
    m_axil_wvalid  <= 1'b1;
    m_axil_wdata   <= data;
    m_axil_wstrb   <= 4'hf;
    m_axil_bready  <= 1'b1;
    address_done   = 1'b0;
    data_done      = 1'b0;
    cycles         = 0;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (!address_done) begin
        cycles++;
      end
      if (!rst && m_axil_awvalid && m_axil_awready === 1'b1) begin
        address_done = 1'b1;
        m_axil_awvalid <= 1'b0;
      end
      if (!rst && m_axil_wvalid && m_axil_wready === 1'b1) begin
        data_done = 1'b1;
        m_axil_wvalid <= 1'b0;
      end
    end
    do @(posedge clk); while (m_axil_bvalid !== 1'b1);
    resp = m_axil_bresp;
    m_axil_bready <= 1'b0;
    write_count++;
    write_busy = 1'b0;
  endtask

  task automatic read32_immediate(input  logic [ADDR_WIDTH-1:0] addr,
                                  output logic [31:0]           data,
                                  output logic [1:0]            resp,
                                  output int unsigned           cycles);
    read_busy      = 1'b1;
    m_axil_arvalid <= 1'b1;
    m_axil_araddr  <= addr;
    m_axil_rready  <= 1'b1;
    cycles         = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (rst || m_axil_arready !== 1'b1);
    m_axil_arvalid <= 1'b0;
    while (m_axil_rvalid !== 1'b1) begin
      @(posedge clk);
    end
    data = m_axil_rdata;
    resp = m_axil_rresp;
    m_axil_rready <= 1'b0;
    read_count++;
    read_busy = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Slave rules
  // --------------------------------------------------------------------------
  a_outputs_known :
  assert property (@(posedge clk) disable iff (rst)
                   !$isunknown({m_axil_awready, m_axil_wready, m_axil_bvalid,
                                m_axil_arready, m_axil_rvalid}))
  else $error("%m: X on a slave valid or ready");

  a_b_held :
  assert property (@(posedge clk) disable iff (rst)
                   m_axil_bvalid && !m_axil_bready |=> m_axil_bvalid && $stable(m_axil_bresp))
  else $error("%m: B dropped or changed before ready");

  a_r_held :
  assert property (@(posedge clk) disable iff (rst)
                   m_axil_rvalid && !m_axil_rready |=>
                   m_axil_rvalid && $stable({m_axil_rdata, m_axil_rresp}))
  else $error("%m: R dropped or changed before ready");

endmodule
