// ----------------------------------------------------------------------------
// dn_build_chk.sv
// Bound assertions of the packet builder
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_build_chk (
    input logic                  clk,
    input logic                  rst,
    input logic                  s_pkt_valid,
    input logic                  s_pkt_ready,
    input logic [ `DN_PKT_W-1:0] s_pkt_data,
    input logic                  m_bconn_valid,
    input logic                  m_bconn_ready,
    input logic                  s_bconn_rsp_valid,
    input logic                  m_pbrd_valid,
    input logic                  m_pbrd_ready,
    input logic                  s_pbrd_rsp_valid,
    input logic                  m_axis_tx_tvalid,
    input logic                  m_axis_tx_tready,
    input logic [`DN_DATA_W-1:0] m_axis_tx_tdata,
    input logic [`DN_KEEP_W-1:0] m_axis_tx_tkeep,
    input logic                  m_axis_tx_tlast,
    input logic                  m_bunpin_valid,
    input logic                  m_pbfree_valid,
    input logic                  frame_queue_push,
    input logic                  frame_queue_ready,
    input logic                  beat_queue_push,
    input logic                  beat_queue_ready,
    input logic                  crc_queue_push,
    input logic                  crc_queue_ready,
    input logic [           5:0] reserved,
    input logic [           4:0] read_cell_index,
    input logic                  row_mid_frame
);

  localparam int CREDITS = 32;
  localparam int CELL_SLOTS = `DN_PKT_MAX_CELLS;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  a_pkt_hold :
  assert property (@(posedge clk) disable iff (rst)
    s_pkt_valid && !s_pkt_ready |=> s_pkt_valid && $stable(
      s_pkt_data
  ));

  a_tx_hold :
  assert property (@(posedge clk) disable iff (rst)
    m_axis_tx_tvalid && !m_axis_tx_tready |=> m_axis_tx_tvalid &&
      $stable(
      m_axis_tx_tdata
  ) && $stable(
      m_axis_tx_tkeep
  ) && $stable(
      m_axis_tx_tlast
  ));

  a_bconn_ready :
  assert property (@(posedge clk) disable iff (rst) m_bconn_valid |-> m_bconn_ready);

  a_pbrd_ready :
  assert property (@(posedge clk) disable iff (rst) m_pbrd_valid |-> m_pbrd_ready);

  a_bconn_latency :
  assert property (@(posedge clk) disable iff (rst) m_bconn_valid |-> ##2 s_bconn_rsp_valid);

  // only a frame's first row read waits for the payload buffer
  a_pbrd_mid_frame :
  assert property (@(posedge clk) disable iff (rst) row_mid_frame |-> m_pbrd_ready);

  a_pbrd_latency :
  assert property (@(posedge clk) disable iff (rst) m_pbrd_valid |-> ##2 s_pbrd_rsp_valid);

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_reset_quiet :
  assert property (@(posedge clk)
    rst |-> !s_pkt_ready && !m_bconn_valid && !m_pbrd_valid && !m_axis_tx_tvalid &&
            !m_bunpin_valid && !m_pbfree_valid);

  // ==========================================================================
  // Transmit stream
  // ==========================================================================
  function automatic bit keep_contiguous(input logic [`DN_KEEP_W-1:0] keep);
    return ((keep + 1'b1) & keep) == '0;
  endfunction

  a_keep_nonzero :
  assert property (@(posedge clk) disable iff (rst) m_axis_tx_tvalid |-> m_axis_tx_tkeep[0]);

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (rst) m_axis_tx_tvalid |-> keep_contiguous(
      m_axis_tx_tkeep
  ));

  a_keep_full :
  assert property (@(posedge clk) disable iff (rst)
    m_axis_tx_tvalid && !m_axis_tx_tlast |-> &m_axis_tx_tkeep);

  // once a frame has started the MAC never sees a gap
  a_no_underrun :
  assert property (@(posedge clk) disable iff (rst)
    m_axis_tx_tvalid && m_axis_tx_tready && !m_axis_tx_tlast |=> m_axis_tx_tvalid);

  // ==========================================================================
  // Queues and credits
  // ==========================================================================
  a_frame_queue_room :
  assert property (@(posedge clk) disable iff (rst) frame_queue_push |-> frame_queue_ready);

  a_beat_queue_room :
  assert property (@(posedge clk) disable iff (rst) beat_queue_push |-> beat_queue_ready);

  a_crc_queue_room :
  assert property (@(posedge clk) disable iff (rst) crc_queue_push |-> crc_queue_ready);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (rst) reserved <= CREDITS);

  // ==========================================================================
  // Descriptor rules
  // ==========================================================================
  a_opcode_known :
  assert property (@(posedge clk) disable iff (rst)
    s_pkt_valid && s_pkt_ready |-> s_pkt_data[`DN_PKT_OPCODE] <= `DN_OP_FETCH_ADD);

  a_pieces_bound :
  assert property (@(posedge clk) disable iff (rst)
    s_pkt_valid && s_pkt_ready |-> s_pkt_data[`DN_PKT_NUM_PIECES] <= 3'd4);

  // Every piece starts on a new row and may lead and end with a part row,
  // and a packet may start on the second row of its first cell. A packet of
  // P bytes in n pieces therefore takes at most ceil(P/128) + 2n rows.
  function automatic int unsigned cells_allowed(input logic [`DN_PKT_W-1:0] pkt);
    int unsigned rows;
    rows = (int'(pkt[`DN_PKT_PAYLOAD_LEN]) + 127) / 128 + 2 * int'(pkt[`DN_PKT_NUM_PIECES]);
    return (rows + 1) / 2;
  endfunction

  a_cells_bound :
  assert property (@(posedge clk) disable iff (rst)
    s_pkt_valid && s_pkt_ready |-> s_pkt_data[`DN_PKT_NUM_CELLS] <= CELL_SLOTS &&
      s_pkt_data[`DN_PKT_NUM_CELLS] <= cells_allowed(s_pkt_data));

  a_read_cell_listed :
  assert property (@(posedge clk) disable iff (rst) m_pbrd_valid |-> read_cell_index < CELL_SLOTS);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst)
    m_axis_tx_tvalid && m_axis_tx_tready && m_axis_tx_tlast ##1
    m_axis_tx_tvalid && m_axis_tx_tready);

  c_stall :
  cover property (@(posedge clk) disable iff (rst) m_axis_tx_tvalid && !m_axis_tx_tready);

endmodule

bind dn_build dn_build_chk chk (
    .clk              (clk),
    .rst              (rst),
    .s_pkt_valid      (s_pkt_valid),
    .s_pkt_ready      (s_pkt_ready),
    .s_pkt_data       (s_pkt_data),
    .m_bconn_valid    (m_bconn_valid),
    .m_bconn_ready    (m_bconn_ready),
    .s_bconn_rsp_valid(s_bconn_rsp_valid),
    .m_pbrd_valid     (m_pbrd_valid),
    .m_pbrd_ready     (m_pbrd_ready),
    .s_pbrd_rsp_valid (s_pbrd_rsp_valid),
    .m_axis_tx_tvalid (m_axis_tx_tvalid),
    .m_axis_tx_tready (m_axis_tx_tready),
    .m_axis_tx_tdata  (m_axis_tx_tdata),
    .m_axis_tx_tkeep  (m_axis_tx_tkeep),
    .m_axis_tx_tlast  (m_axis_tx_tlast),
    .m_bunpin_valid   (m_bunpin_valid),
    .m_pbfree_valid   (m_pbfree_valid),
    .frame_queue_push (hdr.e_valid_reg),
    .frame_queue_ready(hdr.frame_queue_ready),
    .beat_queue_push  (out.beat_valid),
    .beat_queue_ready (out.queue_ready),
    .crc_queue_push   (out.crc_valid),
    .crc_queue_ready  (out.crc_queue_ready),
    .reserved         (seq.reserved_reg),
    .read_cell_index  (seq.cell_index),
    .row_mid_frame    (seq.s_frame_valid && seq.row_phase && !seq.start_reg)
);
