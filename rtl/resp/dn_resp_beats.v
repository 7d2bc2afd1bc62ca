// ----------------------------------------------------------------------------
// dn_resp_beats.v
// Placement write beats, several pieces in flight
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_resp_beats #(
    parameter TAG_W        = 4,
    parameter WHOLE_BURSTS = 0,
    parameter OUTPUT_SLICE = 0
) (
    input wire clk,
    input wire rst,

    // one piece: frame bytes to a physical address
    input  wire                    s_piece_valid,
    output wire                    s_piece_ready,
    input  wire [       TAG_W-1:0] s_piece_tag,
    input  wire [`DN_RX_PID_W-1:0] s_piece_pid,
    input  wire [            12:0] s_piece_source,
    input  wire [ `DN_HADDR_W-1:0] s_piece_address,
    input  wire [            12:0] s_piece_length,

    // piece's last beat taken, the cycle after
    output reg              done_valid,
    output reg  [TAG_W-1:0] done_tag,

    // RX buffer row reads
    output wire                  m_rxrd_resp_valid,
    input  wire                  m_rxrd_resp_ready,
    output wire [`DN_RXRD_W-1:0] m_rxrd_resp_data,
    input  wire                  s_rxrd_resp_rsp_valid,
    input  wire [`DN_DATA_W-1:0] s_rxrd_resp_rsp_data,

    // write beats
    output wire                    m_beat_valid,
    input  wire                    m_beat_ready,
    output wire [`DN_WRBEAT_W-1:0] m_beat_data,
    output wire [       TAG_W-1:0] m_beat_tag
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam ROWS_AHEAD = 8;
  localparam PIECES_AHEAD = 4;
  localparam READS_AHEAD = 2;
  localparam SHAPE_W = TAG_W + `DN_HADDR_W + 7 + 7 + 6 + 7 + 8;
  localparam READ_W = `DN_RX_PID_W + 6 + 6;

  // ==========================================================================
  // Stage 1: piece geometry and row reads
  // ==========================================================================
  // A piece's row reads start in the cycle after the previous piece's last
  // read, so the rows of later pieces wait in the row queue while the beats
  // of this one are still being sent.
  wire [13:0] base = {1'b0, s_piece_source} - {7'd0, s_piece_address[6:0]};

  // only the row numbers of these byte sums are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] end_byte = s_piece_source + s_piece_length - 13'd1;
  wire [13:0] span = {7'd0, s_piece_address[6:0]} + {1'b0, s_piece_length} + 14'd127;
  /* verilator lint_on UNUSEDSIGNAL */

  wire shape_ready;
  wire read_queue_ready;

  assign s_piece_ready = read_queue_ready & shape_ready;

  wire load = s_piece_valid & s_piece_ready;

  // read queue
  wire [READ_W-1:0] read_in = {s_piece_pid, base[13] ? 6'd0 : base[12:7], end_byte[12:7]};
  wire              read_queue_valid;
  wire              read_start;
  wire [READ_W-1:0] read_out;

  dn_fifo #(
      .WIDTH(READ_W),
      .DEPTH(READS_AHEAD)
  ) u_read_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(load),
      .s_ready(read_queue_ready),
      .s_data (read_in),
      .m_valid(read_queue_valid),
      .m_ready(read_start),
      .m_data (read_out),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  // row reads
  reg                     reading_reg;
  reg  [`DN_RX_PID_W-1:0] pid_reg;
  reg  [             5:0] read_row_reg;
  reg  [             5:0] read_last_reg;
  reg  [             3:0] credit_reg;
  wire                    read_fire = m_rxrd_resp_valid & m_rxrd_resp_ready;
  wire                    read_end = read_fire & (read_row_reg == read_last_reg);
  wire                    row_pop;

  assign read_start        = read_queue_valid & (~reading_reg | read_end);
  assign m_rxrd_resp_valid = reading_reg & (credit_reg != 4'd0);
  assign m_rxrd_resp_data  = {read_row_reg, pid_reg};

  always @(posedge clk) begin
    if (rst) begin
      reading_reg <= 1'b0;
      credit_reg  <= ROWS_AHEAD;
    end else begin
      credit_reg <= credit_reg - {3'd0, read_fire} + {3'd0, row_pop};
      if (read_start) begin
        reading_reg <= 1'b1;
      end else if (read_end) begin
        reading_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (read_start) begin
      {pid_reg, read_row_reg, read_last_reg} <= read_out;
    end else if (read_fire) begin
      read_row_reg <= read_row_reg + 1'b1;
    end
  end

  wire [    SHAPE_W-1:0] shape_in = {
    s_piece_tag,
    s_piece_address,
    s_piece_length[6:0],
    base[6:0],
    end_byte[12:7],
    span[13:7],
    base[13] ? 8'hff : {2'b00, base[12:7]}
  };
  wire                   shape_valid;
  wire                   shape_take;
  wire [    SHAPE_W-1:0] shape_out;

  dn_fifo #(
      .WIDTH(SHAPE_W),
      .DEPTH(PIECES_AHEAD)
  ) u_shape_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(load),
      .s_ready(shape_ready),
      .s_data (shape_in),
      .m_valid(shape_valid),
      .m_ready(shape_take),
      .m_data (shape_out),
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
  );

  wire                  row_valid;
  wire [`DN_DATA_W-1:0] row_data;
  wire [           3:0] rows_queued;

  dn_fifo #(
      .WIDTH(`DN_DATA_W),
      .DEPTH(ROWS_AHEAD)
  ) u_row_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rxrd_resp_rsp_valid),
      // room is kept by the read credit
      // slang lint_off empty-output-connection
      /* verilator lint_off PINCONNECTEMPTY */
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      // slang lint_on empty-output-connection
      .s_data (s_rxrd_resp_rsp_data),
      .m_valid(row_valid),
      .m_ready(row_pop),
      .m_data (row_data),
      .count  (rows_queued)
  );

  // ==========================================================================
  // Stage 2: piece being sent
  // ==========================================================================
  reg                   busy_reg;
  reg [      TAG_W-1:0] tag_reg;
  reg [`DN_HADDR_W-1:0] address_reg;
  reg [            6:0] length_low_reg;
  reg [            6:0] shift_reg;
  reg [            5:0] last_row_reg;
  reg [            6:0] beats_reg;
  wire                  last_beat;

  wire [      TAG_W-1:0] shape_tag;
  wire [`DN_HADDR_W-1:0] shape_address;
  wire [            6:0] shape_length_low;
  wire [            6:0] shape_shift;
  wire [            5:0] shape_last_row;
  wire [            6:0] shape_beats;
  wire [            7:0] shape_window;

  assign {shape_tag, shape_address, shape_length_low, shape_shift, shape_last_row, shape_beats,
          shape_window} = shape_out;

  // the next piece is loaded in the cycle of the last beat
  assign shape_take = shape_valid & (~busy_reg | last_beat);

  always @(posedge clk) begin
    if (shape_take) begin
      tag_reg        <= shape_tag;
      address_reg    <= shape_address;
      length_low_reg <= shape_length_low;
      shift_reg      <= shape_shift;
      last_row_reg   <= shape_last_row;
      beats_reg      <= shape_beats;
    end
  end

  // ==========================================================================
  // Beat assembly over a two-row window
  // ==========================================================================
  // Rows before the first and after the last of the piece are zeros, so the
  // window slides over a fixed sequence whatever the alignment.
  reg [6:0] beat_reg;
  reg signed [7:0] window_row_reg;
  reg [`DN_DATA_W-1:0] low_row_reg;
  reg low_valid_reg;

  wire signed [7:0] high_row = window_row_reg + 8'sd1;
  wire low_in_range = (window_row_reg >= 0) & (window_row_reg <= $signed({2'b00, last_row_reg}));
  wire low_needs_pop = ~low_valid_reg & low_in_range;
  wire high_in_range = (high_row >= 0) & (high_row <= $signed({2'b00, last_row_reg}));
  wire high_needed = (shift_reg != 7'd0);

  // The low row is taken first and the high row is looked at in place. A
  // beat that needs no high row takes its low row straight from the queue,
  // so a one-row piece costs one cycle.
  wire high_used = high_needed & high_in_range;
  wire direct = busy_reg & low_needs_pop & ~high_used & row_valid;
  wire [`DN_DATA_W-1:0] low_row = low_valid_reg ? low_row_reg :
                                  direct ? row_data : {`DN_DATA_W{1'b0}};
  wire high_ready = ~high_used | ((low_valid_reg | ~low_in_range) & row_valid);
  wire [`DN_DATA_W-1:0] high_row_data = high_used ? row_data : {`DN_DATA_W{1'b0}};

  wire beat_ready_inputs = direct | (busy_reg & ~low_needs_pop & high_ready);
  wire [2*`DN_DATA_W-1:0] pair = {high_row_data, low_row};
  wire [`DN_DATA_W-1:0] shifted = pair[{1'b0, shift_reg, 3'd0}+:`DN_DATA_W];

  // strobes
  wire [6:0] first_lane = (beat_reg == 7'd0) ? address_reg[6:0] : 7'd0;
  wire [6:0] end_lane = address_reg[6:0] + length_low_reg - 7'd1;
  wire [6:0] last_lane = (beat_reg == beats_reg - 7'd1) ? end_lane : 7'd127;
  reg [`DN_KEEP_W-1:0] strobe;
  integer lane;

  always @* begin
    for (lane = 0; lane < `DN_KEEP_W; lane = lane + 1) begin
      strobe[lane] = (lane >= first_lane) && (lane <= last_lane);
    end
  end

  // bursts stop at 512-byte boundaries and at four beats
  wire [ `DN_HADDR_W-1:0] beat_address = {address_reg[`DN_HADDR_W-1:7], 7'd0} +
                                    {{(`DN_HADDR_W - 14) {1'b0}}, beat_reg, 7'd0};
  reg [2:0] burst_left_reg;
  wire [6:0] beats_left = beats_reg - beat_reg;
  wire [2:0] to_boundary = 3'd4 - {1'b0, beat_address[8:7]};
  wire [2:0] burst_beats = (beats_left < {4'd0, to_boundary}) ? beats_left[2:0] : to_boundary;
  wire burst_first = (burst_left_reg == 3'd0);

  reg [`DN_WRBEAT_W-1:0] beat_data;

  always @* begin
    beat_data                   = {`DN_WRBEAT_W{1'b0}};
    beat_data[`DN_WRBEAT_DATA]  = (shift_reg == 7'd0) ? low_row : shifted;
    beat_data[`DN_WRBEAT_STRB]  = strobe;
    beat_data[`DN_WRBEAT_ADDR]  = beat_address;
    beat_data[`DN_WRBEAT_BEATS] = burst_first ? burst_beats : burst_left_reg;
    beat_data[`DN_WRBEAT_LAST]  = burst_first ? (burst_beats == 3'd1) : (burst_left_reg == 3'd1);
  end

  // Whole bursts
  // With WHOLE_BURSTS set, a burst starts only once its rows are queued, one
  // a beat to the 512-byte boundary, one more for a shift and one less for a
  // held row. A started burst holds the host write channel, and a row it had
  // still to read could lose the RX buffer read port to reliability, whose
  // writes then waited behind the gap. A row reaches the head of the queue
  // three cycles after it arrives, so at least three rows are asked for, or
  // the rest of the piece with every row that old.
  reg  [6:0] rows_left_reg;
  reg  [1:0] rows_arrived_reg;
  wire [6:0] shape_first_row = shape_window[7] ? 7'd0 : shape_window[6:0];
  wire [3:0] rows_settled = rows_queued - {3'd0, rows_arrived_reg[0]} -
                            {3'd0, rows_arrived_reg[1]};
  wire [3:0] burst_rows = {1'b0, to_boundary} + {3'd0, high_needed} - {3'd0, low_valid_reg};
  wire [3:0] flow_rows = 4'd3 + {3'd0, high_needed} - {3'd0, low_valid_reg};
  wire       rows_at_hand = ((rows_queued >= burst_rows) & (rows_queued >= flow_rows)) |
                            ({3'd0, rows_settled} >= rows_left_reg);
  wire       burst_open = ~burst_first | rows_at_hand | (WHOLE_BURSTS == 0);

  always @(posedge clk) begin
    if (rst) begin
      rows_arrived_reg <= 2'd0;
    end else begin
      rows_arrived_reg <= {rows_arrived_reg[0], s_rxrd_resp_rsp_valid};
    end
  end

  always @(posedge clk) begin
    if (shape_take) begin
      rows_left_reg <= {1'b0, shape_last_row} - shape_first_row + 7'd1;
    end else begin
      rows_left_reg <= rows_left_reg - {6'd0, row_pop};
    end
  end

  wire beat_offer = beat_ready_inputs & burst_open;

  wire beat_ready;
  wire beat_fire = beat_offer & beat_ready;
  wire piece_end = (beat_reg == beats_reg - 7'd1);

  assign last_beat = beat_fire & piece_end;

  // ==========================================================================
  // Output
  // ==========================================================================
  // With the slice, the ready of the beat output stops at a register slice,
  // and a piece is done only when its last beat leaves the slice.
  wire             done_next;
  wire [TAG_W-1:0] done_tag_next;

  generate
    if (OUTPUT_SLICE) begin : g_slice
      wire slice_last;

      dn_skid #(
          .WIDTH(1 + TAG_W + `DN_WRBEAT_W)
      ) u_slice (
          .clk    (clk),
          .rst    (rst),
          .s_valid(beat_offer),
          .s_ready(beat_ready),
          .s_data ({piece_end, tag_reg, beat_data}),
          .m_valid(m_beat_valid),
          .m_ready(m_beat_ready),
          .m_data ({slice_last, m_beat_tag, m_beat_data})
      );

      assign done_next     = m_beat_valid & m_beat_ready & slice_last;
      assign done_tag_next = m_beat_tag;
    end else begin : g_direct
      assign m_beat_valid  = beat_offer;
      assign m_beat_tag    = tag_reg;
      assign m_beat_data   = beat_data;
      assign beat_ready    = m_beat_ready;
      assign done_next     = last_beat;
      assign done_tag_next = tag_reg;
    end
  endgenerate

  // the low row pops when it is loaded or sent, the high row when it moves
  // down
  wire low_load = busy_reg & low_needs_pop & high_used & row_valid;
  wire high_move = beat_fire & high_used;

  assign row_pop = low_load | high_move | (direct & beat_fire);

  always @(posedge clk) begin
    if (rst) begin
      busy_reg       <= 1'b0;
      low_valid_reg  <= 1'b0;
      burst_left_reg <= 3'd0;
      done_valid     <= 1'b0;
    end else begin
      done_valid <= done_next;
      if (shape_take) begin
        busy_reg <= 1'b1;
      end else if (last_beat) begin
        busy_reg <= 1'b0;
      end
      if (shape_take | last_beat) begin
        low_valid_reg <= 1'b0;
      end else if (low_load) begin
        low_valid_reg <= 1'b1;
      end else if (beat_fire) begin
        low_valid_reg <= high_move;
      end
      if (shape_take | last_beat) begin
        burst_left_reg <= 3'd0;
      end else if (beat_fire) begin
        burst_left_reg <= (burst_first ? burst_beats : burst_left_reg) - 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (done_next) begin
      done_tag <= done_tag_next;
    end
    if (shape_take) begin
      beat_reg       <= 7'd0;
      window_row_reg <= $signed(shape_window);
    end else if (beat_fire) begin
      beat_reg       <= beat_reg + 7'd1;
      window_row_reg <= window_row_reg + 8'sd1;
    end
    if (low_load) begin
      low_row_reg <= row_data;
    end else if (high_move) begin
      low_row_reg <= row_data;
    end
  end

endmodule
