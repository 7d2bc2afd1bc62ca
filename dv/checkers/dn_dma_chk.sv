// ----------------------------------------------------------------------------
// dn_dma_chk.sv
// Bound assertions of the host DMA engine
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_dma_chk (
    input logic                     clk,
    input logic                     rst,
    input logic                     init_done,
    input logic                     engine_init_done,
    input logic                     rd_accept_room,
    input logic                     s_prd_valid,
    input logic                     s_prd_ready,
    input logic [ `DN_PRDREQ_W-1:0] s_prd_data,
    input logic [   `DN_NUM_CLASS:0] prd_room,
    input logic [   `DN_NUM_CLASS:0] class_in_ready,
    input logic [ 3*`DN_NUM_CLASS+2:0] class_count,
    input logic [              3:0] ctl_valid,
    input logic [              3:0] ctl_ready,
    input logic [4*`DN_RDREQ_W-1:0] ctl_data,
    input logic [              3:0] wr_valid,
    input logic [              3:0] wr_ready,
    input logic [              3:0] wr_beat_last,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input logic [             63:0] m_axi_awaddr,
    input logic [              7:0] m_axi_awlen,
    input logic                     m_axi_wvalid,
    input logic                     m_axi_wready,
    input logic                     m_axi_wlast,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_bready,
    input logic [              7:0] m_axi_bid,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [              7:0] m_axi_arid,
    input logic [             63:0] m_axi_araddr,
    input logic [              7:0] m_axi_arlen,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,
    input logic [              7:0] m_axi_rid,
    input logic                     m_axi_rlast,
    input logic [              1:0] rd_beat_number,
    input logic [  `DN_WRNUM_W-1:0] wr_issued,
    input logic [  `DN_WRNUM_W-1:0] wr_done,
    input logic                     rd_err_valid,
    input logic                     rd_err_room,
    input logic                     wr_err_valid,
    input logic                     wr_err_room,
    input logic                     m_dmaerr_valid,
    input logic                     m_dmaerr_ready,
    input logic [ `DN_DMAERR_W-1:0] m_dmaerr_data,
    input logic                     halt,
    input logic [              3:0] wr_grant,
    input logic                     order_valid
);

  // ==========================================================================
  // Client handshakes
  // ==========================================================================
  a_prd_hold :
  assert property (@(posedge clk) disable iff (rst)
    s_prd_valid && !s_prd_ready |=> s_prd_valid && $stable(
      s_prd_data
  ));

  for (genvar c = 0; c < 4; c++) begin : g_client
    a_ctl_hold :
    assert property (@(posedge clk) disable iff (rst)
      ctl_valid[c] && !ctl_ready[c] |=> ctl_valid[c] &&
        $stable(
        ctl_data[c*`DN_RDREQ_W+:`DN_RDREQ_W]
    ));

    a_ctl_burst :
    assert property (@(posedge clk) disable iff (rst)
      ctl_valid[c] && ctl_ready[c] |->
        ctl_data[c*`DN_RDREQ_W+7+:2] + ctl_data[c*`DN_RDREQ_W+64+:3] <= 4 &&
        ctl_data[c*`DN_RDREQ_W+64+:3] != 0 && ctl_data[c*`DN_RDREQ_W+:7] == 0);

    a_wr_hold :
    assert property (@(posedge clk) disable iff (rst) wr_valid[c] && !wr_ready[c] |=> wr_valid[c]);
  end

  // class queue room
  for (genvar c = 0; c <= `DN_NUM_CLASS; c++) begin : g_room
    a_room_two_reads :
    assert property (@(posedge clk) disable iff (rst) prd_room[c] |-> class_count[3*c+:3] <= 2);

    a_room_never_refused :
    assert property (@(posedge clk) disable iff (rst)
      s_prd_valid && s_prd_data[`DN_PRDREQ_CLASS] == c && !class_in_ready[c] |->
        !$past(prd_room[c]));
  end

  a_prd_burst :
  assert property (@(posedge clk) disable iff (rst)
    s_prd_valid && s_prd_ready |->
      s_prd_data[8:7] + s_prd_data[`DN_PRDREQ_BEATS] <= 4 &&
      s_prd_data[`DN_PRDREQ_BEATS] != 0 && s_prd_data[6:0] == 0 &&
      s_prd_data[`DN_PRDREQ_CLASS] <= `DN_CLASS_RESP);

  // one client owns the write path from its first beat to its last
  a_wr_one_client :
  assert property (@(posedge clk) disable iff (rst) $onehot0(wr_ready));

  // ==========================================================================
  // AXI handshakes
  // ==========================================================================
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wlast
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  a_ar_boundary :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_arvalid |-> m_axi_araddr[8:7] + m_axi_arlen <= 3 && m_axi_araddr[6:0] == 0);

  a_aw_boundary :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_awvalid |-> m_axi_awaddr[8:7] + m_axi_awlen <= 3 && m_axi_awaddr[6:0] == 0);

  a_bid_zero :
  assert property (@(posedge clk) disable iff (rst) m_axi_bvalid |-> m_axi_bid == 8'd0);

  a_b_expected :
  assert property (@(posedge clk) disable iff (rst) m_axi_bvalid && m_axi_bready |-> order_valid);

  // rready falls only while read error notices back up
  a_rready_held :
  assert property (@(posedge clk) disable iff (rst)
    init_done && engine_init_done && rd_accept_room |-> m_axi_rready);

  a_reset_quiet :
  assert property (@(posedge clk)
    rst |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready &&
            !m_axi_bready && !s_prd_ready && ctl_ready == 0 && wr_ready == 0);

  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (rst)
    !init_done |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);

  // ==========================================================================
  // Tags: never reused before the last beat, beats within the burst
  // ==========================================================================
  logic [127:0] tag_busy;
  logic [  7:0] tag_len  [128];

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_busy <= '0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        tag_busy[m_axi_arid[6:0]] <= 1'b1;
        tag_len[m_axi_arid[6:0]]  <= m_axi_arlen;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) tag_busy[m_axi_rid[6:0]] <= 1'b0;
    end
  end

  a_tag_free :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_arvalid && m_axi_arready |-> !tag_busy[m_axi_arid[6:0]] && m_axi_arid < 128);

  a_r_known_tag :
  assert property (@(posedge clk) disable iff (rst) m_axi_rvalid |-> tag_busy[m_axi_rid[6:0]]);

  a_r_last :
  assert property (@(posedge clk) disable iff (rst)
    m_axi_rvalid && m_axi_rready |->
      m_axi_rlast == (rd_beat_number == tag_len[m_axi_rid[6:0]][1:0]));

  // ==========================================================================
  // W beats match AWLEN, in address order
  // ==========================================================================
  // Data may run ahead of its address, so burst lengths are compared in order
  // once both sides of a burst have been seen.
  int unsigned aw_lens [$];
  int unsigned w_counts[$];
  int unsigned w_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_lens.delete();
      w_counts.delete();
      w_seen <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_lens.push_back(m_axi_awlen);
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_counts.push_back(w_seen);
          w_seen <= 0;
        end else begin
          w_seen <= w_seen + 1;
        end
      end
      if (aw_lens.size() > 0 && w_counts.size() > 0) begin
        a_wlast_len :
        assert (aw_lens[0] == w_counts[0])
        else $error("burst of AWLEN %0d has %0d beats", aw_lens[0], w_counts[0] + 1);
        void'(aw_lens.pop_front());
        void'(w_counts.pop_front());
      end
    end
  end

  // ==========================================================================
  // Write numbers and error queues
  // ==========================================================================
  a_numbers_ordered :
  assert property (@(posedge clk) disable iff (rst) $signed(wr_issued - wr_done) >= 0);

  // The write numbers wrap, so the step is taken at their own width. A wider
  // difference would read the wrap from all ones to zero as a huge step.
  typedef logic [`DN_WRNUM_W-1:0] wrnum_t;

  a_done_steps :
  assert property (@(posedge clk) disable iff (rst) wrnum_t'(wr_done - $past(wr_done)) <= 1);

  a_rd_err_room :
  assert property (@(posedge clk) disable iff (rst) rd_err_valid |-> rd_err_room);

  a_wr_err_room :
  assert property (@(posedge clk) disable iff (rst) wr_err_valid |-> wr_err_room);

  // ==========================================================================
  // Error notices and halt
  // ==========================================================================
  a_dmaerr_hold :
  assert property (@(posedge clk) disable iff (rst)
    !rst && m_dmaerr_valid && !m_dmaerr_ready |=> m_dmaerr_valid && $stable(
      m_dmaerr_data
  ));

  a_dmaerr_owner :
  assert property (@(posedge clk) disable iff (rst)
    m_dmaerr_valid |-> m_dmaerr_data[`DN_DMAERR_OWNER] != 2'd3);

  // a halted engine starts no read and no write other than the completion engine's
  a_halt_no_read :
  assert property (@(posedge clk) disable iff (rst)
    halt && $past(halt) && !$past(m_axi_arvalid) |-> !m_axi_arvalid);

  a_halt_writes :
  assert property (@(posedge clk) disable iff (rst)
    halt |-> (wr_grant & 4'b0111) == 4'd0);

endmodule

bind dn_dma dn_dma_chk chk (
    .clk(clk),
    .rst(rst),
    .init_done(init_done),
    .engine_init_done(engine_init_done),
    .rd_accept_room(rd_accept_room),
    .s_prd_valid(s_prd_valid),
    .s_prd_ready(s_prd_ready),
    .s_prd_data(s_prd_data),
    .prd_room(prd_room),
    .class_in_ready(rd.class_in_ready),
    .class_count(rd.class_count),
    .ctl_valid({s_rsprd_valid, s_wqerd_valid, s_ctxrd_valid, s_keyrd_valid}),
    .ctl_ready({s_rsprd_ready, s_wqerd_ready, s_ctxrd_ready, s_keyrd_ready}),
    .ctl_data({s_rsprd_data, s_wqerd_data, s_ctxrd_data, s_keyrd_data}),
    .wr_valid({s_cqewr_valid, s_relwr_valid, s_rspwr_valid, s_ctxwr_valid}),
    .wr_ready({s_cqewr_ready, s_relwr_ready, s_rspwr_ready, s_ctxwr_ready}),
    .wr_beat_last({
      s_cqewr_data[`DN_WRBEAT_LAST],
      s_relwr_data[`DN_WRBEAT_LAST],
      s_rspwr_data[`DN_WRBEAT_LAST],
      s_ctxwr_data[`DN_WRBEAT_LAST]
    }),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast),
    .rd_beat_number(rd.beat_number),
    .wr_issued(wr_issued),
    .wr_done(wr_done),
    .rd_err_valid(rd_err_valid),
    .rd_err_room(rd_err_room),
    .wr_err_valid(wr_err_valid),
    .wr_err_room(wr_err_room),
    .m_dmaerr_valid(m_dmaerr_valid),
    .m_dmaerr_ready(m_dmaerr_ready),
    .m_dmaerr_data(m_dmaerr_data),
    .halt(halt),
    .wr_grant(wr.arb_grant & {4{~wr.locked_reg}}),
    .order_valid(wr.order_valid)
);
