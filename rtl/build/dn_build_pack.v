// ----------------------------------------------------------------------------
// dn_build_pack.v
// Packet builder byte shifter, beat packer and ICRC feed
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_build_pack (
  input wire clk,
  input wire rst,

  // items from the sequencer
  input wire                   item_valid,
  input wire                   item_sop,
  input wire                   item_row,
  input wire [            6:0] item_start,
  input wire [            7:0] item_count,
  input wire [            6:0] item_fill,
  input wire                   item_cross,
  input wire                   item_emit,
  input wire [          815:0] item_header,
  input wire                   item_ipv6,
  input wire                   item_last,
  input wire [            7:0] item_keep_len,
  input wire                   item_icrc_valid,
  input wire                   item_icrc_eop,
  input wire [            7:0] item_icrc_len,
  input wire                   item_crc_here,
  input wire [            7:0] item_crc_shift,
  input wire [ `DN_BOWN_W-1:0] item_cslot,

  // payload row data, two cycles after the read
  input wire                  s_pbrd_rsp_valid,
  input wire [`DN_DATA_W-1:0] s_pbrd_rsp_data,

  // frame beats without ICRC
  output reg                   beat_valid,
  output reg [ `DN_DATA_W-1:0] beat_data,
  output reg                   beat_sop,
  output reg                   beat_last,
  output reg [            7:0] beat_keep_len,
  output reg                   beat_crc_here,
  output reg [            7:0] beat_crc_shift,
  output reg [ `DN_BOWN_W-1:0] beat_cslot,

  // ICRC of each frame
  output wire        crc_valid,
  output wire [31:0] crc_value
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam LANES = `DN_BEAT_BYTES;
  localparam DATA_W = `DN_DATA_W;
  localparam HEADER_W = 816;
  localparam META_W = 1 + 1 + 1 + 1 + 816 + 1 + 1 + 8 + 1 + 1 + 8 + 8 + `DN_BOWN_W;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function [DATA_W-1:0] expand_lanes;
    input [LANES-1:0] lanes;
    integer i;
    begin
      expand_lanes = {DATA_W{1'b0}};
      for (i = 0; i < LANES; i = i + 1) begin
        expand_lanes[i*8+:8] = {8{lanes[i]}};
      end
    end
  endfunction

  // ==========================================================================
  // Stage I2: row data arrives, rotate amount and lane masks
  // ==========================================================================
  reg i2_valid_reg;
  reg i2_row_reg;
  reg [6:0] i2_start_reg;
  reg [7:0] i2_count_reg;
  reg [6:0] i2_fill_reg;
  reg [META_W-1:0] i2_meta_reg;

  wire [META_W-1:0] item_meta = {
    item_sop,
    item_cross,
    item_emit,
    item_ipv6,
    item_header,
    item_last,
    item_icrc_valid,
    item_keep_len,
    item_icrc_eop,
    item_crc_here,
    item_icrc_len,
    item_crc_shift,
    item_cslot
  };

  always @(posedge clk) begin
    if (rst) begin
      i2_valid_reg <= 1'b0;
    end else begin
      i2_valid_reg <= item_valid;
    end
  end

  always @(posedge clk) begin
    if (item_valid) begin
      i2_row_reg   <= item_row;
      i2_start_reg <= item_start;
      i2_count_reg <= item_count;
      i2_fill_reg  <= item_fill;
      i2_meta_reg  <= item_meta;
    end
  end

  wire [6:0] rotate_amount = i2_fill_reg - i2_start_reg;
  wire [8:0] fill_end = {2'd0, i2_fill_reg} + {1'b0, i2_count_reg};
  wire [DATA_W-1:0] row_data = (i2_row_reg & s_pbrd_rsp_valid) ? s_pbrd_rsp_data : {DATA_W{1'b0}};
  reg [LANES-1:0] current_lanes;
  reg [LANES-1:0] carry_lanes;
  integer lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      current_lanes[lane] = (lane >= i2_fill_reg) & (lane < fill_end);
      carry_lanes[lane]   = ($unsigned(lane + LANES) < fill_end);
    end
  end

  // ==========================================================================
  // Stage R1: rotate by whole groups of eight bytes
  // ==========================================================================
  wire [         3:0] coarse_amount = rotate_amount[6:3];
  // the upper half of the doubled word is the rotation
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*DATA_W-1:0] coarse_double = {row_data, row_data} << ({coarse_amount, 3'd0} * 8);
  /* verilator lint_on UNUSEDSIGNAL */

  reg                 r1_valid_reg;
  reg  [  DATA_W-1:0] r1_data_reg;
  reg  [         2:0] r1_fine_reg;
  reg  [   LANES-1:0] r1_current_reg;
  reg  [   LANES-1:0] r1_carry_reg;
  reg  [  META_W-1:0] r1_meta_reg;

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= i2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (i2_valid_reg) begin
      r1_data_reg    <= coarse_double[2*DATA_W-1:DATA_W];
      r1_fine_reg    <= rotate_amount[2:0];
      r1_current_reg <= current_lanes;
      r1_carry_reg   <= carry_lanes;
      r1_meta_reg    <= i2_meta_reg;
    end
  end

  // ==========================================================================
  // Stage R2: rotate by single bytes
  // ==========================================================================
  // the upper half of the doubled word is the rotation
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*DATA_W-1:0] fine_double = {r1_data_reg, r1_data_reg} << ({3'd0, r1_fine_reg} * 8);
  /* verilator lint_on UNUSEDSIGNAL */

  reg                 r2_valid_reg;
  reg  [  DATA_W-1:0] r2_data_reg;
  reg  [  DATA_W-1:0] r2_current_reg;
  reg  [  DATA_W-1:0] r2_carry_reg;
  reg  [  META_W-1:0] r2_meta_reg;

  always @(posedge clk) begin
    if (rst) begin
      r2_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (r1_valid_reg) begin
      r2_data_reg    <= fine_double[2*DATA_W-1:DATA_W];
      r2_current_reg <= expand_lanes(r1_current_reg);
      r2_carry_reg   <= expand_lanes(r1_carry_reg);
      r2_meta_reg    <= r1_meta_reg;
    end
  end

  // ==========================================================================
  // Stage M: merge into the open beat
  // ==========================================================================
  wire                   m_sop;
  wire                   m_cross;
  wire                   m_emit;
  wire                   m_ipv6;
  wire [   HEADER_W-1:0] m_header;
  wire                   m_last;
  wire                   m_icrc_valid;
  wire [            7:0] m_keep_len;
  wire                   m_icrc_eop;
  wire                   m_crc_here;
  wire [            7:0] m_icrc_len;
  wire [            7:0] m_crc_shift;
  wire [ `DN_BOWN_W-1:0] m_cslot;

  assign {m_sop, m_cross, m_emit, m_ipv6, m_header, m_last, m_icrc_valid, m_keep_len,
          m_icrc_eop, m_crc_here, m_icrc_len, m_crc_shift, m_cslot} = r2_meta_reg;

  reg  [DATA_W-1:0] open_reg;
  wire [DATA_W-1:0] merge_base = m_sop ? {{(DATA_W - HEADER_W) {1'b0}}, m_header} : open_reg;
  wire [DATA_W-1:0] merged = merge_base | (r2_data_reg & r2_current_reg);

  // bytes past the fill level of the open beat are kept zero, so pad bytes
  // and the ICRC lanes need no masking later
  always @(posedge clk) begin
    if (rst) begin
      open_reg <= {DATA_W{1'b0}};
    end else if (r2_valid_reg) begin
      if (!m_emit) begin
        open_reg <= merged;
      end else if (m_cross) begin
        open_reg <= r2_data_reg & r2_carry_reg;
      end else begin
        open_reg <= {DATA_W{1'b0}};
      end
    end
  end

  // a frame's first beat can be emitted by a later item than its header item
  reg open_first_reg;
  reg open_ipv6_reg;

  always @(posedge clk) begin
    if (rst) begin
      open_first_reg <= 1'b0;
    end else if (r2_valid_reg) begin
      open_first_reg <= (m_sop | open_first_reg) & ~m_emit;
    end
  end

  always @(posedge clk) begin
    if (r2_valid_reg & m_sop) begin
      open_ipv6_reg <= m_ipv6;
    end
  end

  reg       beat_icrc_valid;
  reg       beat_icrc_eop;
  reg [7:0] beat_icrc_len;
  reg       beat_ipv6;

  always @(posedge clk) begin
    if (rst) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= r2_valid_reg & m_emit;
    end
  end

  always @(posedge clk) begin
    if (r2_valid_reg & m_emit) begin
      beat_data       <= merged;
      beat_sop        <= m_sop | open_first_reg;
      beat_last       <= m_last;
      beat_keep_len   <= m_keep_len;
      beat_crc_here   <= m_crc_here;
      beat_crc_shift  <= m_crc_shift;
      beat_cslot      <= m_cslot;
      beat_icrc_valid <= m_icrc_valid;
      beat_icrc_eop   <= m_icrc_eop;
      beat_icrc_len   <= m_icrc_len;
      beat_ipv6       <= m_sop ? m_ipv6 : open_ipv6_reg;
    end
  end

  // ==========================================================================
  // ICRC feed: pseudo header masks on the first beat
  // ==========================================================================
  reg     [DATA_W-1:0] icrc_data;
  reg     [ LANES-1:0] icrc_keep;
  integer              k;

  always @* begin
    icrc_data = beat_data;
    if (beat_sop) begin
      icrc_data[111:48] = {64{1'b1}};
      if (beat_ipv6) begin
        icrc_data[119:112] = {4'h6, 4'hf};
        icrc_data[143:120] = {24{1'b1}};
        icrc_data[175:168] = 8'hff;
        icrc_data[495:480] = 16'hffff;
        icrc_data[535:528] = 8'hff;
      end else begin
        icrc_data[127:120] = 8'hff;
        icrc_data[183:176] = 8'hff;
        icrc_data[207:192] = 16'hffff;
        icrc_data[335:320] = 16'hffff;
        icrc_data[375:368] = 8'hff;
      end
    end
    for (k = 0; k < LANES; k = k + 1) begin
      icrc_keep[k] = (k < beat_icrc_len) & (~beat_sop | (k >= 6));
    end
  end

  dn_icrc icrc (
      .clk    (clk),
      .rst    (rst),
      .s_valid(beat_valid & beat_icrc_valid),
      .s_sop  (beat_sop),
      .s_eop  (beat_icrc_eop),
      .s_data (icrc_data),
      .s_keep (icrc_keep),
      .m_valid(crc_valid),
      .m_crc  (crc_value)
  );

endmodule
