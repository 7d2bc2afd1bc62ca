// ----------------------------------------------------------------------------
// dn_wqe_index.v
// Per-slot SQ fetch index and its gather
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_wqe_index (
    input  wire                     clk,
    input  wire                     rst,
    // fill from the context cache, which wins the write port
    input  wire                     fill_valid,
    input  wire [  `DN_CSLOT_W-1:0] fill_slot,
    input  wire [    `DN_IDX_W-1:0] fill_index,
    // decision stage
    input  wire                     wr_en,
    input  wire [  `DN_CSLOT_W-1:0] wr_slot,
    input  wire [    `DN_IDX_W-1:0] wr_index,
    input  wire                     rd_en,
    input  wire [  `DN_CSLOT_W-1:0] rd_slot,
    output wire [    `DN_IDX_W-1:0] rd_index,
    // write reaching the copies in this cycle, which a read now misses
    output reg                      late_valid,
    output reg  [  `DN_CSLOT_W-1:0] late_slot,
    output reg  [    `DN_IDX_W-1:0] late_index,
    // gather on eviction
    input  wire                     s_dyngather_valid,
    input  wire [  `DN_CSLOT_W-1:0] s_dyngather_data,
    output reg  [`DN_QPC_DYN_W-1:0] m_gather_data
);

  // ==========================================================================
  // Index copies
  // ==========================================================================
  // The decision stage and the gather each read their own copy. Writes are
  // registered before the copies, because the decision's index arrives late
  // in its cycle.
  wire [  `DN_IDX_W-1:0] gather_rd_index;

  always @(posedge clk) begin
    if (rst) begin
      late_valid <= 1'b0;
    end else begin
      late_valid <= fill_valid || wr_en;
    end
  end

  always @(posedge clk) begin
    late_slot  <= fill_valid ? fill_slot : wr_slot;
    late_index <= fill_valid ? fill_index : wr_index;
  end

  dn_ram_1r1w #(
      .DEPTH(`DN_CSLOTS),
      .WIDTH(`DN_IDX_W)
  ) u_fidx_ram (
      .clk    (clk),
      .wr_en  (late_valid),
      .wr_addr(late_slot),
      .wr_data(late_index),
      .rd_en  (rd_en),
      .rd_addr(rd_slot),
      .rd_data(rd_index)
  );

  dn_ram_1r1w #(
      .DEPTH(`DN_CSLOTS),
      .WIDTH(`DN_IDX_W)
  ) u_gather_ram (
      .clk    (clk),
      .wr_en  (late_valid),
      .wr_addr(late_slot),
      .wr_data(late_index),
      .rd_en  (s_dyngather_valid),
      .rd_addr(s_dyngather_data),
      .rd_data(gather_rd_index)
  );

  // ==========================================================================
  // Gather return, DN_DYN_GATHER_LAT cycles after the request
  // ==========================================================================
  reg                 gather_stage1_reg;
  reg                 gather_stage2_reg;
  reg [`DN_IDX_W-1:0] gather_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      gather_stage1_reg <= 1'b0;
      gather_stage2_reg <= 1'b0;
      m_gather_data     <= {`DN_QPC_DYN_W{1'b0}};
    end else begin
      gather_stage1_reg <= s_dyngather_valid;
      gather_stage2_reg <= gather_stage1_reg;
      m_gather_data     <= {`DN_QPC_DYN_W{1'b0}};
      if (gather_stage2_reg) begin
        m_gather_data[`DN_DYN_SQ_FETCH] <= gather_index_reg;
      end
    end
  end

  // A fill or write of the gathered slot that reaches the copy in the
  // gather's own cycle is missed by the read, so it is taken from the write.
  // The context cache may evict a slot in the cycle right after its fill.
  reg                 gather_late_hit_reg;
  reg [`DN_IDX_W-1:0] gather_late_index_reg;

  always @(posedge clk) begin
    gather_late_hit_reg   <= late_valid && (late_slot == s_dyngather_data);
    gather_late_index_reg <= late_index;
    gather_index_reg      <= gather_late_hit_reg ? gather_late_index_reg : gather_rd_index;
  end

endmodule
