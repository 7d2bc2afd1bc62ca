// ----------------------------------------------------------------------------
// dn_build_seq.v
// Packet builder row sequencer and beat credits
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_build_seq #(
  parameter CREDITS  = 32,
  parameter CREDIT_W = 6
) (
  input wire clk,
  input wire rst,

  // frame records
  input  wire                   s_frame_valid,
  output wire                   s_frame_ready,
  input  wire [          815:0] s_frame_header,
  input  wire [            6:0] s_frame_hdr_len,
  input  wire [           12:0] s_frame_length,
  input  wire [            5:0] s_frame_beats,
  input  wire                   s_frame_ipv6,
  input  wire [            2:0] s_frame_num_pieces,
  input  wire [           23:0] s_frame_piece_row,
  input  wire [           27:0] s_frame_piece_offset,
  input  wire [           23:0] s_frame_piece_rows,
  input  wire [           31:0] s_frame_piece_end,
  input  wire [`DN_PKT_MAX_CELLS*`DN_CELL_W-1:0] s_frame_cells,
  input  wire [ `DN_BOWN_W-1:0] s_frame_cslot,

  // beats leaving the output queue
  input wire credit_return,

  // payload row reads and read_cell release
  input  wire                  pbrd_frame_room,
  output wire                  m_pbrd_valid,
  input  wire                  m_pbrd_ready,
  output wire [`DN_PBRD_W-1:0] m_pbrd_data,
  output wire                  m_pbfree_valid,
  output wire [`DN_CELL_W-1:0] m_pbfree_data,

  // items to the packer, one cycle after issue
  output reg                   item_valid,
  output reg                   item_sop,
  output reg                   item_row,
  output reg [            6:0] item_start,
  output reg [            7:0] item_count,
  output reg [            6:0] item_fill,
  output reg                   item_cross,
  output reg                   item_emit,
  output reg [          815:0] item_header,
  output reg                   item_ipv6,
  output reg                   item_last,
  output reg [            7:0] item_keep_len,
  output reg                   item_icrc_valid,
  output reg                   item_icrc_eop,
  output reg [            7:0] item_icrc_len,
  output reg                   item_crc_here,
  output reg [            7:0] item_crc_shift,
  output reg [ `DN_BOWN_W-1:0] item_cslot
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam ROW_BYTES = 128;

  // ==========================================================================
  // Frame state
  // ==========================================================================
  reg                 start_reg;
  reg                 flush_reg;
  reg  [         1:0] piece_reg;
  reg  [         5:0] row_reg;
  reg  [         6:0] fill_reg;
  reg  [         5:0] beats_reg;
  reg  [CREDIT_W-1:0] reserved_reg;

  // current piece
  wire [         5:0] piece_row0 = s_frame_piece_row[piece_reg*6+:6];
  wire [         6:0] piece_offset = s_frame_piece_offset[piece_reg*7+:7];
  wire [         5:0] piece_rows = s_frame_piece_rows[piece_reg*6+:6];
  wire [         7:0] piece_end = s_frame_piece_end[piece_reg*8+:8];
  wire [         1:0] piece_next = piece_reg + 2'd1;
  wire [         5:0] next_row0 = s_frame_piece_row[piece_next*6+:6];

  wire                row_phase = (s_frame_num_pieces != 3'd0) & ~flush_reg;
  wire                first_row = (row_reg == 6'd0);
  wire [         5:0] row_after = row_reg + 6'd1;
  wire                last_row = (row_after == piece_rows);
  wire                last_piece = ({1'b0, piece_reg} == s_frame_num_pieces - 3'd1);
  wire                final_row = row_phase & last_row & last_piece;

  // ==========================================================================
  // Item geometry
  // ==========================================================================
  wire [         6:0] start_lane = first_row ? piece_offset : 7'd0;
  wire [         7:0] end_lane = last_row ? piece_end : ROW_BYTES[7:0];
  wire [         7:0] count = row_phase ? end_lane - {1'b0, start_lane} : 8'd0;
  wire [         6:0] fill = start_reg ? s_frame_hdr_len : fill_reg;
  wire [         8:0] fill_sum = {2'd0, fill} + {1'b0, count};
  wire                crossing = fill_sum[7] | fill_sum[8];
  wire                emit = crossing | final_row | ~row_phase;
  wire [         5:0] beats_next = beats_reg + {5'd0, emit};
  wire                beat_last = (beats_reg == s_frame_beats - 6'd1);

  // The final item of a frame always emits, so the frame ends when the beat
  // count is one short of the total. Comparing the registered count keeps the
  // lane arithmetic off the path into the frame queue pop.
  wire                frame_done = beat_last & (final_row | ~row_phase);

  wire                credit_ok = (reserved_reg < CREDITS[CREDIT_W-1:0]);
  // A frame's first row read waits for the payload buffer's frame room, so
  // its later row reads are never refused.
  wire                pbrd_ok = ~row_phase | (m_pbrd_ready & (~start_reg | pbrd_frame_room));
  wire                issue = s_frame_valid & credit_ok & pbrd_ok;

  assign s_frame_ready = issue & frame_done;

  always @(posedge clk) begin
    if (rst) begin
      start_reg <= 1'b1;
      flush_reg <= 1'b0;
      piece_reg <= 2'd0;
      row_reg   <= 6'd0;
      fill_reg  <= 7'd0;
      beats_reg <= 6'd0;
    end else if (issue) begin
      if (frame_done) begin
        start_reg <= 1'b1;
        flush_reg <= 1'b0;
        piece_reg <= 2'd0;
        row_reg   <= 6'd0;
        fill_reg  <= 7'd0;
        beats_reg <= 6'd0;
      end else begin
        start_reg <= 1'b0;
        beats_reg <= beats_next;
        if (!row_phase) begin
          fill_reg <= 7'd0;
        end else if (final_row) begin
          flush_reg <= 1'b1;
          fill_reg  <= crossing ? fill_sum[6:0] : 7'd0;
        end else begin
          fill_reg <= fill_sum[6:0];
          if (last_row) begin
            piece_reg <= piece_next;
            row_reg   <= 6'd0;
          end else begin
            row_reg <= row_after;
          end
        end
      end
    end
  end

  // beats reserved in the output queue, including those still in flight
  always @(posedge clk) begin
    if (rst) begin
      reserved_reg <= {CREDIT_W{1'b0}};
    end else begin
      reserved_reg <= reserved_reg + {{(CREDIT_W - 1) {1'b0}}, issue & emit} -
                      {{(CREDIT_W - 1) {1'b0}}, credit_return};
    end
  end

  // ==========================================================================
  // Row reads and read_cell release
  // ==========================================================================
  wire [           5:0] packet_row = piece_row0 + row_reg;
  // cells hold two rows, so the row parity is not compared
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           5:0] follow_row = last_row ? next_row0 : packet_row + 6'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           4:0] cell_index = packet_row[5:1];

  // Padded to every value of the cell index, so no select runs past the end
  wire [32*`DN_CELL_W-1:0] frame_cells_padded = {{(32 * `DN_CELL_W - `DN_PKT_MAX_CELLS * `DN_CELL_W) {1'b0}}, s_frame_cells};
  wire [`DN_CELL_W-1:0] read_cell = frame_cells_padded[cell_index*`DN_CELL_W+:`DN_CELL_W];
  wire                  cell_leaves = final_row | (follow_row[5:1] != cell_index);

  assign m_pbrd_valid = issue & row_phase & ~rst;
  assign m_pbrd_data  = {read_cell, packet_row[0]};

  // release with the row data, two cycles after the read
  reg                  free_valid_reg[0:1];
  reg [`DN_CELL_W-1:0] free_cell_reg [0:1];

  always @(posedge clk) begin
    if (rst) begin
      free_valid_reg[0] <= 1'b0;
      free_valid_reg[1] <= 1'b0;
    end else begin
      free_valid_reg[0] <= issue & row_phase & cell_leaves;
      free_valid_reg[1] <= free_valid_reg[0];
    end
  end

  always @(posedge clk) begin
    free_cell_reg[0] <= read_cell;
    free_cell_reg[1] <= free_cell_reg[0];
  end

  assign m_pbfree_valid = free_valid_reg[1] & ~rst;
  assign m_pbfree_data  = free_cell_reg[1];

  // ==========================================================================
  // Beat flags
  // ==========================================================================
  wire [12:0] beat_base = {beats_reg, 7'd0};
  wire [12:0] data_end = s_frame_length - `DN_ICRC_BYTES;
  wire [13:0] data_left = {1'b0, data_end} - {1'b0, beat_base};
  // a frame holds under 8,192 bytes, the last beat needs the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] frame_left = {1'b0, s_frame_length} - {1'b0, beat_base};
  /* verilator lint_on UNUSEDSIGNAL */
  wire        icrc_valid = ~data_left[13] & (data_left != 14'd0);
  wire        icrc_eop = (data_left <= 14'd128);
  wire [13:0] crc_shift = data_left + 14'd3;
  wire        crc_here = ~crc_shift[13] & (crc_shift < 14'd131);

  always @(posedge clk) begin
    if (rst) begin
      item_valid <= 1'b0;
    end else begin
      item_valid <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      item_sop        <= start_reg;
      item_row        <= row_phase;
      item_start      <= start_lane;
      item_count      <= count;
      item_fill       <= fill;
      item_cross      <= crossing;
      item_emit       <= emit;
      item_header     <= s_frame_header;
      item_ipv6       <= s_frame_ipv6;
      item_last       <= beat_last;
      item_keep_len   <= beat_last ? frame_left[7:0] : ROW_BYTES[7:0];
      item_icrc_valid <= icrc_valid;
      item_icrc_eop   <= icrc_eop;
      item_icrc_len   <= icrc_eop ? data_left[7:0] : ROW_BYTES[7:0];
      item_crc_here   <= crc_here;
      item_crc_shift  <= crc_shift[7:0];
      item_cslot      <= s_frame_cslot;
    end
  end

endmodule
