// ----------------------------------------------------------------------------
// dn_resp_hostwr.v
// Placement write engine and the host write channel
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_hostwr #(
    parameter LANES  = 16,
    parameter LANE_W = 4
) (
    input wire clk,
    input wire rst,

    // pieces of the lanes
    input  wire [            LANES-1:0] s_piece_valid,
    output wire [            LANES-1:0] s_piece_ready,
    input  wire [LANES*`DN_RX_PID_W-1:0] s_piece_pid,
    input  wire [           13*LANES-1:0] s_piece_source,
    input  wire [ LANES*`DN_HADDR_W-1:0] s_piece_address,
    input  wire [           13*LANES-1:0] s_piece_length,
    input  wire [  LANES*`DN_QPN_W-1:0] s_piece_qpn,
    output wire                          done_valid,
    output wire [            LANE_W-1:0] done_lane,

    // RX buffer row reads
    output wire                  m_rxrd_resp_valid,
    input  wire                  m_rxrd_resp_ready,
    output wire [`DN_RXRD_W-1:0] m_rxrd_resp_data,
    input  wire                  s_rxrd_resp_rsp_valid,
    input  wire [`DN_DATA_W-1:0] s_rxrd_resp_rsp_data,

    // one-beat writes of the lanes: ring entries and atomic results
    input  wire [             LANES-1:0] s_write_valid,
    output wire [             LANES-1:0] s_write_ready,
    input  wire [LANES*`DN_WRBEAT_W-1:0] s_write_data,
    output wire                          write_taken,
    output wire [             LANE_W-1:0] write_lane,

    // host writes
    output wire                    m_rspwr_valid,
    input  wire                    m_rspwr_ready,
    output wire [`DN_WRBEAT_W-1:0] m_rspwr_data,
    output wire [      LANE_W-1:0] m_rspwr_lane
);

  // ==========================================================================
  // Write engine for placement pieces
  // ==========================================================================
  wire [       LANES-1:0] piece_grant;
  wire [      LANE_W-1:0] piece_lane;
  wire                    piece_any;
  wire                    writer_ready;
  wire                    beat_valid;
  wire                    beat_ready;
  wire [`DN_WRBEAT_W-1:0] beat_data;
  wire [      LANE_W-1:0] beat_lane;
  reg  [`DN_WRBEAT_W-1:0] beat_owned;
  reg  [            19:0] beat_user;

  dn_rr_arb #(
      .N(LANES)
  ) u_piece_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (s_piece_valid),
      .advance    (writer_ready),
      .grant      (piece_grant),
      .grant_index(piece_lane),
      .grant_valid(piece_any)
  );

  assign s_piece_ready = writer_ready ? piece_grant : {LANES{1'b0}};

  // A piece is done the cycle after its last beat leaves the output slice,
  // which is when the lane that gave it may release its packet.
  dn_resp_beats #(
      .TAG_W       (LANE_W),
      .WHOLE_BURSTS(1),
      .OUTPUT_SLICE(1)
  ) u_write (
      .clk                  (clk),
      .rst                  (rst),
      .s_piece_valid        (piece_any),
      .s_piece_ready        (writer_ready),
      .s_piece_tag          (piece_lane),
      .done_valid           (done_valid),
      .done_tag             (done_lane),
      .s_piece_pid          (s_piece_pid[piece_lane*`DN_RX_PID_W+:`DN_RX_PID_W]),
      .s_piece_source       (s_piece_source[13*piece_lane+:13]),
      .s_piece_address      (s_piece_address[piece_lane*`DN_HADDR_W+:`DN_HADDR_W]),
      .s_piece_length       (s_piece_length[13*piece_lane+:13]),
      .m_rxrd_resp_valid    (m_rxrd_resp_valid),
      .m_rxrd_resp_ready    (m_rxrd_resp_ready),
      .m_rxrd_resp_data     (m_rxrd_resp_data),
      .s_rxrd_resp_rsp_valid(s_rxrd_resp_rsp_valid),
      .s_rxrd_resp_rsp_data (s_rxrd_resp_rsp_data),
      .m_beat_valid         (beat_valid),
      .m_beat_ready         (beat_ready),
      .m_beat_data          (beat_data),
      .m_beat_tag           (beat_lane)
  );

  // a placement write names its QP, so a host error on it moves that QP alone
  // to ERROR
  always @* begin
    beat_user                   = 20'd0;
    beat_user[`DN_WRUSER_QPV]   = 1'b1;
    beat_user[`DN_WRUSER_QPN]   = s_piece_qpn[beat_lane*`DN_QPN_W+:`DN_QPN_W];
    beat_owned                  = beat_data;
    beat_owned[`DN_WRBEAT_USER] = beat_user;
  end

  // ==========================================================================
  // Host writes: placement bursts, ring entries and atomic results
  // ==========================================================================
  // A placement burst keeps the channel from its first beat to its last, and
  // a lane's one-beat write goes only between bursts. A lane write once
  // offered stays on the channel until it is taken.
  reg               burst_open_reg;
  reg               lane_hold_reg;
  wire [ LANES-1:0] write_grant;
  wire              write_any;
  wire              beat_fire = beat_valid & beat_ready;
  wire              lane_write = lane_hold_reg | (write_any & ~beat_valid & ~burst_open_reg);

  dn_resp_pick #(
      .N(LANES)
  ) u_write_pick (
      .clk        (clk),
      .rst        (rst),
      .request    (s_write_valid),
      .ready      (m_rspwr_ready & lane_write),
      .grant      (write_grant),
      .grant_index(write_lane),
      .grant_valid(write_any)
  );

  always @(posedge clk) begin
    if (rst) begin
      burst_open_reg <= 1'b0;
      lane_hold_reg  <= 1'b0;
    end else begin
      if (beat_fire) begin
        burst_open_reg <= ~beat_data[`DN_WRBEAT_LAST];
      end
      lane_hold_reg <= lane_write & ~m_rspwr_ready;
    end
  end

  assign m_rspwr_valid = lane_write | beat_valid;
  assign m_rspwr_data  = lane_write ? s_write_data[write_lane*`DN_WRBEAT_W+:`DN_WRBEAT_W] :
                                      beat_owned;
  assign m_rspwr_lane  = lane_write ? write_lane : beat_lane;
  assign beat_ready    = m_rspwr_ready & ~lane_write;
  assign write_taken   = m_rspwr_ready & lane_write;
  assign s_write_ready = write_taken ? write_grant : {LANES{1'b0}};

endmodule
