// ----------------------------------------------------------------------------
// dn_csr_vectors.v
// Interrupt vector table and its lookups
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_csr_vectors (
    input  wire                       clk,
    input  wire                       rst,
    output wire                       clear_done,
    input  wire                       wr_valid,
    input  wire [      `DN_VEC_W+1:0] wr_word,
    input  wire [`DN_AXIL_DATA_W-1:0] wr_data,
    input  wire [                3:0] wr_strb,
    input  wire                       rd_valid,
    input  wire [      `DN_VEC_W+1:0] rd_word,
    output wire [`DN_AXIL_DATA_W-1:0] rd_data,
    input  wire                       s_vec_valid,
    output wire                       s_vec_ready,
    input  wire [      `DN_VEC_W-1:0] s_vec_data,
    output wire                       m_vec_rsp_valid,
    output wire [   `DN_VECRSP_W-1:0] m_vec_rsp_data
);

  localparam DW = `DN_AXIL_DATA_W;
  localparam NUM_VEC = `DN_NUM_VEC;
  localparam VEC_WORDS = 4 * NUM_VEC;
  localparam VEC_WORD_W = `DN_VEC_W + 2;
  localparam [VEC_WORD_W-1:0] LAST_VEC_WORD = VEC_WORDS - 1;

  // ==========================================================================
  // Clear after reset
  // ==========================================================================
  // The clear is shorter than the engine's own initialization
  reg                  clear_done_reg;
  reg [VEC_WORD_W-1:0] clear_word_reg;

  always @(posedge clk) begin
    if (rst) begin
      clear_done_reg <= 1'b0;
      clear_word_reg <= {VEC_WORD_W{1'b0}};
    end else if (!clear_done_reg) begin
      clear_word_reg <= clear_word_reg + 1'b1;
      if (clear_word_reg == LAST_VEC_WORD) begin
        clear_done_reg <= 1'b1;
      end
    end
  end

  assign clear_done = clear_done_reg;

  // ==========================================================================
  // Table copies
  // ==========================================================================
  // The table is kept twice in byte lanes, so byte strobes need no
  // read-modify-write: one copy answers register reads, the other answers
  // the completion engine's fixed-latency lookups.
  wire [VEC_WORD_W-1:0] table_wr_word;
  wire [        DW-1:0] table_wr_data;
  wire [           3:0] table_wr_lanes;
  wire [      3*DW-1:0] lookup_vec_q;
  reg  [   NUM_VEC-1:0] vec_mask_reg;

  assign table_wr_word  = clear_done_reg ? wr_word : clear_word_reg;
  assign table_wr_data  = clear_done_reg ? wr_data : {DW{1'b0}};
  assign table_wr_lanes = clear_done_reg ? (wr_strb & {4{wr_valid}}) : 4'hf;

  genvar lane;
  genvar column;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_reg_lane
      dn_ram_1r1w #(
          .DEPTH(VEC_WORDS),
          .WIDTH(8)
      ) u_reg_copy (
          .clk    (clk),
          .wr_en  (table_wr_lanes[lane]),
          .wr_addr(table_wr_word),
          .wr_data(table_wr_data[8*lane+:8]),
          .rd_en  (rd_valid),
          .rd_addr(rd_word),
          .rd_data(rd_data[8*lane+:8])
      );
    end

    for (column = 0; column < 3; column = column + 1) begin : g_lookup_word
      for (lane = 0; lane < 4; lane = lane + 1) begin : g_lookup_lane
        dn_ram_1r1w #(
            .DEPTH(NUM_VEC),
            .WIDTH(8)
        ) u_lookup_copy (
            .clk    (clk),
            .wr_en  (table_wr_lanes[lane] & (table_wr_word[1:0] == column)),
            .wr_addr(table_wr_word[VEC_WORD_W-1:2]),
            .wr_data(table_wr_data[8*lane+:8]),
            .rd_en  (s_vec_valid),
            .rd_addr(s_vec_data),
            .rd_data(lookup_vec_q[DW*column+8*lane+:8])
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      vec_mask_reg <= {NUM_VEC{1'b0}};
    end else if (wr_valid && wr_word[1:0] == 2'd3 && wr_strb[0]) begin
      vec_mask_reg[wr_word[VEC_WORD_W-1:2]] <= wr_data[0];
    end
  end

  // ==========================================================================
  // Lookup, fixed latency 2
  // ==========================================================================
  reg                    vec_stage_valid_reg;
  reg                    vec_stage_mask_reg;
  reg                    vec_rsp_valid_reg;
  reg [`DN_VECRSP_W-1:0] vec_rsp_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      vec_stage_valid_reg <= 1'b0;
      vec_rsp_valid_reg   <= 1'b0;
    end else begin
      vec_stage_valid_reg <= s_vec_valid;
      vec_rsp_valid_reg   <= vec_stage_valid_reg;
    end
  end

  always @(posedge clk) begin
    vec_stage_mask_reg <= vec_mask_reg[s_vec_data];
    if (vec_stage_valid_reg) begin
      vec_rsp_data_reg[`DN_VECRSP_ADDR] <= lookup_vec_q[2*DW-1:0];
      vec_rsp_data_reg[`DN_VECRSP_DATA] <= lookup_vec_q[3*DW-1:2*DW];
      vec_rsp_data_reg[`DN_VECRSP_MASK] <= vec_stage_mask_reg;
    end
  end

  assign s_vec_ready     = 1'b1;
  assign m_vec_rsp_valid = vec_rsp_valid_reg;
  assign m_vec_rsp_data  = vec_rsp_data_reg;

endmodule
