// ----------------------------------------------------------------------------
// dn_dma_wr.v
// Host write arbiter, write numbering and responses
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_dma_wr (
  input wire clk,
  input wire rst,
  input wire enable,
  input wire halt,
  input wire err_room,

  // write clients: context, responder, reliability, completion
  input  wire [               3:0] s_wr_valid,
  output wire [               3:0] s_wr_ready,
  input  wire [4*`DN_WRBEAT_W-1:0] s_wr_data,
  output reg  [               3:0] m_wr_rsp_valid,
  output reg  [  `DN_WRDONE_W-1:0] m_wr_rsp_data,

  // write numbers
  output wire [`DN_WRNUM_W-1:0] wr_issued,
  output wire [`DN_WRNUM_W-1:0] wr_done,

  // error of a write, client and user field
  output reg        err_valid,
  output reg [ 1:0] err_client,
  output reg [19:0] err_user,

  // AXI4 write address, data and response
  output wire                    m_axi_awvalid,
  input  wire                    m_axi_awready,
  output wire [`DN_AXI_ID_W-1:0] m_axi_awid,
  output wire [ `DN_HADDR_W-1:0] m_axi_awaddr,
  output wire [             7:0] m_axi_awlen,
  output wire [             2:0] m_axi_awsize,
  output wire [             1:0] m_axi_awburst,
  output wire                    m_axi_wvalid,
  input  wire                    m_axi_wready,
  output wire [  `DN_DATA_W-1:0] m_axi_wdata,
  output wire [  `DN_KEEP_W-1:0] m_axi_wstrb,
  output wire                    m_axi_wlast,
  input  wire                    m_axi_bvalid,
  output wire                    m_axi_bready,
  // one write ID is used, the bound checker tests it
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [`DN_AXI_ID_W-1:0] m_axi_bid,
  /* verilator lint_on UNUSEDSIGNAL */
  // only bit 1 tells an error
  /* verilator lint_off UNUSEDSIGNAL */
  input  wire [             1:0] m_axi_bresp
  /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Sizes and encodings
  // ==========================================================================
  localparam AW_DEPTH = 4;
  localparam ORDER_DEPTH = 64;
  localparam AW_W = `DN_HADDR_W + 2;
  localparam ORDER_W = 2 + 20;
  localparam W_W = `DN_DATA_W + `DN_KEEP_W + 1;

  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_128 = 3'd7;

  // ==========================================================================
  // Burst arbitration
  // ==========================================================================
  // A client keeps the write path from its first beat to its last, so the
  // beats of one burst are never mixed with another client's.
  reg        locked_reg;
  reg  [1:0] owner_reg;
  wire       aw_room;
  wire       order_room;
  wire       w_room;

  wire [3:0] allowed;
  wire [3:0] arb_grant;
  wire [1:0] arb_index;
  wire       arb_valid;
  wire       take;
  wire       first;

  dn_rr_arb #(
      .N(4)
  ) client_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (s_wr_valid & allowed & {4{~locked_reg & enable & aw_room & order_room}}),
      .advance    (take & first),
      .grant      (arb_grant),
      .grant_index(arb_index),
      .grant_valid(arb_valid)
  );

  // Completion and responder writes yield to READ response writes at a
  // burst boundary. A READ response must be placed within a bound measured
  // from its first beat, while the responder's bound has slack, and
  // reliability writes no faster than its responses arrive. A 64-byte CQE
  // takes a whole beat, and the completion engine can queue its writes.
  wire       rel_waiting = |(s_wr_valid & (4'd1 << `DN_DMAC_RELWR));
  wire [3:0] rel_first = ((4'd1 << `DN_DMAC_CQEWR) | (4'd1 << `DN_DMAC_RSPWR)) &
                         {4{rel_waiting}};

  // after a fatal error only the completion engine starts writes, so the
  // fatal event can still reach the event queue
  assign allowed = halt ? (4'd1 << `DN_DMAC_CQEWR) : (4'hf & ~rel_first);

  wire [             1:0] client = locked_reg ? owner_reg : arb_index;
  wire [`DN_WRBEAT_W-1:0] beat = s_wr_data[client*`DN_WRBEAT_W+:`DN_WRBEAT_W];
  wire                    last = beat[`DN_WRBEAT_LAST];
  // bursts are one to four beats
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             2:0] beat_count = beat[`DN_WRBEAT_BEATS] - 3'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             1:0] beat_len = beat_count[1:0];

  assign first      = ~locked_reg;
  assign take       = (locked_reg ? s_wr_valid[owner_reg] : arb_valid) & w_room & enable & ~rst;
  assign s_wr_ready = {4{take}} & (locked_reg ? (4'd1 << owner_reg) : arb_grant);

  always @(posedge clk) begin
    if (rst) begin
      locked_reg <= 1'b0;
      owner_reg  <= 2'd0;
    end else if (take) begin
      locked_reg <= ~last;
      owner_reg  <= client;
    end
  end

  // ==========================================================================
  // Write numbering
  // ==========================================================================
  // A write is numbered when its first beat is taken, which is also when its
  // address enters the address queue, so every write a client has handed
  // over is covered by the number it reads afterwards.
  reg  [`DN_WRNUM_W-1:0] issued_reg;
  reg  [`DN_WRNUM_W-1:0] done_reg;
  wire                   b_take = m_axi_bvalid & m_axi_bready;

  always @(posedge clk) begin
    if (rst) begin
      issued_reg <= {`DN_WRNUM_W{1'b0}};
      done_reg   <= {`DN_WRNUM_W{1'b0}};
    end else begin
      if (take & first) begin
        issued_reg <= issued_reg + {{(`DN_WRNUM_W - 1) {1'b0}}, 1'b1};
      end
      if (b_take) begin
        done_reg <= done_reg + {{(`DN_WRNUM_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign wr_issued = issued_reg;
  assign wr_done   = done_reg;

  // ==========================================================================
  // Address, order and data queues
  // ==========================================================================
  wire [       AW_W-1:0] aw_head;
  wire                   aw_valid;
  wire [`DN_HADDR_W-1:0] aw_addr;
  wire [            1:0] aw_len;

  dn_fifo #(
      .WIDTH(AW_W),
      .DEPTH(AW_DEPTH)
  ) aw_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(take & first),
      .s_ready(aw_room),
      .s_data ({beat[`DN_WRBEAT_ADDR], beat_len}),
      .m_valid(aw_valid),
      .m_ready(m_axi_awready),
      .m_data (aw_head),
      // the queues have their own ready
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {aw_addr, aw_len} = aw_head;
  assign m_axi_awvalid     = aw_valid & ~rst;
  assign m_axi_awid        = {`DN_AXI_ID_W{1'b0}};
  assign m_axi_awaddr      = aw_addr;
  assign m_axi_awlen       = {6'd0, aw_len};
  assign m_axi_awsize      = SIZE_128;
  assign m_axi_awburst     = BURST_INCR;

  wire [ORDER_W-1:0] order_head;
  wire               order_valid;

  dn_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) order_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(take & first),
      .s_ready(order_room),
      .s_data ({client, beat[`DN_WRBEAT_USER]}),
      .m_valid(order_valid),
      .m_ready(b_take),
      .m_data (order_head),
      // the queues have their own ready
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire           w_valid;
  wire [W_W-1:0] w_data;

  dn_skid #(
      .WIDTH(W_W)
  ) w_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(take),
      .s_ready(w_room),
      .s_data ({beat[`DN_WRBEAT_DATA], beat[`DN_WRBEAT_STRB], last}),
      .m_valid(w_valid),
      .m_ready(m_axi_wready),
      .m_data (w_data)
  );

  assign m_axi_wvalid = w_valid & ~rst;
  assign {m_axi_wdata, m_axi_wstrb, m_axi_wlast} = w_data;

  // ==========================================================================
  // Responses in issue order
  // ==========================================================================
  wire [ 1:0] b_client = order_head[ORDER_W-1-:2];
  wire [19:0] b_user = order_head[19:0];
  wire        b_error = m_axi_bresp[1];

  assign m_axi_bready = enable & order_valid & err_room & ~rst;

  always @(posedge clk) begin
    if (rst) begin
      m_wr_rsp_valid <= 4'd0;
      err_valid      <= 1'b0;
    end else begin
      m_wr_rsp_valid <= {4{b_take}} & (4'd1 << b_client);
      err_valid      <= b_take & b_error;
    end
  end

  always @(posedge clk) begin
    if (b_take) begin
      m_wr_rsp_data <= {b_error, b_user};
      err_client    <= b_client;
      err_user      <= b_user;
    end
  end

endmodule
