// ----------------------------------------------------------------------------
// dn_rel_piece.v
// Response payload split into SGE and page pieces
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_piece #(
    parameter SW = 8
) (
    input wire clk,
    input wire rst,

    // data jobs in engine order, the WQE body of each
    input  wire                    s_job_valid,
    output wire                    s_job_ready,
    input  wire [          SW-1:0] s_job_seq,
    input  wire                    s_job_atomic,
    input  wire                    s_job_last,
    input  wire [`DN_RX_PID_W-1:0] s_job_pid,
    input  wire [ `DN_CSLOT_W-1:0] s_job_cslot,
    input  wire [ `DN_WSLOT_W-1:0] s_job_wslot,
    input  wire [            31:0] s_job_offset,
    input  wire [            11:0] s_job_source,
    input  wire [            12:0] s_job_length,
    input  wire [    `DN_PD_W-1:0] s_job_pd,
    input  wire [            63:0] s_job_value,
    input  wire                    s_body_valid,
    output wire                    s_body_ready,
    input  wire [   `DN_WQE_W-1:0] s_body_data,

    // pieces, the last marked as the job's end, or an end record for a job
    // without pieces
    output reg                     m_piece_valid,
    input  wire                    m_piece_ready,
    output reg  [             1:0] m_piece_kind,
    output reg                     m_piece_fail,
    output reg                     m_piece_end,
    output reg  [          SW-1:0] m_piece_seq,
    output reg                     m_piece_atomic,
    output reg  [`DN_RX_PID_W-1:0] m_piece_pid,
    output reg  [ `DN_CSLOT_W-1:0] m_piece_cslot,
    output reg  [ `DN_WSLOT_W-1:0] m_piece_wslot,
    output reg  [            12:0] m_piece_source,
    output reg  [            12:0] m_piece_length,
    output reg  [            63:0] m_piece_va,
    output reg  [   `DN_KEY_W-1:0] m_piece_lkey,
    output reg  [    `DN_PD_W-1:0] m_piece_pd,
    output reg  [            63:0] m_piece_value
);

  localparam CW = `DN_CSLOT_W;
  localparam WW = `DN_WSLOT_W;

  // ==========================================================================
  // Encodings
  // ==========================================================================
  localparam [1:0] KIND_PIECE = 2'd0;
  localparam [1:0] KIND_END = 2'd1;

  localparam SGES = 4;
  localparam [12:0] PAGE_BYTES = 13'd4096;
  localparam JOB_W = SW + 1 + `DN_RX_PID_W + CW + WW + 13 + 13 + `DN_PD_W + 64;
  localparam SGE_W = 128;
  localparam SGES_W = SGES * SGE_W;
  localparam WALK_JOB_W = SW + 1 + `DN_RX_PID_W + CW + WW + `DN_PD_W + 64;

  // ==========================================================================
  // Stage 1: job, SGEs and prefix sums of their lengths
  // ==========================================================================
  // Every stage holds its job until the next one takes it, and the walk
  // takes the next job in the cycle it sends the last record of this one.
  reg  [    SGES_W-1:0] sges_1_reg;
  reg  [     JOB_W-1:0] job_1_reg;
  reg  [          31:0] offset_1_reg;
  reg                   last_1_reg;
  reg                   valid_1_reg;
  reg  [          32:0] sum_reg           [1:SGES];
  reg  [    SGES_W-1:0] sges_2_reg;
  reg  [     JOB_W-1:0] job_2_reg;
  reg                   short_2_reg;
  reg                   valid_2_reg;
  reg  [           2:0] index_2_reg;
  reg  [          63:0] va_2_reg;
  reg  [          31:0] sge_left_2_reg;

  wire                  walk_take;
  wire                  advance_2 = valid_2_reg & walk_take;
  wire                  advance_1 = valid_1_reg & (~valid_2_reg | advance_2);
  wire                  start = s_job_valid & s_body_valid & (~valid_1_reg | advance_1);

  assign s_job_ready  = start;
  assign s_body_ready = start;

  // SGEs at or past NUM_SGE count as empty
  wire [ 7:0] sge_count = s_body_data[`DN_WQE_NUM_SGE];
  wire [31:0] length_0  [0:SGES-1];
  integer sge;

  genvar lane;
  generate
    for (lane = 0; lane < SGES; lane = lane + 1) begin : g_length
      assign length_0[lane] = (lane < sge_count) ?
          s_body_data[`DN_WQE_SGE_BASE+`DN_WQE_SGE_W*lane+64+:32] : 32'd0;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      valid_1_reg <= 1'b0;
      valid_2_reg <= 1'b0;
    end else begin
      if (start) begin
        valid_1_reg <= 1'b1;
      end else if (advance_1) begin
        valid_1_reg <= 1'b0;
      end
      if (advance_1) begin
        valid_2_reg <= 1'b1;
      end else if (advance_2) begin
        valid_2_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      for (sge = 0; sge < SGES; sge = sge + 1) begin
        sges_1_reg[SGE_W*sge+:64] <= s_body_data[`DN_WQE_SGE_BASE+`DN_WQE_SGE_W*sge+:64];
        sges_1_reg[SGE_W*sge+64+:32] <= length_0[sge];
        sges_1_reg[SGE_W*sge+96+:32] <= s_body_data[`DN_WQE_SGE_BASE+`DN_WQE_SGE_W*sge+96+:32];
      end
      sum_reg[1]   <= {1'b0, length_0[0]};
      sum_reg[2]   <= {1'b0, length_0[0]} + {1'b0, length_0[1]};
      sum_reg[3]   <= {1'b0, length_0[0]} + {1'b0, length_0[1]} + {1'b0, length_0[2]};
      sum_reg[4]   <= ({1'b0, length_0[0]} + {1'b0, length_0[1]}) +
          ({1'b0, length_0[2]} + {1'b0, length_0[3]});
      offset_1_reg <= s_job_offset;
      last_1_reg   <= s_job_last & ~s_job_atomic;
      job_1_reg <= {
        s_job_seq,
        s_job_atomic,
        s_job_pid,
        s_job_cslot,
        s_job_wslot,
        s_job_length,
        s_job_atomic ? 13'd0 : {1'b0, s_job_source},
        s_job_pd,
        s_job_value
      };
    end
  end

  // ==========================================================================
  // Stage 2: SGE that holds the message offset, address and length left
  // ==========================================================================
  // Every SGE's address and length left are formed beside the search, and
  // the SGE found picks one. An offset past every SGE leaves index 4.
  reg [2:0] found_index;
  integer level;

  always @* begin
    found_index = 3'd0;
    for (level = 1; level <= SGES; level = level + 1) begin
      if ({1'b0, offset_1_reg} >= sum_reg[level]) begin
        found_index = level[2:0];
      end
    end
  end

  wire [31:0] inside_1  [0:SGES-1];
  wire [63:0] va_1      [0:SGES-1];
  wire [31:0] sge_left_1[0:SGES-1];

  generate
    for (lane = 0; lane < SGES; lane = lane + 1) begin : g_lane
      if (lane == 0) begin : g_first
        assign inside_1[lane] = offset_1_reg;
      end else begin : g_later
        assign inside_1[lane] = offset_1_reg - sum_reg[lane][31:0];
      end
      assign va_1[lane]       = sges_1_reg[SGE_W*lane+:64] + {32'd0, inside_1[lane]};
      assign sge_left_1[lane] = sges_1_reg[SGE_W*lane+64+:32] - inside_1[lane];
    end
  endgenerate

  // The last response of a READ must end the message exactly. One that
  // does not is failed whole, so none of its bytes are written.
  wire [ 1:0] start_index = found_index[1:0];
  wire [12:0] length_1 = job_1_reg[64+`DN_PD_W+13+:13];
  wire [32:0] end_1 = {1'b0, offset_1_reg} + {20'd0, length_1};

  always @(posedge clk) begin
    if (advance_1) begin
      sges_2_reg     <= sges_1_reg;
      short_2_reg    <= last_1_reg & (end_1 != sum_reg[SGES]);
      job_2_reg      <= job_1_reg;
      index_2_reg    <= found_index;
      va_2_reg       <= va_1[start_index];
      sge_left_2_reg <= sge_left_1[start_index];
    end
  end

  // ==========================================================================
  // Stage 3: walk over SGEs and pages
  // ==========================================================================
  // A piece never crosses a page, so the address above the page offset moves
  // up by one at most. That sum is kept ready, and a piece costs a 13-bit add.
  reg                     walking_reg;
  reg                     short_reg;
  reg  [             2:0] index_reg;
  reg  [            11:0] va_low_reg;
  reg  [            51:0] va_high_reg;
  reg  [            51:0] va_up_reg;
  reg  [            31:0] sge_left_reg;
  reg  [            12:0] left_reg;
  reg  [            12:0] source_reg;
  reg  [        SGES_W-1:0] walk_sges_reg;
  reg  [     WALK_JOB_W-1:0] walk_job_reg;

  wire [          SW-1:0] start_seq;
  wire                    start_atomic;
  wire [`DN_RX_PID_W-1:0] start_pid;
  wire [          CW-1:0] start_cslot;
  wire [          WW-1:0] start_wslot;
  wire [            12:0] start_length;
  wire [            12:0] start_source;
  wire [    `DN_PD_W-1:0] start_pd;
  wire [            63:0] start_value;

  assign {start_seq, start_atomic, start_pid, start_cslot, start_wslot, start_length,
          start_source, start_pd, start_value} = job_2_reg;

  // piece size: the SGE, the packet and the page bound it
  wire        sge_valid = (index_reg < SGES);
  wire [ 1:0] sge_index = index_reg[1:0];
  wire [ 1:0] next_index = sge_index + 2'd1;
  wire [12:0] page_left = PAGE_BYTES - {1'b0, va_low_reg};
  wire [12:0] bound = (page_left < left_reg) ? page_left : left_reg;
  wire        sge_short = (sge_left_reg < {19'd0, bound});
  wire [12:0] size = sge_short ? sge_left_reg[12:0] : bound;
  wire [12:0] low_sum = {1'b0, va_low_reg} + size;
  wire [63:0] next_addr = walk_sges_reg[SGE_W*next_index+:64];

  // what the walk does in this cycle
  wire        out_free = ~m_piece_valid | m_piece_ready;
  wire        step = walking_reg & out_free;
  wire        emit_end = step & ~short_reg & (left_reg == 13'd0);
  wire        emit_fail = step & (short_reg | ((left_reg != 13'd0) & ~sge_valid));
  wire        next_sge = step & ~short_reg & (left_reg != 13'd0) & sge_valid &
                         (sge_left_reg == 32'd0);
  wire        emit_piece = step & ~short_reg & (left_reg != 13'd0) & sge_valid &
                           (sge_left_reg != 32'd0);
  wire        piece_last = (size == left_reg);
  wire        walk_done = emit_end | emit_fail | (emit_piece & piece_last);

  assign walk_take = ~walking_reg | walk_done;

  always @(posedge clk) begin
    if (rst) begin
      walking_reg   <= 1'b0;
      m_piece_valid <= 1'b0;
    end else begin
      if (advance_2) begin
        walking_reg <= 1'b1;
      end else if (walk_done) begin
        walking_reg <= 1'b0;
      end
      if (emit_end | emit_fail | emit_piece) begin
        m_piece_valid <= 1'b1;
      end else if (m_piece_ready) begin
        m_piece_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (advance_2) begin
      walk_sges_reg  <= sges_2_reg;
      short_reg      <= short_2_reg;
      index_reg      <= index_2_reg;
      va_low_reg     <= va_2_reg[11:0];
      va_high_reg    <= va_2_reg[63:12];
      va_up_reg      <= va_2_reg[63:12] + 52'd1;
      sge_left_reg   <= sge_left_2_reg;
      left_reg       <= start_length;
      source_reg     <= start_source;
      walk_job_reg   <= {start_seq, start_atomic, start_pid, start_cslot, start_wslot, start_pd, start_value};
    end else if (next_sge) begin
      index_reg    <= index_reg + 3'd1;
      va_low_reg   <= next_addr[11:0];
      va_high_reg  <= next_addr[63:12];
      va_up_reg    <= next_addr[63:12] + 52'd1;
      sge_left_reg <= (index_reg == 3'd3) ? 32'd0 : walk_sges_reg[SGE_W*next_index+64+:32];
    end else if (emit_piece) begin
      va_low_reg   <= low_sum[11:0];
      if (low_sum[12]) begin
        va_high_reg <= va_up_reg;
        va_up_reg   <= va_up_reg + 52'd1;
      end
      sge_left_reg <= sge_left_reg - {19'd0, size};
      left_reg     <= left_reg - size;
      source_reg   <= source_reg + size;
    end
  end

  // records
  always @(posedge clk) begin
    if (emit_end | emit_fail | emit_piece) begin
      {m_piece_seq, m_piece_atomic, m_piece_pid, m_piece_cslot, m_piece_wslot, m_piece_pd, m_piece_value} <=
          walk_job_reg;
    end
    if (emit_end) begin
      m_piece_kind <= KIND_END;
      m_piece_fail <= 1'b0;
      m_piece_end  <= 1'b1;
    end else if (emit_fail | emit_piece) begin
      m_piece_kind   <= KIND_PIECE;
      m_piece_fail   <= emit_fail;
      m_piece_end    <= emit_fail | piece_last;
      m_piece_source <= source_reg;
      m_piece_length <= size;
      m_piece_va     <= {va_high_reg, va_low_reg};
      m_piece_lkey   <= walk_sges_reg[SGE_W*sge_index+96+:32];
    end
  end

endmodule
