// ----------------------------------------------------------------------------
// dn_sched_qp_tables.v
// WQE information, ranges and links of the per-slot state
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_qp_tables (
    input wire clk,
    input wire rst,

    // new WQEs, in the arrival lane's second cycle
    input wire                   arrive_valid,
    input wire [`DN_WSLOT_W-1:0] arrive_wslot,
    input wire [   `DN_SW_W-1:0] arrive_info,
    input wire                   link_valid,
    input wire [`DN_WSLOT_W-1:0] link_wslot,

    // ranges written by commits
    input wire                   range_valid,
    input wire [`DN_WSLOT_W-1:0] range_wslot,
    input wire [ `DN_SP_W-2:0] range_data,

    // engine lane, read with the grant and used in the second cycle
    input  wire                   e_rd_en,
    input  wire [`DN_WSLOT_W-1:0] e_rd_wslot,
    input  wire [`DN_WSLOT_W-1:0] e_wslot,
    output wire [   `DN_SW_W-1:0] e_info,
    output wire [   `DN_SP_W-1:0] e_first_rec,
    output wire [   `DN_SN_W-1:0] e_next_rec,

    // command lane
    input  wire                   r_rd_en,
    input  wire [`DN_WSLOT_W-1:0] r_rd_wslot,
    input  wire [`DN_WSLOT_W-1:0] r_wslot,
    output wire [   `DN_SP_W-1:0] r_first_rec,
    output wire [   `DN_SN_W-1:0] r_next_rec
);

  localparam WSLOTS = `DN_WSLOTS;
  localparam RANGE_W = `DN_SP_W - 1;
  localparam LINK_W = `DN_SN_W - 1;

  // ==========================================================================
  // Valid bits
  // ==========================================================================
  // The valid bits are flops, so a new WQE clears them without a RAM write.
  // The ranges are then written only by commits and the links only by
  // arrivals, and each table has a copy for each lane that reads it.
  reg [WSLOTS-1:0] range_valid_reg;
  reg [WSLOTS-1:0] link_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      range_valid_reg <= {WSLOTS{1'b0}};
      link_valid_reg  <= {WSLOTS{1'b0}};
    end else begin
      if (arrive_valid) begin
        range_valid_reg[arrive_wslot] <= 1'b0;
        link_valid_reg[arrive_wslot]  <= 1'b0;
      end
      if (range_valid) begin
        range_valid_reg[range_wslot] <= 1'b1;
      end
      if (link_valid) begin
        link_valid_reg[link_wslot] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Tables
  // ==========================================================================
  wire [RANGE_W-1:0] e_range;
  wire [RANGE_W-1:0] r_range;
  wire [ LINK_W-1:0] e_link;
  wire [ LINK_W-1:0] r_link;

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(`DN_SW_W)
  ) u_info_ram (
      .clk    (clk),
      .wr_en  (arrive_valid),
      .wr_addr(arrive_wslot),
      .wr_data(arrive_info),
      .rd_en  (e_rd_en),
      .rd_addr(e_rd_wslot),
      .rd_data(e_info)
  );

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(RANGE_W)
  ) u_e_range_ram (
      .clk    (clk),
      .wr_en  (range_valid),
      .wr_addr(range_wslot),
      .wr_data(range_data),
      .rd_en  (e_rd_en),
      .rd_addr(e_rd_wslot),
      .rd_data(e_range)
  );

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(RANGE_W)
  ) u_r_range_ram (
      .clk    (clk),
      .wr_en  (range_valid),
      .wr_addr(range_wslot),
      .wr_data(range_data),
      .rd_en  (r_rd_en),
      .rd_addr(r_rd_wslot),
      .rd_data(r_range)
  );

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(LINK_W)
  ) u_e_link_ram (
      .clk    (clk),
      .wr_en  (link_valid),
      .wr_addr(link_wslot),
      .wr_data(arrive_wslot),
      .rd_en  (e_rd_en),
      .rd_addr(e_rd_wslot),
      .rd_data(e_link)
  );

  dn_ram_1r1w #(
      .DEPTH(WSLOTS),
      .WIDTH(LINK_W)
  ) u_r_link_ram (
      .clk    (clk),
      .wr_en  (link_valid),
      .wr_addr(link_wslot),
      .wr_data(arrive_wslot),
      .rd_en  (r_rd_en),
      .rd_addr(r_rd_wslot),
      .rd_data(r_link)
  );

  // A clear valid bit reads as an empty record, as a cleared word did.
  assign e_first_rec = range_valid_reg[e_wslot] ? {1'b1, e_range} : {`DN_SP_W{1'b0}};
  assign r_first_rec = range_valid_reg[r_wslot] ? {1'b1, r_range} : {`DN_SP_W{1'b0}};
  assign e_next_rec  = link_valid_reg[e_wslot] ? {1'b1, e_link} : {`DN_SN_W{1'b0}};
  assign r_next_rec  = link_valid_reg[r_wslot] ? {1'b1, r_link} : {`DN_SN_W{1'b0}};

endmodule
