// ----------------------------------------------------------------------------
// dn_dma.v
// Host DMA engine, AXI4 master for every unit
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_dma (
  input  wire                   clk,
  input  wire                   rst,
  input  wire [  `DN_CFG_W-1:0] cfg,
  output wire                   init_done,
  input  wire                   engine_init_done,
  input  wire                   halt,
  output wire [`DN_NUM_CNT-1:0] cnt_event,

  // key and translation fills
  input  wire                   s_keyrd_valid,
  output wire                   s_keyrd_ready,
  input  wire [`DN_RDREQ_W-1:0] s_keyrd_data,
  output wire                   m_keyrd_rsp_valid,
  output wire [`DN_RDDAT_W-1:0] m_keyrd_rsp_data,

  // context fills
  input  wire                   s_ctxrd_valid,
  output wire                   s_ctxrd_ready,
  input  wire [`DN_RDREQ_W-1:0] s_ctxrd_data,
  output wire                   m_ctxrd_rsp_valid,
  output wire [`DN_RDDAT_W-1:0] m_ctxrd_rsp_data,

  // WQE fetches
  input  wire                   s_wqerd_valid,
  output wire                   s_wqerd_ready,
  input  wire [`DN_RDREQ_W-1:0] s_wqerd_data,
  output wire                   m_wqerd_rsp_valid,
  output wire [`DN_RDDAT_W-1:0] m_wqerd_rsp_data,

  // receive WQE, responder resource and atomic reads
  input  wire                   s_rsprd_valid,
  output wire                   s_rsprd_ready,
  input  wire [`DN_RDREQ_W-1:0] s_rsprd_data,
  output wire                   m_rsprd_rsp_valid,
  output wire [`DN_RDDAT_W-1:0] m_rsprd_rsp_data,

  // payload reads
  input  wire                     s_prd_valid,
  output wire                     s_prd_ready,
  input  wire [ `DN_PRDREQ_W-1:0] s_prd_data,
  output wire                     m_prddone_valid,
  output wire [`DN_PRDDONE_W-1:0] m_prddone_data,
  output wire                     m_prow_valid,
  output wire [   `DN_PROW_W-1:0] m_prow_data,
  output wire [  `DN_NUM_CLASS:0] prd_room,

  // context write-back
  input  wire                    s_ctxwr_valid,
  output wire                    s_ctxwr_ready,
  input  wire [`DN_WRBEAT_W-1:0] s_ctxwr_data,
  output wire                    m_ctxwr_rsp_valid,
  output wire [`DN_WRDONE_W-1:0] m_ctxwr_rsp_data,

  // placement, responder resource and atomic writes
  input  wire                    s_rspwr_valid,
  output wire                    s_rspwr_ready,
  input  wire [`DN_WRBEAT_W-1:0] s_rspwr_data,
  output wire                    m_rspwr_rsp_valid,
  output wire [`DN_WRDONE_W-1:0] m_rspwr_rsp_data,

  // READ response placement
  input  wire                    s_relwr_valid,
  output wire                    s_relwr_ready,
  input  wire [`DN_WRBEAT_W-1:0] s_relwr_data,
  output wire                    m_relwr_rsp_valid,
  output wire [`DN_WRDONE_W-1:0] m_relwr_rsp_data,

  // CQE, event and interrupt writes
  input  wire                    s_cqewr_valid,
  output wire                    s_cqewr_ready,
  input  wire [`DN_WRBEAT_W-1:0] s_cqewr_data,
  output wire                    m_cqewr_rsp_valid,
  output wire [`DN_WRDONE_W-1:0] m_cqewr_rsp_data,

  // error responses
  output wire                    m_dmaerr_valid,
  input  wire                    m_dmaerr_ready,
  output wire [`DN_DMAERR_W-1:0] m_dmaerr_data,

  // write numbers
  output wire [`DN_WRNUM_W-1:0] wr_issued,
  output wire [`DN_WRNUM_W-1:0] wr_done,

  // AXI4 master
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
  input  wire [`DN_AXI_ID_W-1:0] m_axi_bid,
  input  wire [             1:0] m_axi_bresp,
  output wire                    m_axi_arvalid,
  input  wire                    m_axi_arready,
  output wire [`DN_AXI_ID_W-1:0] m_axi_arid,
  output wire [ `DN_HADDR_W-1:0] m_axi_araddr,
  output wire [             7:0] m_axi_arlen,
  output wire [             2:0] m_axi_arsize,
  output wire [             1:0] m_axi_arburst,
  input  wire                    m_axi_rvalid,
  output wire                    m_axi_rready,
  input  wire [`DN_AXI_ID_W-1:0] m_axi_rid,
  input  wire [  `DN_DATA_W-1:0] m_axi_rdata,
  input  wire [             1:0] m_axi_rresp,
  input  wire                    m_axi_rlast
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam ERR_DEPTH = 4;
  localparam ERR_W = `DN_DMAERR_W;

  // A read error reaches its queue two cycles after its last beat, a write
  // error one cycle after its response.
  localparam [3:0] RD_ERR_LIMIT = ERR_DEPTH - 2;
  localparam [3:0] WR_ERR_LIMIT = ERR_DEPTH - 1;

  // ==========================================================================
  // Initialization
  // ==========================================================================
  // The tag table is written on allocation and needs no clearing. No request
  // is issued until every unit is initialized.
  reg  init_done_reg;
  wire enable;
  wire rd_accept_room;
  wire wr_accept_room;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= 1'b1;
    end
  end

  assign init_done = init_done_reg;
  assign enable    = init_done_reg & engine_init_done;

  // ==========================================================================
  // Read side
  // ==========================================================================
  wire [            3:0] ctl_rsp_valid;
  wire [`DN_RDDAT_W-1:0] ctl_rsp_data;
  wire [            3:0] ctl_ready;
  wire                   rd_err_valid;
  wire [            2:0] rd_err_client;
  wire [           23:0] rd_err_user;

  dn_dma_rd rd (
      .clk            (clk),
      .rst            (rst),
      .cfg            (cfg),
      .enable         (enable),
      .halt           (halt),
      .err_room       (rd_accept_room),
      .s_ctl_valid    ({s_rsprd_valid, s_wqerd_valid, s_ctxrd_valid, s_keyrd_valid}),
      .s_ctl_ready    (ctl_ready),
      .s_ctl_data     ({s_rsprd_data, s_wqerd_data, s_ctxrd_data, s_keyrd_data}),
      .m_ctl_rsp_valid(ctl_rsp_valid),
      .m_ctl_rsp_data (ctl_rsp_data),
      .s_prd_valid    (s_prd_valid),
      .s_prd_ready    (s_prd_ready),
      .s_prd_data     (s_prd_data),
      .m_prddone_valid(m_prddone_valid),
      .m_prddone_data (m_prddone_data),
      .m_prow_valid   (m_prow_valid),
      .m_prow_data    (m_prow_data),
      .prd_room       (prd_room),
      .err_valid      (rd_err_valid),
      .err_client     (rd_err_client),
      .err_user       (rd_err_user),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  assign {s_rsprd_ready, s_wqerd_ready, s_ctxrd_ready, s_keyrd_ready} = ctl_ready;

  assign m_keyrd_rsp_valid = ctl_rsp_valid[0];
  assign m_ctxrd_rsp_valid = ctl_rsp_valid[1];
  assign m_wqerd_rsp_valid = ctl_rsp_valid[2];
  assign m_rsprd_rsp_valid = ctl_rsp_valid[3];
  assign m_keyrd_rsp_data = ctl_rsp_data;
  assign m_ctxrd_rsp_data = ctl_rsp_data;
  assign m_wqerd_rsp_data = ctl_rsp_data;
  assign m_rsprd_rsp_data = ctl_rsp_data;

  // ==========================================================================
  // Write side
  // ==========================================================================
  wire [             3:0] wr_rsp_valid;
  wire [`DN_WRDONE_W-1:0] wr_rsp_data;
  wire [             3:0] wr_ready;
  wire                    wr_err_valid;
  wire [             1:0] wr_err_client;
  wire [            19:0] wr_err_user;

  dn_dma_wr wr (
      .clk           (clk),
      .rst           (rst),
      .enable        (enable),
      .halt          (halt),
      .err_room      (wr_accept_room),
      .s_wr_valid    ({s_cqewr_valid, s_relwr_valid, s_rspwr_valid, s_ctxwr_valid}),
      .s_wr_ready    (wr_ready),
      .s_wr_data     ({s_cqewr_data, s_relwr_data, s_rspwr_data, s_ctxwr_data}),
      .m_wr_rsp_valid(wr_rsp_valid),
      .m_wr_rsp_data (wr_rsp_data),
      .wr_issued     (wr_issued),
      .wr_done       (wr_done),
      .err_valid     (wr_err_valid),
      .err_client    (wr_err_client),
      .err_user      (wr_err_user),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp)
  );

  assign {s_cqewr_ready, s_relwr_ready, s_rspwr_ready, s_ctxwr_ready} = wr_ready;

  assign m_ctxwr_rsp_valid = wr_rsp_valid[0];
  assign m_rspwr_rsp_valid = wr_rsp_valid[1];
  assign m_relwr_rsp_valid = wr_rsp_valid[2];
  assign m_cqewr_rsp_valid = wr_rsp_valid[3];
  assign m_ctxwr_rsp_data = wr_rsp_data;
  assign m_rspwr_rsp_data = wr_rsp_data;
  assign m_relwr_rsp_data = wr_rsp_data;
  assign m_cqewr_rsp_data = wr_rsp_data;

  // ==========================================================================
  // Error notices
  // ==========================================================================
  // The owner is decided here from the client and the user field. Key fills
  // are global. The responder reports errors on its own reads unless the
  // transfer names a QP, and on all its writes, and reliability on its
  // placement writes, so those notices only count.
  reg [ERR_W-1:0] rd_err_notice;
  reg [ERR_W-1:0] wr_err_notice;

  always @* begin
    rd_err_notice                    = {ERR_W{1'b0}};
    rd_err_notice[`DN_DMAERR_CLIENT] = rd_err_client;
    rd_err_notice[`DN_DMAERR_USER]   = rd_err_user;
    rd_err_notice[`DN_DMAERR_QPN]    = rd_err_user[`DN_RDUSER_QPN];
    if (rd_err_client != `DN_DMAC_KEYRD && rd_err_user[`DN_RDUSER_QPV]) begin
      rd_err_notice[`DN_DMAERR_OWNER] = `DN_DMAO_QP;
    end else if (rd_err_client == `DN_DMAC_RSPRD) begin
      rd_err_notice[`DN_DMAERR_OWNER] = `DN_DMAO_CLIENT;
    end else begin
      rd_err_notice[`DN_DMAERR_OWNER] = `DN_DMAO_FATAL;
    end

    wr_err_notice                    = {ERR_W{1'b0}};
    wr_err_notice[`DN_DMAERR_CLIENT] = {1'b0, wr_err_client};
    wr_err_notice[`DN_DMAERR_WRITE]  = 1'b1;
    wr_err_notice[`DN_DMAERR_USER]   = {4'd0, wr_err_user};
    wr_err_notice[`DN_DMAERR_QPN]    = wr_err_user[`DN_WRUSER_QPN];
    if (({1'b0, wr_err_client} == `DN_DMAC_RELWR) ||
        ({1'b0, wr_err_client} == `DN_DMAC_RSPWR)) begin
      wr_err_notice[`DN_DMAERR_OWNER] = `DN_DMAO_CLIENT;
    end else if (wr_err_user[`DN_WRUSER_QPV]) begin
      wr_err_notice[`DN_DMAERR_OWNER] = `DN_DMAO_QP;
    end else begin
      wr_err_notice[`DN_DMAERR_OWNER] = `DN_DMAO_FATAL;
    end
  end

  // Read and write errors can land in one cycle, so each waits in its own
  // queue. A queue that cannot take every error already in flight stops its
  // AXI response channel, so no notice is lost while the completion engine
  // holds the stream.
  // the bound checker asserts that a queue never refuses an error
  /* verilator lint_off UNUSEDSIGNAL */
  wire             rd_err_room;
  wire             wr_err_room;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             rd_err_head_valid;
  wire [ERR_W-1:0] rd_err_head;
  wire [      2:0] rd_err_count;
  wire             wr_err_head_valid;
  wire [ERR_W-1:0] wr_err_head;
  wire [      2:0] wr_err_count;
  reg              err_turn_reg;
  reg              notice_valid_reg;
  reg  [ERR_W-1:0] notice_data_reg;
  wire             notice_load;
  wire             pick_read;
  wire             pick_write;

  assign rd_accept_room = ({1'b0, rd_err_count} + {3'd0, rd_err_valid}) <= RD_ERR_LIMIT;
  assign wr_accept_room = ({1'b0, wr_err_count} + {3'd0, wr_err_valid}) <= WR_ERR_LIMIT;

  dn_fifo #(
      .WIDTH(ERR_W),
      .DEPTH(ERR_DEPTH)
  ) rd_err_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rd_err_valid),
      .s_ready(rd_err_room),
      .s_data (rd_err_notice),
      .m_valid(rd_err_head_valid),
      .m_ready(pick_read),
      .m_data (rd_err_head),
      .count  (rd_err_count)
  );

  dn_fifo #(
      .WIDTH(ERR_W),
      .DEPTH(ERR_DEPTH)
  ) wr_err_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(wr_err_valid),
      .s_ready(wr_err_room),
      .s_data (wr_err_notice),
      .m_valid(wr_err_head_valid),
      .m_ready(pick_write),
      .m_data (wr_err_head),
      .count  (wr_err_count)
  );

  // one notice register, loaded by turns from the two queues
  assign notice_load = ~notice_valid_reg | m_dmaerr_ready;
  assign pick_read   = notice_load & rd_err_head_valid & (~wr_err_head_valid | ~err_turn_reg);
  assign pick_write  = notice_load & wr_err_head_valid & ~pick_read;

  always @(posedge clk) begin
    if (rst) begin
      err_turn_reg     <= 1'b0;
      notice_valid_reg <= 1'b0;
    end else begin
      if (pick_read | pick_write) begin
        err_turn_reg <= pick_read;
      end
      if (notice_load) begin
        notice_valid_reg <= pick_read | pick_write;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_read | pick_write) begin
      notice_data_reg <= pick_read ? rd_err_head : wr_err_head;
    end
  end

  assign m_dmaerr_valid = notice_valid_reg & ~rst;
  assign m_dmaerr_data  = notice_data_reg;

  // ==========================================================================
  // Counter
  // ==========================================================================
  reg [`DN_NUM_CNT-1:0] cnt_event_bits;

  always @* begin
    cnt_event_bits                    = {`DN_NUM_CNT{1'b0}};
    cnt_event_bits[`DN_CNT_DMA_ERROR] = m_dmaerr_valid & m_dmaerr_ready;
  end

  assign cnt_event = cnt_event_bits;

endmodule
