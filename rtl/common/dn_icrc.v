// ----------------------------------------------------------------------------
// dn_icrc.v
// Parallel RoCEv2 ICRC over 128 bytes a cycle
// ----------------------------------------------------------------------------
module dn_icrc (
    input  wire          clk,
    input  wire          rst,
    input  wire          s_valid,
    input  wire          s_sop,
    input  wire          s_eop,
    input  wire [1023:0] s_data,
    input  wire [ 127:0] s_keep,
    output wire          m_valid,
    output wire [  31:0] m_crc
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // Cycles from the last beat to m_valid
  localparam LATENCY = 4;
  localparam CRC_WIDTH = 32;
  localparam LANES = 128;
  localparam LANE_WIDTH = 7;
  localparam DATA_WIDTH = 1024;
  localparam GROUPS = 8;
  localparam GROUP_BITS = DATA_WIDTH / GROUPS;
  localparam MATRIX_BITS = CRC_WIDTH * CRC_WIDTH;

  `include "dn_icrc_table.vh"

  // ==========================================================================
  // Matrix product over GF(2)
  // ==========================================================================
  function [CRC_WIDTH-1:0] apply_matrix;
    input [MATRIX_BITS-1:0] rows;
    input [CRC_WIDTH-1:0] value;
    integer row;
    begin
      apply_matrix = {CRC_WIDTH{1'b0}};
      for (row = 0; row < CRC_WIDTH; row = row + 1) begin
        apply_matrix[row] = ^(rows[row*CRC_WIDTH+:CRC_WIDTH] & value);
      end
    end
  endfunction

  // ==========================================================================
  // Stage 1: lane contributions per group, first and last lane
  // ==========================================================================
  wire    [      DATA_WIDTH-1:0] masked_data;
  wire    [GROUPS*CRC_WIDTH-1:0] group_term;
  wire    [           LANES-1:0] first_edge;
  wire    [           LANES-1:0] last_edge;
  reg     [      LANE_WIDTH-1:0] first_lane;
  reg     [      LANE_WIDTH-1:0] last_lane;
  integer                        lane;

  genvar j;
  genvar g;
  genvar i;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_mask
      assign masked_data[j*8+:8] = s_data[j*8+:8] & {8{s_keep[j]}};
    end

    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      for (i = 0; i < CRC_WIDTH; i = i + 1) begin : g_bit
        assign group_term[g*CRC_WIDTH+i] =
            ^(masked_data[g*GROUP_BITS+:GROUP_BITS] &
              ICRC_DATA_MATRIX[i*DATA_WIDTH+g*GROUP_BITS+:GROUP_BITS]);
      end
    end
  endgenerate

  // s_keep is one run of ones, so its edges mark the first and last lanes
  // and each is encoded by an AND-OR tree rather than a priority chain
  assign first_edge = s_keep & ~{s_keep[LANES-2:0], 1'b0};
  assign last_edge  = s_keep & ~{1'b0, s_keep[LANES-1:1]};

  always @* begin
    first_lane = {LANE_WIDTH{1'b0}};
    last_lane  = {LANE_WIDTH{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      first_lane = first_lane | (lane[LANE_WIDTH-1:0] & {LANE_WIDTH{first_edge[lane]}});
      last_lane  = last_lane | (lane[LANE_WIDTH-1:0] & {LANE_WIDTH{last_edge[lane]}});
    end
  end

  reg                        beat_valid_reg;
  reg                        beat_sop_reg;
  reg                        beat_eop_reg;
  reg [GROUPS*CRC_WIDTH-1:0] beat_term_reg;
  reg [      LANE_WIDTH-1:0] beat_first_reg;
  reg [      LANE_WIDTH-1:0] beat_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      beat_sop_reg   <= s_sop;
      beat_eop_reg   <= s_eop;
      beat_term_reg  <= group_term;
      beat_first_reg <= first_lane;
      beat_last_reg  <= last_lane;
    end
  end

  // ==========================================================================
  // Stage 2: fold the groups into the running state
  // ==========================================================================
  // Every beat is taken as ending at lane 127. A short last beat therefore
  // leaves the state advanced over 127 - last lane zero bytes, which stages 3
  // and 4 take back out.
  reg     [CRC_WIDTH-1:0] beat_sum;
  reg     [CRC_WIDTH-1:0] state_base;
  wire    [CRC_WIDTH-1:0] state_next;
  reg     [CRC_WIDTH-1:0] state_reg;
  integer                 k;
  wire    [CRC_WIDTH-1:0] init_entry [0:LANES-1];

  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_init
      assign init_entry[j] = ICRC_INIT_TABLE[j*CRC_WIDTH+:CRC_WIDTH];
    end
  endgenerate

  always @* begin
    beat_sum = {CRC_WIDTH{1'b0}};
    for (k = 0; k < GROUPS; k = k + 1) begin
      beat_sum = beat_sum ^ beat_term_reg[k*CRC_WIDTH+:CRC_WIDTH];
    end
  end

  always @* begin
    if (beat_sop_reg) begin
      state_base = init_entry[beat_first_reg];
    end else begin
      state_base = apply_matrix(ICRC_BEAT_MATRIX, state_reg);
    end
  end

  assign state_next = state_base ^ beat_sum;

  always @(posedge clk) begin
    if (beat_valid_reg) begin
      state_reg <= state_next;
    end
  end

  // Result valid through stages 2, 3 and 4
  reg  [LATENCY-2:0] result_valid_reg;
  wire               finish_valid;
  wire               unshift_valid;

  always @(posedge clk) begin
    if (rst) begin
      result_valid_reg <= {(LATENCY - 1) {1'b0}};
    end else begin
      result_valid_reg <= {result_valid_reg[LATENCY-3:0], beat_valid_reg & beat_eop_reg};
    end
  end

  assign finish_valid  = result_valid_reg[0];
  assign unshift_valid = result_valid_reg[1];

  reg [ CRC_WIDTH-1:0] finish_state_reg;
  reg [LANE_WIDTH-1:0] finish_shift_reg;

  always @(posedge clk) begin
    if (beat_valid_reg & beat_eop_reg) begin
      finish_state_reg <= state_next;
      finish_shift_reg <= ~beat_last_reg;
    end
  end

  // ==========================================================================
  // Stage 3: remove up to 15 trailing zero bytes
  // ==========================================================================
  reg [CRC_WIDTH-1:0] unshift_low;

  always @* begin
    unshift_low = finish_state_reg;
    if (finish_shift_reg[0]) begin
      unshift_low = apply_matrix(ICRC_UNSHIFT_MATRIX_0, unshift_low);
    end
    if (finish_shift_reg[1]) begin
      unshift_low = apply_matrix(ICRC_UNSHIFT_MATRIX_1, unshift_low);
    end
    if (finish_shift_reg[2]) begin
      unshift_low = apply_matrix(ICRC_UNSHIFT_MATRIX_2, unshift_low);
    end
    if (finish_shift_reg[3]) begin
      unshift_low = apply_matrix(ICRC_UNSHIFT_MATRIX_3, unshift_low);
    end
  end

  reg [CRC_WIDTH-1:0] unshift_state_reg;
  reg [          2:0] unshift_high_reg;

  always @(posedge clk) begin
    if (finish_valid) begin
      unshift_state_reg <= unshift_low;
      unshift_high_reg  <= finish_shift_reg[6:4];
    end
  end

  // ==========================================================================
  // Stage 4: remove up to 112 more, final inversion
  // ==========================================================================
  reg [CRC_WIDTH-1:0] unshift_high;

  always @* begin
    unshift_high = unshift_state_reg;
    if (unshift_high_reg[0]) begin
      unshift_high = apply_matrix(ICRC_UNSHIFT_MATRIX_4, unshift_high);
    end
    if (unshift_high_reg[1]) begin
      unshift_high = apply_matrix(ICRC_UNSHIFT_MATRIX_5, unshift_high);
    end
    if (unshift_high_reg[2]) begin
      unshift_high = apply_matrix(ICRC_UNSHIFT_MATRIX_6, unshift_high);
    end
  end

  reg [CRC_WIDTH-1:0] m_crc_reg;

  always @(posedge clk) begin
    if (unshift_valid) begin
      m_crc_reg <= ~unshift_high;
    end
  end

  assign m_valid = result_valid_reg[LATENCY-2];
  assign m_crc   = m_crc_reg;

endmodule
