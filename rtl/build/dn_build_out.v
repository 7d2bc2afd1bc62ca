// ----------------------------------------------------------------------------
// dn_build_out.v
// Packet builder output queue and ICRC insertion
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_build_out #(
  parameter BEAT_DEPTH = 32,
  parameter COUNT_W    = 6,
  parameter ICRC_WAIT  = 8
) (
  input wire clk,
  input wire rst,

  // frame beats from the packer
  input wire                   beat_valid,
  input wire [ `DN_DATA_W-1:0] beat_data,
  input wire                   beat_sop,
  input wire                   beat_last,
  input wire [            7:0] beat_keep_len,
  input wire                   beat_crc_here,
  input wire [            7:0] beat_crc_shift,
  input wire [ `DN_BOWN_W-1:0] beat_cslot,
  input wire                   crc_valid,
  input wire [           31:0] crc_value,

  // beat left the queue
  output wire credit_return,

  // frames to the MAC
  output wire                  m_axis_tx_tvalid,
  input  wire                  m_axis_tx_tready,
  output wire [`DN_DATA_W-1:0] m_axis_tx_tdata,
  output wire [`DN_KEEP_W-1:0] m_axis_tx_tkeep,
  output wire                  m_axis_tx_tlast,

  // frame sent: response pin released, request frame sent
  output wire                   m_bunpin_valid,
  output wire [`DN_UNPIN_W-1:0] m_bunpin_data,
  output wire                   m_sent_valid,
  output wire [ `DN_SENT_W-1:0] m_sent_data,
  output wire                   tx_frame
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam DATA_W = `DN_DATA_W;
  localparam LANES = `DN_KEEP_W;
  localparam ENTRY_W = DATA_W + 1 + 1 + 8 + 1 + 8 + `DN_BOWN_W;
  localparam SLICE_W = DATA_W + LANES + 1 + `DN_BOWN_W;
  localparam CRC_W = 32;

  // ==========================================================================
  // Beat queue and ICRC queue
  // ==========================================================================
  wire [ENTRY_W-1:0] beat_entry = {
    beat_data, beat_sop, beat_last, beat_keep_len, beat_crc_here, beat_crc_shift, beat_cslot
  };
  // credits keep room in the queue, checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_valid;
  wire head_ready;
  wire [ENTRY_W-1:0] head_entry;

  dn_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(BEAT_DEPTH)
  ) beat_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(beat_valid),
      .s_ready(queue_ready),
      .s_data (beat_entry),
      .m_valid(head_valid),
      .m_ready(head_ready),
      .m_data (head_entry),
      // occupancy is counted locally
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // one ICRC per frame with a reserved beat, checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire             crc_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             crc_head_valid;
  wire             crc_head_ready;
  wire [CRC_W-1:0] crc_head;

  dn_fifo #(
      .WIDTH(CRC_W),
      .DEPTH(BEAT_DEPTH)
  ) crc_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(crc_valid),
      .s_ready(crc_queue_ready),
      .s_data (crc_value),
      .m_valid(crc_head_valid),
      .m_ready(crc_head_ready),
      .m_data (crc_head),
      // occupancy is counted locally
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [     DATA_W-1:0] head_data;
  wire                   head_sop;
  wire                   head_last;
  wire [            7:0] head_keep_len;
  wire                   head_crc_here;
  wire [            7:0] head_crc_shift;
  wire [ `DN_BOWN_W-1:0] head_cslot;

  assign {head_data, head_sop, head_last, head_keep_len, head_crc_here, head_crc_shift,
          head_cslot} = head_entry;

  // ==========================================================================
  // Release rules
  // ==========================================================================
  // A frame starts only when its ICRC is known or enough beats wait behind its
  // first beat, so the ICRC is ready before the last beat and the MAC never
  // sees a gap inside a frame.
  reg [COUNT_W-1:0] occupancy_reg;
  wire slice_ready;
  wire crc_ok = ~head_crc_here | crc_head_valid;
  wire start_ok = ~head_sop | crc_head_valid | (occupancy_reg >= ICRC_WAIT[COUNT_W-1:0]);

  assign head_ready     = head_valid & crc_ok & start_ok & slice_ready;
  assign crc_head_ready = head_ready & head_last;
  assign credit_return  = head_ready;

  always @(posedge clk) begin
    if (rst) begin
      occupancy_reg <= {COUNT_W{1'b0}};
    end else begin
      occupancy_reg <= occupancy_reg + {{(COUNT_W - 1) {1'b0}}, beat_valid} -
                       {{(COUNT_W - 1) {1'b0}}, head_ready};
    end
  end

  // ==========================================================================
  // ICRC insertion, least significant byte first
  // ==========================================================================
  // lanes below the frame start hold the bytes of a shift below zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W+23:0] crc_wide = {{(DATA_W - 8) {1'b0}}, crc_head} << ({3'd0, head_crc_shift} * 8);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DATA_W-1:0]  out_data  = head_data | (head_crc_here ? crc_wide[DATA_W+23:24] :
                                                              {DATA_W{1'b0}});
  reg [LANES-1:0] out_keep;
  integer lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      out_keep[lane] = (lane < head_keep_len);
    end
  end

  // ==========================================================================
  // Output register slice
  // ==========================================================================
  wire                   slice_valid;
  wire [    SLICE_W-1:0] slice_data;
  wire [ `DN_BOWN_W-1:0] slice_cslot;

  dn_skid #(
      .WIDTH(SLICE_W)
  ) out_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(head_ready),
      .s_ready(slice_ready),
      .s_data ({out_data, out_keep, head_last, head_cslot}),
      .m_valid(slice_valid),
      .m_ready(m_axis_tx_tready),
      .m_data (slice_data)
  );

  assign m_axis_tx_tvalid = slice_valid & ~rst;
  assign {m_axis_tx_tdata, m_axis_tx_tkeep, m_axis_tx_tlast, slice_cslot} = slice_data;

  // ==========================================================================
  // Pin release, sent notice and frame count
  // ==========================================================================
  reg                  sent_reg;
  reg [`DN_BOWN_W-1:0] sent_cslot_reg;

  always @(posedge clk) begin
    if (rst) begin
      sent_reg <= 1'b0;
    end else begin
      sent_reg <= m_axis_tx_tvalid & m_axis_tx_tready & m_axis_tx_tlast;
    end
  end

  always @(posedge clk) begin
    if (m_axis_tx_tvalid & m_axis_tx_tready & m_axis_tx_tlast) begin
      sent_cslot_reg <= slice_cslot;
    end
  end

  assign m_bunpin_valid = sent_reg & ~rst & sent_cslot_reg[`DN_BOWN_RESP];
  assign m_bunpin_data  = {`DN_PIN_SHORT, sent_cslot_reg[`DN_BOWN_CSLOT]};
  assign m_sent_valid   = sent_reg & ~rst & ~sent_cslot_reg[`DN_BOWN_RESP];
  assign m_sent_data    = sent_cslot_reg[`DN_BOWN_CSLOT];
  assign tx_frame       = sent_reg & ~rst;

endmodule
