// ----------------------------------------------------------------------------
// dn_side.sv
// One engine with its host memory and driver
// ----------------------------------------------------------------------------
module dn_side
  import dn_tb_pkg::*;
  import dn_roce_pkg::*;
  import dn_model_pkg::*;
#(
  parameter longint unsigned SEED = 1,
  parameter int              SIDE = 0
) (
  input  wire            clk,
  input  wire            rst,

  output wire            m_axis_tx_tvalid,
  input  wire            m_axis_tx_tready,
  output wire [1023:0]   m_axis_tx_tdata,
  output wire [127:0]    m_axis_tx_tkeep,
  output wire            m_axis_tx_tlast,

  input  wire            s_axis_rx_tvalid,
  output wire            s_axis_rx_tready,
  input  wire [1023:0]   s_axis_rx_tdata,
  input  wire [127:0]    s_axis_rx_tkeep,
  input  wire            s_axis_rx_tlast,
  input  wire            s_axis_rx_tuser
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam bit [19:0] REG_ID           = 20'h00000;
  localparam bit [19:0] REG_CTRL         = 20'h00004;
  localparam bit [19:0] REG_STATUS       = 20'h00008;
  localparam bit [19:0] REG_QPC_BASE_LO  = 20'h00010;
  localparam bit [19:0] REG_MPT_BASE_LO  = 20'h00018;
  localparam bit [19:0] REG_MTT_BASE_LO  = 20'h00020;
  localparam bit [19:0] REG_RRE_BASE_LO  = 20'h00028;
  localparam bit [19:0] REG_EQ_BASE_LO   = 20'h00030;
  localparam bit [19:0] REG_EQ_CTRL      = 20'h00038;
  localparam bit [19:0] REG_MAC_LO       = 20'h00040;
  localparam bit [19:0] REG_MAC_HI       = 20'h00044;
  localparam bit [19:0] REG_IPV4         = 20'h00048;
  localparam bit [19:0] REG_IPV6_0       = 20'h00050;
  localparam bit [19:0] REG_ACK_REQ_INTV = 20'h0008c;
  localparam bit [19:0] REG_TIMER_TICK   = 20'h00090;
  localparam bit [19:0] REG_ACK_COALESCE = 20'h00094;
  localparam bit [19:0] REG_CMD_ARG0     = 20'h00100;
  localparam bit [19:0] REG_CMD_OP       = 20'h00118;
  localparam bit [19:0] REG_CMD_STATUS   = 20'h0011c;
  localparam bit [19:0] REG_COUNTER0     = 20'h00200;
  localparam bit [19:0] REG_DB_SQ        = 20'h01000;
  localparam bit [19:0] REG_DB_RQ        = 20'h01004;
  localparam bit [19:0] REG_DB_SRQ       = 20'h01008;
  localparam bit [19:0] REG_DB_CQ        = 20'h0100c;

  localparam bit [3:0]  CMD_QP_CREATE    = 4'd1;
  localparam bit [3:0]  CMD_QP_MODIFY    = 4'd2;
  localparam bit [3:0]  CMD_QP_DESTROY   = 4'd3;
  localparam bit [3:0]  CMD_CQ_CREATE    = 4'd5;
  localparam bit [3:0]  CMD_SRQ_CREATE   = 4'd7;
  localparam bit [3:0]  CMD_SRQ_DESTROY  = 4'd8;

  localparam int unsigned INIT_CYCLES    = 2048;
  localparam int unsigned COMMAND_CYCLES = 100000;

  // ==========================================================================
  // Host address map
  // ==========================================================================
  localparam longint unsigned HOST_BASE  = SIDE ? 64'h20_0000_0000 : 64'h10_0000_0000;
  localparam longint unsigned QPC_BASE   = HOST_BASE + 64'h0000_0000;
  localparam longint unsigned MPT_BASE   = HOST_BASE + 64'h0100_0000;
  localparam longint unsigned MTT_BASE   = HOST_BASE + 64'h0400_0000;
  localparam longint unsigned RRE_BASE   = HOST_BASE + 64'h0800_0000;
  localparam longint unsigned EQ_BASE    = HOST_BASE + 64'h0900_0000;
  localparam longint unsigned IRQ_BASE   = 64'h0;
  localparam longint unsigned HEAP_BASE  = HOST_BASE + 64'h1000_0000;
  localparam longint unsigned VA_BASE    = SIDE ? 64'h7000_0000_0000 : 64'h6000_0000_0000;
  localparam int unsigned     EQ_LOG     = 8;

  // ==========================================================================
  // Engine and host models
  // ==========================================================================
  wire          axi_awvalid;
  wire          axi_awready;
  wire [7:0]    axi_awid;
  wire [63:0]   axi_awaddr;
  wire [7:0]    axi_awlen;
  wire [2:0]    axi_awsize;
  wire [1:0]    axi_awburst;
  wire          axi_wvalid;
  wire          axi_wready;
  wire [1023:0] axi_wdata;
  wire [127:0]  axi_wstrb;
  wire          axi_wlast;
  wire          axi_bvalid;
  wire          axi_bready;
  wire [7:0]    axi_bid;
  wire [1:0]    axi_bresp;
  wire          axi_arvalid;
  wire          axi_arready;
  wire [7:0]    axi_arid;
  wire [63:0]   axi_araddr;
  wire [7:0]    axi_arlen;
  wire [2:0]    axi_arsize;
  wire [1:0]    axi_arburst;
  wire          axi_rvalid;
  wire          axi_rready;
  wire [7:0]    axi_rid;
  wire [1023:0] axi_rdata;
  wire [1:0]    axi_rresp;
  wire          axi_rlast;

  wire          axil_awvalid;
  wire          axil_awready;
  wire [19:0]   axil_awaddr;
  wire          axil_wvalid;
  wire          axil_wready;
  wire [31:0]   axil_wdata;
  wire [3:0]    axil_wstrb;
  wire          axil_bvalid;
  wire          axil_bready;
  wire [1:0]    axil_bresp;
  wire          axil_arvalid;
  wire          axil_arready;
  wire [19:0]   axil_araddr;
  wire          axil_rvalid;
  wire          axil_rready;
  wire [31:0]   axil_rdata;
  wire [1:0]    axil_rresp;

  dn_rnic rnic (
    .clk              (clk),
    .rst              (rst),
    .s_axil_awvalid   (axil_awvalid),
    .s_axil_awready   (axil_awready),
    .s_axil_awaddr    (axil_awaddr),
    .s_axil_wvalid    (axil_wvalid),
    .s_axil_wready    (axil_wready),
    .s_axil_wdata     (axil_wdata),
    .s_axil_wstrb     (axil_wstrb),
    .s_axil_bvalid    (axil_bvalid),
    .s_axil_bready    (axil_bready),
    .s_axil_bresp     (axil_bresp),
    .s_axil_arvalid   (axil_arvalid),
    .s_axil_arready   (axil_arready),
    .s_axil_araddr    (axil_araddr),
    .s_axil_rvalid    (axil_rvalid),
    .s_axil_rready    (axil_rready),
    .s_axil_rdata     (axil_rdata),
    .s_axil_rresp     (axil_rresp),
    .m_axi_awvalid    (axi_awvalid),
    .m_axi_awready    (axi_awready),
    .m_axi_awid       (axi_awid),
    .m_axi_awaddr     (axi_awaddr),
    .m_axi_awlen      (axi_awlen),
    .m_axi_awsize     (axi_awsize),
    .m_axi_awburst    (axi_awburst),
    .m_axi_wvalid     (axi_wvalid),
    .m_axi_wready     (axi_wready),
    .m_axi_wdata      (axi_wdata),
    .m_axi_wstrb      (axi_wstrb),
    .m_axi_wlast      (axi_wlast),
    .m_axi_bvalid     (axi_bvalid),
    .m_axi_bready     (axi_bready),
    .m_axi_bid        (axi_bid),
    .m_axi_bresp      (axi_bresp),
    .m_axi_arvalid    (axi_arvalid),
    .m_axi_arready    (axi_arready),
    .m_axi_arid       (axi_arid),
    .m_axi_araddr     (axi_araddr),
    .m_axi_arlen      (axi_arlen),
    .m_axi_arsize     (axi_arsize),
    .m_axi_arburst    (axi_arburst),
    .m_axi_rvalid     (axi_rvalid),
    .m_axi_rready     (axi_rready),
    .m_axi_rid        (axi_rid),
    .m_axi_rdata      (axi_rdata),
    .m_axi_rresp      (axi_rresp),
    .m_axi_rlast      (axi_rlast),
    .m_axis_tx_tvalid (m_axis_tx_tvalid),
    .m_axis_tx_tready (m_axis_tx_tready),
    .m_axis_tx_tdata  (m_axis_tx_tdata),
    .m_axis_tx_tkeep  (m_axis_tx_tkeep),
    .m_axis_tx_tlast  (m_axis_tx_tlast),
    .s_axis_rx_tvalid (s_axis_rx_tvalid),
    .s_axis_rx_tready (s_axis_rx_tready),
    .s_axis_rx_tdata  (s_axis_rx_tdata),
    .s_axis_rx_tkeep  (s_axis_rx_tkeep),
    .s_axis_rx_tlast  (s_axis_rx_tlast),
    .s_axis_rx_tuser  (s_axis_rx_tuser)
  );

  dn_axi_mem #(
    .SEED (SEED + 11)
  ) mem (
    .clk           (clk),
    .rst           (rst),
    .s_axi_awvalid (axi_awvalid),
    .s_axi_awready (axi_awready),
    .s_axi_awid    (axi_awid),
    .s_axi_awaddr  (axi_awaddr),
    .s_axi_awlen   (axi_awlen),
    .s_axi_awsize  (axi_awsize),
    .s_axi_awburst (axi_awburst),
    .s_axi_wvalid  (axi_wvalid),
    .s_axi_wready  (axi_wready),
    .s_axi_wdata   (axi_wdata),
    .s_axi_wstrb   (axi_wstrb),
    .s_axi_wlast   (axi_wlast),
    .s_axi_bvalid  (axi_bvalid),
    .s_axi_bready  (axi_bready),
    .s_axi_bid     (axi_bid),
    .s_axi_bresp   (axi_bresp),
    .s_axi_arvalid (axi_arvalid),
    .s_axi_arready (axi_arready),
    .s_axi_arid    (axi_arid),
    .s_axi_araddr  (axi_araddr),
    .s_axi_arlen   (axi_arlen),
    .s_axi_arsize  (axi_arsize),
    .s_axi_arburst (axi_arburst),
    .s_axi_rvalid  (axi_rvalid),
    .s_axi_rready  (axi_rready),
    .s_axi_rid     (axi_rid),
    .s_axi_rdata   (axi_rdata),
    .s_axi_rresp   (axi_rresp),
    .s_axi_rlast   (axi_rlast)
  );

  dn_axil_master #(
    .SEED (SEED + 13)
  ) axil (
    .clk            (clk),
    .rst            (rst),
    .m_axil_awvalid (axil_awvalid),
    .m_axil_awready (axil_awready),
    .m_axil_awaddr  (axil_awaddr),
    .m_axil_wvalid  (axil_wvalid),
    .m_axil_wready  (axil_wready),
    .m_axil_wdata   (axil_wdata),
    .m_axil_wstrb   (axil_wstrb),
    .m_axil_bvalid  (axil_bvalid),
    .m_axil_bready  (axil_bready),
    .m_axil_bresp   (axil_bresp),
    .m_axil_arvalid (axil_arvalid),
    .m_axil_arready (axil_arready),
    .m_axil_araddr  (axil_araddr),
    .m_axil_rvalid  (axil_rvalid),
    .m_axil_rready  (axil_rready),
    .m_axil_rdata   (axil_rdata),
    .m_axil_rresp   (axil_rresp)
  );

  // ==========================================================================
  // Driver state
  // ==========================================================================
  typedef struct {
    longint unsigned addr;
    longint unsigned length;
  } span_t;

  typedef struct {
    longint unsigned base;
    int unsigned     log_entries;
    int unsigned     consumer;
    int unsigned     returned;
    bit              phase;
  } cq_t;

  typedef struct {
    longint unsigned sq_base;
    int unsigned     sq_log;
    int unsigned     sq_producer;
    longint unsigned rq_base;
    int unsigned     rq_log;
    int unsigned     rq_producer;
  } qp_rings_t;

  typedef struct {
    longint unsigned base;
    int unsigned     log_entries;
    int unsigned     producer;
  } srq_ring_t;

  dn_model_engine  model         = new(SIDE ? "B" : "A");
  dn_rand          random        = new(SEED + 17);
  longint unsigned heap_next     = HEAP_BASE;
  longint unsigned va_next       = VA_BASE;
  int unsigned     mpt_next      = 1;
  int unsigned     mtt_next      = 0;
  span_t           checked[$];
  cq_t             cqs[int unsigned];
  qp_rings_t       rings[int unsigned];
  srq_ring_t       srq_rings[int unsigned];
  dn_bytes_t       connection[int unsigned];
  string           name          = SIDE ? "B" : "A";
  int unsigned     eq_consumer   = 0;
  bit              eq_phase      = 1'b1;

  // With quick_args set, a command writes only the arguments that differ
  // from those written last, as the argument registers keep their values.
  bit        quick_args = 1'b0;
  bit        args_known = 1'b0;
  bit [31:0] args_written[6];

  // Event entries and interrupt messages written on the host port. Vector 0,
  // the event queue's, keeps its reset address of 0, where nothing else is
  // placed. Programming it here would shift the timing of every test.
  longint unsigned event_writes     = 0;
  longint unsigned interrupt_writes = 0;

  always @(posedge clk) begin
    if (!rst && axi_awvalid === 1'b1 && axi_awready === 1'b1) begin
      if (axi_awaddr >= EQ_BASE && axi_awaddr < EQ_BASE + (EQE_BYTES << EQ_LOG)) begin
        event_writes++;
      end
      if (axi_awaddr == IRQ_BASE) begin
        interrupt_writes++;
      end
    end
  end

  // The engine settings carry over, since configure writes them again.
  function automatic void new_model();
    dn_engine_config settings;
    settings   = model.cfg;
    model      = new(name);
    model.cfg  = settings;
  endfunction

  // Forget every engine object after a reset; host memory keeps its bytes.
  function automatic void forget_objects();
    new_model();
    args_known = 1'b0;
    checked = {};
    cqs.delete();
    rings.delete();
    srq_rings.delete();
    connection.delete();
  endfunction

  // ==========================================================================
  // Host memory helpers
  // ==========================================================================
  function automatic longint unsigned alloc(longint unsigned bytes, longint unsigned align);
    longint unsigned addr;
    addr      = (heap_next + align - 1) / align * align;
    heap_next = addr + bytes;
    return addr;
  endfunction

  function automatic void zero(longint unsigned addr, longint unsigned bytes);
    dn_bytes_t data;
    for (longint unsigned i = 0; i < bytes; i++) begin
      data.push_back(8'h00);
    end
    mem.write_bytes(addr, data);
  endfunction

  // Writes data through a key in host memory and in the model's image.
  function automatic void write_virtual(bit [31:0] key, bit [63:0] va, dn_bytes_t data);
    dn_chunk_t   chunks[$];
    string       why;
    dn_bytes_t   piece;
    int unsigned position;
    if (!model.translate(key, va, data.size(), 0, 1'b0, model.regions[int'(key[31:8])].pd,
                         chunks, why)) begin
      $error("%s write_virtual: %s", name, why);
      return;
    end
    position = 0;
    foreach (chunks[i]) begin
      piece = {};
      for (int unsigned j = 0; j < chunks[i].length; j++) begin
        piece.push_back(data[position + j]);
      end
      mem.write_bytes(chunks[i].addr, piece);
      model.mem.write_bytes(chunks[i].addr, piece);
      position += chunks[i].length;
    end
  endfunction

  function automatic dn_bytes_t random_bytes(longint unsigned length);
    dn_bytes_t       data;
    longint unsigned word;
    for (longint unsigned i = 0; i < length; i++) begin
      if (i % 8 == 0) begin
        word = random.next64();
      end
      data.push_back(byte'(word >> (8 * (i % 8))));
    end
    return data;
  endfunction

  // Registers every byte of a region for the final memory compare.
  function automatic void check_region(dn_model_region region);
    dn_chunk_t chunks[$];
    string     why;
    span_t     span;
    void'(model.translate(region.key(), region.base_va, region.length, 0, 1'b0, region.pd,
                          chunks, why));
    foreach (chunks[i]) begin
      span.addr   = chunks[i].addr;
      span.length = chunks[i].length;
      checked.push_back(span);
    end
  endfunction

  // Returns the number of bytes in which host memory and the model differ.
  function automatic longint unsigned compare_memory(int unsigned report_limit = 8);
    longint unsigned differ;
    byte unsigned    seen;
    byte unsigned    wanted;
    differ = 0;
    foreach (checked[s]) begin
      for (longint unsigned i = 0; i < checked[s].length; i++) begin
        seen   = mem.peek(checked[s].addr + i);
        wanted = model.mem.peek(checked[s].addr + i);
        if (seen != wanted) begin
          if (differ < report_limit) begin
            $error("%s host memory %h holds %02x, the model %02x", name, checked[s].addr + i,
                   seen, wanted);
          end
          differ++;
        end
      end
    end
    return differ;
  endfunction

  // The engine writes back only bytes 64 to 127 of a context line, so the
  // connection segment must still hold what software wrote.
  function automatic int unsigned check_connections();
    int unsigned differ;
    dn_bytes_t   seen;
    differ = 0;
    foreach (connection[q]) begin
      seen = mem.read_bytes(QPC_BASE + QPC_BYTES * q, 64);
      if (seen != connection[q]) begin
        $error("%s QP %0d connection segment was overwritten: %s", name, q,
               bytes_to_hex(seen, 64));
        differ++;
      end
    end
    return differ;
  endfunction

  function automatic void reseed(longint unsigned seed);
    random.reseed(seed);
    mem.reseed(seed + 1);
    axil.reseed(seed + 2);
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic reg_write(bit [19:0] addr, bit [31:0] data);
    axil.write32(addr, data);
  endtask

  task automatic reg_read(bit [19:0] addr, output bit [31:0] data);
    logic [31:0] value;
    axil.read32(addr, value);
    data = value;
  endtask

  task automatic wait_init();
    bit [31:0]   status;
    int unsigned start;
    start  = mem.cycle;
    status = 0;
    while (!status[0]) begin
      reg_read(REG_STATUS, status);
      if (mem.cycle - start > INIT_CYCLES + 200) begin
        $error("%s STATUS.INIT_DONE still 0 after %0d cycles", name, mem.cycle - start);
        return;
      end
    end
  endtask

  // Table bases, addresses and transport settings, then ENABLE.
  task automatic configure();
    longint unsigned eq_ring;
    bit [47:0]       mac;
    mac     = model.cfg.mac;
    eq_ring     = EQ_BASE;
    eq_consumer = 0;
    eq_phase    = 1'b1;
    zero(eq_ring, EQE_BYTES << EQ_LOG);
    reg_write(REG_QPC_BASE_LO,      QPC_BASE[31:0]);
    reg_write(REG_QPC_BASE_LO + 4,  QPC_BASE[63:32]);
    reg_write(REG_MPT_BASE_LO,      MPT_BASE[31:0]);
    reg_write(REG_MPT_BASE_LO + 4,  MPT_BASE[63:32]);
    reg_write(REG_MTT_BASE_LO,      MTT_BASE[31:0]);
    reg_write(REG_MTT_BASE_LO + 4,  MTT_BASE[63:32]);
    reg_write(REG_RRE_BASE_LO,      RRE_BASE[31:0]);
    reg_write(REG_RRE_BASE_LO + 4,  RRE_BASE[63:32]);
    reg_write(REG_EQ_BASE_LO,       eq_ring[31:0]);
    reg_write(REG_EQ_BASE_LO + 4,   eq_ring[63:32]);
    reg_write(REG_EQ_CTRL,          32'h0001_0000 | EQ_LOG);
    reg_write(REG_MAC_LO,           {mac[23:16], mac[31:24], mac[39:32], mac[47:40]});
    reg_write(REG_MAC_HI,           {16'h0, mac[7:0], mac[15:8]});
    reg_write(REG_IPV4,             {model.cfg.ipv4[7:0], model.cfg.ipv4[15:8],
                                     model.cfg.ipv4[23:16], model.cfg.ipv4[31:24]});
    for (int w = 0; w < 4; w++) begin
      bit [31:0] octets;
      octets = model.cfg.ipv6[127-32*w-:32];
      reg_write(REG_IPV6_0 + 20'(4 * w), {octets[7:0], octets[15:8], octets[23:16],
                                          octets[31:24]});
    end
    reg_write(REG_ACK_REQ_INTV,     model.cfg.ack_req_intv);
    reg_write(REG_ACK_COALESCE,     model.cfg.ack_coalesce);
    reg_write(REG_TIMER_TICK,       model.cfg.timer_tick);
    reg_write(REG_CTRL,             32'h1);
  endtask

  // ==========================================================================
  // Commands
  // ==========================================================================
  task automatic command(bit [3:0] op, bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2,
                         bit [31:0] arg3, bit [31:0] arg4, output bit [7:0] status);
    bit [31:0]   value;
    bit [31:0]   args[6];
    int unsigned start;
    args = '{arg0, arg1, arg2, arg3, arg4, 32'h0};
    for (int n = 0; n < 6; n++) begin
      if (!quick_args || !args_known || args[n] != args_written[n]) begin
        reg_write(REG_CMD_ARG0 + 20'(4 * n), args[n]);
        args_written[n] = args[n];
      end
    end
    args_known = 1'b1;
    reg_write(REG_CMD_OP,        {28'h0, op});
    start = mem.cycle;
    do begin
      reg_read(REG_CMD_STATUS, value);
      if (mem.cycle - start > COMMAND_CYCLES) begin
        $error("%s command %0d still busy after %0d cycles", name, op, COMMAND_CYCLES);
        status = 8'hff;
        return;
      end
    end while (value[0]);
    status = value[15:8];
  endtask

  task automatic command_ok(bit [3:0] op, bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2,
                            bit [31:0] arg3, bit [31:0] arg4);
    bit [7:0] status;
    command(op, arg0, arg1, arg2, arg3, arg4, status);
    if (status != 0) begin
      $error("%s command %0d (argument %0d) ended with status %0d", name, op, arg0, status);
    end
  endtask

  // ==========================================================================
  // Objects
  // ==========================================================================
  task automatic create_cq(int unsigned cqn, int unsigned log_entries);
    cq_t cq;
    cq.base        = alloc(CQE_BYTES << log_entries, 4096);
    cq.log_entries = log_entries;
    cq.consumer    = 0;
    cq.returned    = 0;
    cq.phase       = 1'b1;
    zero(cq.base, CQE_BYTES << log_entries);
    cqs[cqn] = cq;
    command_ok(CMD_CQ_CREATE, cqn, cq.base[31:0], cq.base[63:32], log_entries, 0);
  endtask

  task automatic create_srq(int unsigned srqn, int unsigned log_entries);
    srq_ring_t ring;
    ring.base        = alloc(RECV_WQE_BYTES << log_entries, 4096);
    ring.log_entries = log_entries;
    ring.producer    = 0;
    zero(ring.base, RECV_WQE_BYTES << log_entries);
    srq_rings[srqn] = ring;
    model.add_srq(srqn);
    command_ok(CMD_SRQ_CREATE, srqn, ring.base[31:0], ring.base[63:32], log_entries, 0);
  endtask

  // A region of length bytes starting offset bytes into its first page. With
  // scatter set, its pages sit in host memory in reverse order with gaps.
  // Without compare, the final memory compare leaves its bytes out.
  function automatic dn_model_region create_region(longint unsigned length,
                                                   longint unsigned offset = 0,
                                                   bit page_2m = 1'b0,
                                                   bit scatter = 1'b1,
                                                   bit [7:0] access = 8'h8f,
                                                   bit [15:0] pd = 16'd1,
                                                   bit compare = 1'b1);
    dn_model_region  region;
    longint unsigned page;
    int unsigned     count;
    longint unsigned first;

    region         = new();
    page           = page_2m ? PAGE_2M : PAGE_4K;
    count          = int'((offset + length + page - 1) / page);
    va_next        = (va_next + page - 1) / page * page;
    region.index   = mpt_next;
    region.tag     = 8'(mpt_next * 37 + 5);
    region.base_va = va_next + offset;
    region.length  = length;
    region.access  = access;
    region.page_2m = page_2m;
    region.pd      = pd;
    region.mtt_base = mtt_next;
    va_next       += longint'(count) * page + page;
    mpt_next++;
    mtt_next      += count;

    first = alloc(longint'(2 * count) * page, page);
    for (int unsigned i = 0; i < count; i++) begin
      if (scatter) begin
        region.pages.push_back(first + longint'(2 * (count - 1 - i)) * page);
      end else begin
        region.pages.push_back(first + longint'(i) * page);
      end
      mem.write64(MTT_BASE + MTT_BYTES * (region.mtt_base + i), region.pages[i] | 64'h1);
    end
    mem.write_bytes(MPT_BASE + MPT_BYTES * region.index, region.mpt_bytes());
    model.add_region(region);
    if (compare) begin
      check_region(region);
    end
    return region;
  endfunction

  // Rings, context line and responder ring of a QP about to be created
  function automatic void write_context(int unsigned qpn, dn_qp_config cfg);
    qp_rings_t ring;
    dn_bytes_t line;
    ring.sq_log      = cfg.sq_log;
    ring.rq_log      = cfg.rq_log;
    ring.sq_base     = alloc(SEND_WQE_BYTES << cfg.sq_log, 4096);
    ring.rq_base     = alloc(RECV_WQE_BYTES << cfg.rq_log, 4096);
    ring.sq_producer = 0;
    ring.rq_producer = 0;
    cfg.sq_base      = ring.sq_base;
    cfg.rq_base      = ring.rq_base;
    rings[qpn]       = ring;
    line             = cfg.context_bytes();
    mem.write_bytes(QPC_BASE + QPC_BYTES * qpn, line);
    connection[qpn]  = line[0:63];
    zero(RRE_BASE + RRE_QP_BYTES * qpn, RRE_QP_BYTES);
  endfunction

  // Writes the context line, creates the QP and takes it to final_state.
  task automatic create_qp(int unsigned qpn, dn_qp_config cfg, bit [2:0] final_state = QPS_RTS);
    write_context(qpn, cfg);
    void'(model.add_qp(qpn, cfg));

    command_ok(CMD_QP_CREATE, qpn, 0, 0, 0, 0);
    modify_qp(qpn, QPS_INIT, 1'b0, 0, 1'b0, 0);
    if (final_state == QPS_INIT) begin
      return;
    end
    modify_qp(qpn, QPS_RTR, 1'b0, 0, 1'b1, cfg.epsn);
    if (final_state == QPS_RTR) begin
      return;
    end
    modify_qp(qpn, QPS_RTS, 1'b1, cfg.sq_psn, 1'b0, 0);
  endtask

  // A QP_CREATE alone, whose status the model predicts. The context line is
  // written and the model learns of the QP only when it expects success.
  task automatic create_qp_status(int unsigned qpn, dn_qp_config cfg, output bit [7:0] status,
                                  output bit [7:0] expected);
    expected = model.create_qp_status(qpn, 1'b0);
    if (expected == 0) begin
      write_context(qpn, cfg);
      void'(model.add_qp(qpn, cfg));
    end
    command(CMD_QP_CREATE, qpn, 0, 0, 0, 0, status);
  endtask

  task automatic modify_qp(int unsigned qpn, bit [2:0] state, bit set_sq_psn, bit [23:0] sq_psn,
                           bit set_epsn, bit [23:0] epsn);
    bit [31:0] arg1;
    arg1 = {22'h0, set_epsn, set_sq_psn, 5'h0, state};
    command_ok(CMD_QP_MODIFY, qpn, arg1, sq_psn, epsn, 0);
    model.set_state(qpn, state);
  endtask

  // A QP_MODIFY whose status the model predicts. The model takes the new
  // state and PSNs only when it expects the command to succeed.
  task automatic modify_qp_status(int unsigned qpn, bit [2:0] state, bit set_sq_psn,
                                  bit [23:0] sq_psn, bit set_epsn, bit [23:0] epsn,
                                  output bit [7:0] status, output bit [7:0] expected);
    bit [31:0] arg1;
    arg1     = {22'h0, set_epsn, set_sq_psn, 5'h0, state};
    expected = model.modify_status(qpn, state, set_sq_psn, set_epsn);
    command(CMD_QP_MODIFY, qpn, arg1, sq_psn, epsn, 0, status);
    if (expected == 0) begin
      model.modify_psns(qpn, set_sq_psn, sq_psn, set_epsn, epsn);
      model.set_state(qpn, state);
    end
  endtask

  // Rewrites the connection segment in host memory and reloads it.
  task automatic change_connection(int unsigned qpn, dn_qp_config cfg, bit [2:0] state);
    dn_bytes_t line;
    cfg.sq_base = rings[qpn].sq_base;
    cfg.rq_base = rings[qpn].rq_base;
    line = cfg.context_bytes();
    mem.write_bytes(QPC_BASE + QPC_BYTES * qpn, line[0:63]);
    connection[qpn] = line[0:63];
    model.modify_connection(qpn, cfg);
    modify_qp(qpn, state, 1'b0, 0, 1'b0, 0);
  endtask

  // ==========================================================================
  // Work requests
  // ==========================================================================
  function automatic void post_send(int unsigned qpn, dn_send_wqe_t wqe);
    qp_rings_t ring;
    ring = rings[qpn];
    mem.write_bytes(ring.sq_base + SEND_WQE_BYTES * (ring.sq_producer % (1 << ring.sq_log)),
                    pack_send_wqe(wqe));
    model.post_send(qpn, ring.sq_producer, wqe);
    rings[qpn].sq_producer = (ring.sq_producer + 1) % 65536;
  endfunction

  function automatic void post_recv(int unsigned qpn, dn_recv_wqe_t wqe);
    qp_rings_t ring;
    ring = rings[qpn];
    mem.write_bytes(ring.rq_base + RECV_WQE_BYTES * (ring.rq_producer % (1 << ring.rq_log)),
                    pack_recv_wqe(wqe));
    model.post_recv(qpn, ring.rq_producer, wqe);
    rings[qpn].rq_producer = (ring.rq_producer + 1) % 65536;
  endfunction

  function automatic void post_srq(int unsigned srqn, dn_recv_wqe_t wqe);
    srq_ring_t ring;
    ring = srq_rings[srqn];
    mem.write_bytes(ring.base + RECV_WQE_BYTES * (ring.producer % (1 << ring.log_entries)),
                    pack_recv_wqe(wqe));
    model.post_srq(srqn, ring.producer, wqe);
    srq_rings[srqn].producer = (ring.producer + 1) % 65536;
  endfunction

  // The model learns of a doorbell before the engine can act on it.
  task automatic ring_sq(int unsigned qpn);
    model.doorbell_sq(qpn, rings[qpn].sq_producer);
    reg_write(REG_DB_SQ, {16'(rings[qpn].sq_producer), 2'b00, 14'(qpn)});
  endtask

  task automatic ring_rq(int unsigned qpn);
    model.doorbell_rq(qpn, rings[qpn].rq_producer);
    reg_write(REG_DB_RQ, {16'(rings[qpn].rq_producer), 2'b00, 14'(qpn)});
  endtask

  task automatic ring_srq(int unsigned srqn);
    model.doorbell_srq(srqn, srq_rings[srqn].producer);
    reg_write(REG_DB_SRQ, {16'(srq_rings[srqn].producer), 2'b00, 14'(srqn)});
  endtask

  function automatic int unsigned sq_free(int unsigned qpn);
    dn_model_qp qp;
    int unsigned used;
    qp   = model.qps[qpn];
    used = (rings[qpn].sq_producer - (qp.sq_built - qp.pending.size())) % 65536;
    return (1 << rings[qpn].sq_log) - used;
  endfunction

  // ==========================================================================
  // Completion queues
  // ==========================================================================
  // Takes the next CQE of a CQ if its phase bit says it is new.
  function automatic bit take_cqe(int unsigned cqn, output dn_bytes_t data);
    cq_t             cq;
    longint unsigned addr;
    byte unsigned    last;
    cq   = cqs[cqn];
    addr = cq.base + CQE_BYTES * (cq.consumer % (1 << cq.log_entries));
    last = mem.peek(addr + 63);
    if (last[7] != cq.phase) begin
      return 1'b0;
    end
    data = mem.read_bytes(addr, CQE_BYTES);
    cqs[cqn].consumer = (cq.consumer + 1) % 65536;
    if (cqs[cqn].consumer % (1 << cq.log_entries) == 0) begin
      cqs[cqn].phase = !cq.phase;
    end
    return 1'b1;
  endfunction

  task automatic return_cqes(int unsigned cqn);
    if (cqs[cqn].returned != cqs[cqn].consumer) begin
      cqs[cqn].returned = cqs[cqn].consumer;
      reg_write(REG_DB_CQ, {16'(cqs[cqn].consumer), 2'b00, 14'(cqn)});
    end
  endtask

  // ==========================================================================
  // Event queue
  // ==========================================================================
  // Takes the next event queue entry if its phase bit says it is new.
  function automatic bit take_event(output bit [127:0] entry);
    longint unsigned addr;
    dn_bytes_t       data;
    addr = EQ_BASE + EQE_BYTES * (eq_consumer % (1 << EQ_LOG));
    data = mem.read_bytes(addr, EQE_BYTES);
    if (data[EQE_BYTES - 1][7] != eq_phase) begin
      return 1'b0;
    end
    entry = '0;
    foreach (data[i]) begin
      entry[8*i+:8] = data[i];
    end
    eq_consumer = (eq_consumer + 1) % 65536;
    if (eq_consumer % (1 << EQ_LOG) == 0) begin
      eq_phase = !eq_phase;
    end
    return 1'b1;
  endfunction

  // Entries written since bring-up, found by their phase bits. The ring
  // holds 256, and no test writes more.
  function automatic int unsigned events_written();
    dn_bytes_t   data;
    int unsigned count;
    count = 0;
    for (int unsigned slot = 0; slot < (1 << EQ_LOG); slot++) begin
      data = mem.read_bytes(EQ_BASE + EQE_BYTES * slot, EQE_BYTES);
      if (data[EQE_BYTES - 1][7] != 1'b1) begin
        break;
      end
      count++;
    end
    return count;
  endfunction

  // ==========================================================================
  // Counters
  // ==========================================================================
  task automatic read_counter(int unsigned index, output bit [31:0] value);
    reg_read(REG_COUNTER0 + 20'(4 * index), value);
  endtask

  // ==========================================================================
  // Port rules around reset
  // ==========================================================================
  // From the second cycle of a reset every valid and ready output is low, as
  // outputs are registered behind the synchronous reset. After rst falls no
  // port accepts or issues a transfer before the register port opens, or
  // before the initialization bound has passed, when a waiting access is an
  // error.
  logic            in_init;
  int unsigned     init_cycles;
  longint unsigned init_longest = 0;
  bit              register_waiting;

  assign register_waiting = (axil_awvalid === 1'b1) || (axil_arvalid === 1'b1);

  always @(posedge clk) begin
    if (rst) begin
      in_init     <= 1'b1;
      init_cycles <= 0;
    end else if (in_init) begin
      init_cycles <= init_cycles + 1;
      if (axil_awready === 1'b1 || axil_wready === 1'b1 || axil_arready === 1'b1) begin
        in_init <= 1'b0;
        if (init_cycles > init_longest) begin
          init_longest = init_cycles;
        end
      end else if (init_cycles > INIT_CYCLES + 1) begin
        if (register_waiting) begin
          $error("%s: a register access waits %0d cycles after reset", name, init_cycles);
        end
        in_init <= 1'b0;
      end
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk)
                   rst && $past(rst) |-> !(axil_awready || axil_wready || axil_bvalid || axil_arready ||
                             axil_rvalid || axi_awvalid || axi_wvalid || axi_bready ||
                             axi_arvalid || axi_rready || m_axis_tx_tvalid ||
                             s_axis_rx_tready))
  else $error("%s: a valid or ready output is high during reset", name);

  // The cycle in which the register port opens is the first one after
  // initialization, and every port may act in it.
  a_init_quiet :
  assert property (@(posedge clk) disable iff (rst)
                   in_init && !(axil_awready === 1'b1 || axil_wready === 1'b1 ||
                                axil_arready === 1'b1)
                   |-> !(axi_awvalid || axi_wvalid || axi_arvalid ||
                                 m_axis_tx_tvalid || s_axis_rx_tready))
  else $error("%s: a port is active before initialization ends", name);

endmodule
