// ----------------------------------------------------------------------------
// dn_rel_piece.v
// Response payload split into SGE and page pieces
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_rel_piece #(
    localparam CW = `DN_CSLOT_W,
    localparam WW = `DN_WSLOT_W
) (
    input wire clk,
    input wire rst,

    // placement jobs in engine order, the WQE body of each data job
    input  wire                    s_job_valid,
    output wire                    s_job_ready,
    input  wire                    s_job_marker,
    input  wire                    s_job_atomic,
    input  wire [`DN_RX_PID_W-1:0] s_job_pid,
    input  wire [          CW-1:0] s_job_cslot,
    input  wire [          WW-1:0] s_job_wslot,
    input  wire [            31:0] s_job_offset,
    input  wire [            11:0] s_job_source,
    input  wire [            12:0] s_job_length,
    input  wire [    `DN_PD_W-1:0] s_job_pd,
    input  wire [            63:0] s_job_value,
    input  wire                    s_body_valid,
    output wire                    s_body_ready,
    input  wire [   `DN_WQE_W-1:0] s_body_data,

    // pieces, then one end record per data job, or the marker
    output reg                     m_piece_valid,
    input  wire                    m_piece_ready,
    output reg  [             1:0] m_piece_kind,
    output reg                     m_piece_fail,
    output reg                     m_piece_atomic,
    output reg  [`DN_RX_PID_W-1:0] m_piece_pid,
    output reg  [          CW-1:0] m_piece_cslot,
    output reg  [          WW-1:0] m_piece_wslot,
    output reg  [            12:0] m_piece_source,
    output reg  [            12:0] m_piece_length,
    output reg  [            63:0] m_piece_va,
    output reg  [   `DN_KEY_W-1:0] m_piece_lkey,
    output reg  [    `DN_PD_W-1:0] m_piece_pd,
    output reg  [            63:0] m_piece_value
);

  // ==========================================================================
  // Encodings
  // ==========================================================================
  localparam [1:0] KIND_PIECE = 2'd0;
  localparam [1:0] KIND_END = 2'd1;
  localparam [1:0] KIND_MARKER = 2'd2;

  localparam [2:0] G_IDLE = 3'd0;
  localparam [2:0] G_SUM = 3'd1;
  localparam [2:0] G_FIND = 3'd2;
  localparam [2:0] G_START = 3'd3;
  localparam [2:0] G_SIZE = 3'd4;
  localparam [2:0] G_EMIT = 3'd5;
  localparam [2:0] G_END = 3'd6;

  localparam SGES = 4;
  localparam [12:0] PAGE_BYTES = 13'd4096;

  // ==========================================================================
  // Job and SGE registers
  // ==========================================================================
  reg [2:0] state_reg;
  reg [63:0] sge_addr_reg[0:SGES-1];
  reg [31:0] sge_length_reg[0:SGES-1];
  reg [`DN_KEY_W-1:0] sge_key_reg[0:SGES-1];
  reg [32:0] sum_reg[0:SGES];
  reg [31:0] offset_reg;
  reg [2:0] index_reg;
  reg [31:0] inside_reg;
  reg [31:0] sge_left_reg;
  reg [12:0] left_reg;

  wire idle = (state_reg == G_IDLE);
  wire body_needed = ~s_job_marker;
  wire start = idle & s_job_valid & (s_job_marker | s_body_valid) & ~m_piece_valid;

  assign s_job_ready  = start;
  assign s_body_ready = start & body_needed;

  // SGEs at or past NUM_SGE count as empty
  wire [7:0] sge_count = s_body_data[`DN_WQE_NUM_SGE];
  integer sge;

  always @(posedge clk) begin
    if (start) begin
      for (sge = 0; sge < SGES; sge = sge + 1) begin
        sge_addr_reg[sge] <= s_body_data[`DN_WQE_SGE_BASE+`DN_WQE_SGE_W*sge+:64];
        sge_length_reg[sge] <= (sge < sge_count) ?
            s_body_data[`DN_WQE_SGE_BASE+`DN_WQE_SGE_W*sge+64+:32] : 32'd0;
        sge_key_reg[sge] <= s_body_data[`DN_WQE_SGE_BASE+`DN_WQE_SGE_W*sge+96+:32];
      end
      offset_reg     <= s_job_offset;
      m_piece_atomic <= s_job_atomic;
      m_piece_pid    <= s_job_pid;
      m_piece_cslot  <= s_job_cslot;
      m_piece_wslot  <= s_job_wslot;
      m_piece_pd     <= s_job_pd;
      m_piece_value  <= s_job_value;
    end
  end

  // ==========================================================================
  // SGE that holds the message offset
  // ==========================================================================
  // Prefix sums take one cycle and the compare the next, to keep each step
  // within one add.
  reg [2:0] found_index;
  reg [31:0] found_sum;
  integer level;

  always @* begin
    found_index = 3'd0;
    found_sum   = 32'd0;
    for (level = 1; level <= SGES; level = level + 1) begin
      if ({1'b0, offset_reg} >= sum_reg[level]) begin
        found_index = level[2:0];
        found_sum   = sum_reg[level][31:0];
      end
    end
  end

  wire [31:0] sge_offset = offset_reg - found_sum;

  // ==========================================================================
  // Piece size: the SGE, the packet and the page bound it
  // ==========================================================================
  wire        sge_valid = (index_reg < SGES);
  wire [ 1:0] sge_index = index_reg[1:0];
  wire [12:0] page_left = PAGE_BYTES - {1'b0, m_piece_va[11:0]};
  wire [12:0] bound = (page_left < left_reg) ? page_left : left_reg;
  wire        sge_short = (sge_left_reg < {19'd0, bound});
  wire [12:0] size = sge_short ? sge_left_reg[12:0] : bound;

  // ==========================================================================
  // Walk
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= G_IDLE;
      m_piece_valid <= 1'b0;
    end else begin
      case (state_reg)
        G_IDLE: begin
          if (m_piece_valid && m_piece_ready) begin
            m_piece_valid <= 1'b0;
          end
          if (start) begin
            if (s_job_marker) begin
              m_piece_valid <= 1'b1;
              m_piece_kind  <= KIND_MARKER;
              m_piece_fail  <= 1'b0;
            end else begin
              state_reg <= G_SUM;
            end
          end
        end

        G_SUM: begin
          state_reg <= G_FIND;
        end

        G_FIND: begin
          state_reg <= G_START;
        end

        G_START: begin
          state_reg <= (left_reg == 13'd0) ? G_END : G_SIZE;
        end

        G_SIZE: begin
          if (!sge_valid) begin
            // the SGEs end before the payload does
            m_piece_valid <= 1'b1;
            m_piece_kind  <= KIND_PIECE;
            m_piece_fail  <= 1'b1;
            state_reg     <= G_EMIT;
          end else if (sge_left_reg != 32'd0) begin
            m_piece_valid <= 1'b1;
            m_piece_kind  <= KIND_PIECE;
            m_piece_fail  <= 1'b0;
            state_reg     <= G_EMIT;
          end
        end

        G_EMIT: begin
          if (m_piece_ready) begin
            m_piece_valid <= 1'b0;
            state_reg     <= (m_piece_fail || left_reg == m_piece_length) ? G_END : G_SIZE;
          end
        end

        default: begin
          if (!m_piece_valid) begin
            m_piece_valid <= 1'b1;
            m_piece_kind  <= KIND_END;
            m_piece_fail  <= 1'b0;
          end else if (m_piece_ready) begin
            m_piece_valid <= 1'b0;
            state_reg     <= G_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    case (state_reg)
      G_IDLE: begin
        if (start) begin
          left_reg       <= s_job_length;
          m_piece_source <= s_job_atomic ? 13'd0 : {1'b0, s_job_source};
        end
      end

      G_SUM: begin
        sum_reg[0] <= 33'd0;
        sum_reg[1] <= {1'b0, sge_length_reg[0]};
        sum_reg[2] <= {1'b0, sge_length_reg[0]} + {1'b0, sge_length_reg[1]};
        sum_reg[3] <= {1'b0, sge_length_reg[0]} + {1'b0, sge_length_reg[1]} +
            {1'b0, sge_length_reg[2]};
        sum_reg[4] <= {1'b0, sge_length_reg[0]} + {1'b0, sge_length_reg[1]} +
            {1'b0, sge_length_reg[2]} + {1'b0, sge_length_reg[3]};
      end

      G_FIND: begin
        index_reg  <= found_index;
        inside_reg <= sge_offset;
      end

      G_START: begin
        m_piece_va   <= sge_addr_reg[sge_index] + {32'd0, inside_reg};
        sge_left_reg <= sge_length_reg[sge_index] - inside_reg;
      end

      G_SIZE: begin
        if (sge_valid && sge_left_reg == 32'd0) begin
          // next SGE from its start
          index_reg    <= index_reg + 3'd1;
          m_piece_va   <= sge_addr_reg[sge_index+2'd1];
          sge_left_reg <= (index_reg == 3'd3) ? 32'd0 : sge_length_reg[sge_index+2'd1];
        end
        m_piece_length <= size;
        m_piece_lkey   <= sge_key_reg[sge_index];
      end

      G_EMIT: begin
        if (m_piece_ready) begin
          m_piece_va     <= m_piece_va + {51'd0, m_piece_length};
          sge_left_reg   <= sge_left_reg - {19'd0, m_piece_length};
          left_reg       <= left_reg - m_piece_length;
          m_piece_source <= m_piece_source + m_piece_length;
        end
      end

      default: begin
      end
    endcase
  end

endmodule
