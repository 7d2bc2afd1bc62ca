// ----------------------------------------------------------------------------
// dn_build.v
// Packet builder, headers, payload packing and ICRC
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_build (
  input  wire                   clk,
  input  wire                   rst,
  input  wire [  `DN_CFG_W-1:0] cfg,
  output wire                   init_done,
  output wire [`DN_NUM_CNT-1:0] cnt_event,

  // packet descriptors
  input  wire                 s_pkt_valid,
  output wire                 s_pkt_ready,
  input  wire [`DN_PKT_W-1:0] s_pkt_data,

  // connection segment, fixed latency 2
  output wire                      m_bconn_valid,
  input  wire                      m_bconn_ready,
  output wire [   `DN_CSLOT_W-1:0] m_bconn_data,
  input  wire                      s_bconn_rsp_valid,
  input  wire [`DN_QPC_CONN_W-1:0] s_bconn_rsp_data,

  // payload rows, fixed latency 2
  input  wire                  pbrd_frame_room,
  output wire                  m_pbrd_valid,
  input  wire                  m_pbrd_ready,
  output wire [`DN_PBRD_W-1:0] m_pbrd_data,
  input  wire                  s_pbrd_rsp_valid,
  input  wire [`DN_DATA_W-1:0] s_pbrd_rsp_data,

  // cell release
  output wire                  m_pbfree_valid,
  output wire [`DN_CELL_W-1:0] m_pbfree_data,

  // short pin release, request frame sent
  output wire                   m_bunpin_valid,
  output wire [`DN_UNPIN_W-1:0] m_bunpin_data,
  output wire                   m_sent_valid,
  output wire [ `DN_SENT_W-1:0] m_sent_data,

  // frames to the MAC
  output wire                  m_axis_tx_tvalid,
  input  wire                  m_axis_tx_tready,
  output wire [`DN_DATA_W-1:0] m_axis_tx_tdata,
  output wire [`DN_KEEP_W-1:0] m_axis_tx_tkeep,
  output wire                  m_axis_tx_tlast
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam BEAT_DEPTH = 32;
  localparam COUNT_W = 6;
  // Rows that emit no beat (at most two per piece, seven in a frame) and the
  // ICRC latency must both fit behind a frame's first beat before it starts.
  localparam ICRC_WAIT = 16;

  // ==========================================================================
  // Initialization
  // ==========================================================================
  // The builder holds no table, so it is ready one cycle after reset.
  reg init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= 1'b1;
    end
  end

  assign init_done = init_done_reg;

  // ==========================================================================
  // Header stage
  // ==========================================================================
  wire                   frame_valid;
  wire                   frame_ready;
  wire [          815:0] frame_header;
  wire [            6:0] frame_hdr_len;
  wire [           12:0] frame_length;
  wire [            5:0] frame_beats;
  wire                   frame_ipv6;
  wire [            2:0] frame_num_pieces;
  wire [           23:0] frame_piece_row;
  wire [           27:0] frame_piece_offset;
  wire [           23:0] frame_piece_rows;
  wire [           31:0] frame_piece_end;
  wire [`DN_PKT_MAX_CELLS*`DN_CELL_W-1:0] frame_cells;
  wire [ `DN_BOWN_W-1:0] frame_cslot;

  dn_build_hdr hdr (
      .clk                 (clk),
      .rst                 (rst),
      .cfg                 (cfg),
      .enable              (init_done_reg),
      .s_pkt_valid         (s_pkt_valid),
      .s_pkt_ready         (s_pkt_ready),
      .s_pkt_data          (s_pkt_data),
      .m_bconn_valid       (m_bconn_valid),
      .m_bconn_ready       (m_bconn_ready),
      .m_bconn_data        (m_bconn_data),
      .s_bconn_rsp_valid   (s_bconn_rsp_valid),
      .s_bconn_rsp_data    (s_bconn_rsp_data),
      .m_frame_valid       (frame_valid),
      .m_frame_ready       (frame_ready),
      .m_frame_header      (frame_header),
      .m_frame_hdr_len     (frame_hdr_len),
      .m_frame_length      (frame_length),
      .m_frame_beats       (frame_beats),
      .m_frame_ipv6        (frame_ipv6),
      .m_frame_num_pieces  (frame_num_pieces),
      .m_frame_piece_row   (frame_piece_row),
      .m_frame_piece_offset(frame_piece_offset),
      .m_frame_piece_rows  (frame_piece_rows),
      .m_frame_piece_end   (frame_piece_end),
      .m_frame_cells       (frame_cells),
      .m_frame_cslot       (frame_cslot)
  );

  // ==========================================================================
  // Row sequencer
  // ==========================================================================
  wire                   credit_return;
  wire                   item_valid;
  wire                   item_sop;
  wire                   item_row;
  wire [            6:0] item_start;
  wire [            7:0] item_count;
  wire [            6:0] item_fill;
  wire                   item_cross;
  wire                   item_emit;
  wire [          815:0] item_header;
  wire                   item_ipv6;
  wire                   item_last;
  wire [            7:0] item_keep_len;
  wire                   item_icrc_valid;
  wire                   item_icrc_eop;
  wire [            7:0] item_icrc_len;
  wire                   item_crc_here;
  wire [            7:0] item_crc_shift;
  wire [ `DN_BOWN_W-1:0] item_cslot;

  dn_build_seq #(
      .CREDITS (BEAT_DEPTH),
      .CREDIT_W(COUNT_W)
  ) seq (
      .clk                 (clk),
      .rst                 (rst),
      .s_frame_valid       (frame_valid),
      .s_frame_ready       (frame_ready),
      .s_frame_header      (frame_header),
      .s_frame_hdr_len     (frame_hdr_len),
      .s_frame_length      (frame_length),
      .s_frame_beats       (frame_beats),
      .s_frame_ipv6        (frame_ipv6),
      .s_frame_num_pieces  (frame_num_pieces),
      .s_frame_piece_row   (frame_piece_row),
      .s_frame_piece_offset(frame_piece_offset),
      .s_frame_piece_rows  (frame_piece_rows),
      .s_frame_piece_end   (frame_piece_end),
      .s_frame_cells       (frame_cells),
      .s_frame_cslot       (frame_cslot),
      .credit_return       (credit_return),
      .pbrd_frame_room     (pbrd_frame_room),
      .m_pbrd_valid        (m_pbrd_valid),
      .m_pbrd_ready        (m_pbrd_ready),
      .m_pbrd_data         (m_pbrd_data),
      .m_pbfree_valid      (m_pbfree_valid),
      .m_pbfree_data       (m_pbfree_data),
      .item_valid          (item_valid),
      .item_sop            (item_sop),
      .item_row            (item_row),
      .item_start          (item_start),
      .item_count          (item_count),
      .item_fill           (item_fill),
      .item_cross          (item_cross),
      .item_emit           (item_emit),
      .item_header         (item_header),
      .item_ipv6           (item_ipv6),
      .item_last           (item_last),
      .item_keep_len       (item_keep_len),
      .item_icrc_valid     (item_icrc_valid),
      .item_icrc_eop       (item_icrc_eop),
      .item_icrc_len       (item_icrc_len),
      .item_crc_here       (item_crc_here),
      .item_crc_shift      (item_crc_shift),
      .item_cslot          (item_cslot)
  );

  // ==========================================================================
  // Byte shifter, packer and ICRC
  // ==========================================================================
  wire                   beat_valid;
  wire [ `DN_DATA_W-1:0] beat_data;
  wire                   beat_sop;
  wire                   beat_last;
  wire [            7:0] beat_keep_len;
  wire                   beat_crc_here;
  wire [            7:0] beat_crc_shift;
  wire [ `DN_BOWN_W-1:0] beat_cslot;
  wire                   crc_valid;
  wire [           31:0] crc_value;

  dn_build_pack pack (
      .clk             (clk),
      .rst             (rst),
      .item_valid      (item_valid),
      .item_sop        (item_sop),
      .item_row        (item_row),
      .item_start      (item_start),
      .item_count      (item_count),
      .item_fill       (item_fill),
      .item_cross      (item_cross),
      .item_emit       (item_emit),
      .item_header     (item_header),
      .item_ipv6       (item_ipv6),
      .item_last       (item_last),
      .item_keep_len   (item_keep_len),
      .item_icrc_valid (item_icrc_valid),
      .item_icrc_eop   (item_icrc_eop),
      .item_icrc_len   (item_icrc_len),
      .item_crc_here   (item_crc_here),
      .item_crc_shift  (item_crc_shift),
      .item_cslot      (item_cslot),
      .s_pbrd_rsp_valid(s_pbrd_rsp_valid),
      .s_pbrd_rsp_data (s_pbrd_rsp_data),
      .beat_valid      (beat_valid),
      .beat_data       (beat_data),
      .beat_sop        (beat_sop),
      .beat_last       (beat_last),
      .beat_keep_len   (beat_keep_len),
      .beat_crc_here   (beat_crc_here),
      .beat_crc_shift  (beat_crc_shift),
      .beat_cslot      (beat_cslot),
      .crc_valid       (crc_valid),
      .crc_value       (crc_value)
  );

  // ==========================================================================
  // Output queue
  // ==========================================================================
  wire tx_frame;

  dn_build_out #(
      .BEAT_DEPTH(BEAT_DEPTH),
      .COUNT_W   (COUNT_W),
      .ICRC_WAIT (ICRC_WAIT)
  ) out (
      .clk             (clk),
      .rst             (rst),
      .beat_valid      (beat_valid),
      .beat_data       (beat_data),
      .beat_sop        (beat_sop),
      .beat_last       (beat_last),
      .beat_keep_len   (beat_keep_len),
      .beat_crc_here   (beat_crc_here),
      .beat_crc_shift  (beat_crc_shift),
      .beat_cslot      (beat_cslot),
      .crc_valid       (crc_valid),
      .crc_value       (crc_value),
      .credit_return   (credit_return),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .m_axis_tx_tdata (m_axis_tx_tdata),
      .m_axis_tx_tkeep (m_axis_tx_tkeep),
      .m_axis_tx_tlast (m_axis_tx_tlast),
      .m_bunpin_valid  (m_bunpin_valid),
      .m_bunpin_data   (m_bunpin_data),
      .m_sent_valid    (m_sent_valid),
      .m_sent_data     (m_sent_data),
      .tx_frame        (tx_frame)
  );

  // ==========================================================================
  // Counter events
  // ==========================================================================
  reg [`DN_NUM_CNT-1:0] cnt_event_bits;

  always @* begin
    cnt_event_bits                    = {`DN_NUM_CNT{1'b0}};
    cnt_event_bits[`DN_CNT_TX_FRAMES] = tx_frame;
  end

  assign cnt_event = cnt_event_bits;

endmodule
