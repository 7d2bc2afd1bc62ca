// ----------------------------------------------------------------------------
// dn_sched_qp_banks.v
// Per-slot record banks with lane forwarding
// ----------------------------------------------------------------------------
`include "dn_defs.vh"
`include "dn_sched_defs.vh"

module dn_sched_qp_banks #(
    parameter BANKS  = 4,
    parameter BANK_W = 2,
    parameter ROWS   = 256,
    parameter ROW_AW = 8
) (
    input wire clk,
    input wire rst,

    // initialization walk
    input wire              init_busy,
    input wire [ROW_AW-1:0] init_addr,

    // gather reads
    input  wire                   gather_valid,
    input  wire [`DN_CSLOT_W-1:0] gather_slot,
    input  wire [     BANK_W-1:0] gather_bank,
    input  wire [     ROW_AW-1:0] gather_row,
    output wire [   `DN_SQ_W-1:0] gather_qp,

    // lane reads
    input wire                   r_grant,
    input wire                   r_fill,
    input wire [`DN_CSLOT_W-1:0] r_cslot,
    input wire [     BANK_W-1:0] r_bank,
    input wire [     ROW_AW-1:0] r_row,
    input wire                   e_grant,
    input wire [`DN_CSLOT_W-1:0] e_cslot,
    input wire [     BANK_W-1:0] e_bank,
    input wire [     ROW_AW-1:0] e_row,
    input wire                   w_grant,
    input wire [`DN_CSLOT_W-1:0] w_cslot,
    input wire [     BANK_W-1:0] w_bank,
    input wire [     ROW_AW-1:0] w_row,

    // lane writes
    input wire                   r1_write,
    input wire [`DN_CSLOT_W-1:0] r1_cslot,
    input wire [   `DN_SQ_W-1:0] r_qp_next,
    input wire                   e1_write,
    input wire [`DN_CSLOT_W-1:0] e1_cslot,
    input wire [   `DN_SQ_W-1:0] e_qp_next,
    input wire                   w1_write,
    input wire [`DN_CSLOT_W-1:0] w1_cslot,
    input wire [   `DN_SQ_W-1:0] w_qp_next,

    // records of the lanes in their second stage
    output wire [`DN_SQ_W-1:0] r_qp,
    output wire [`DN_SQ_W-1:0] e_qp,
    output wire [`DN_SQ_W-1:0] w_qp
);

  localparam CSLOT_W = `DN_CSLOT_W;

  // ==========================================================================
  // State banks
  // ==========================================================================
  localparam SLOT_AW = ROW_AW + BANK_W;

  wire [`DN_SQ_W-1:0] bank_rd_data[0:BANKS-1];

  genvar b;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] ID = b;
      wire g_here = gather_valid && (gather_bank == ID);
      wire r_here = r_grant && !r_fill && (r_bank == ID);
      wire e_here = e_grant && (e_bank == ID);
      wire w_here = w_grant && (w_bank == ID);
      wire r1_here = r1_write && (r1_cslot[BANK_W-1:0] == ID);
      wire e1_here = e1_write && (e1_cslot[BANK_W-1:0] == ID);
      wire w1_here = w1_write && (w1_cslot[BANK_W-1:0] == ID);
      wire [ROW_AW-1:0] rd_addr = g_here ? gather_row : r_here ? r_row : e_here ? e_row : w_row;
      wire [ ROW_AW-1:0] wr_addr = init_busy ? init_addr :
                                   r1_here ? r1_cslot[SLOT_AW-1:BANK_W] :
                                   e1_here ? e1_cslot[SLOT_AW-1:BANK_W] :
                                   w1_cslot[SLOT_AW-1:BANK_W];
      wire [`DN_SQ_W-1:0] wr_data = init_busy ? {`DN_SQ_W{1'b0}} :
                                    r1_here ? r_qp_next : e1_here ? e_qp_next : w_qp_next;

      dn_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(`DN_SQ_W)
      ) u_qp_ram (
          .clk    (clk),
          .wr_en  (init_busy || r1_here || e1_here || w1_here),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (g_here || r_here || e_here || w_here),
          .rd_addr(rd_addr),
          .rd_data(bank_rd_data[b])
      );
    end
  endgenerate

  // record forwarding
  // Lanes in the second stage hold different slots, so at most one matches.
  reg                r_fwd_reg;
  reg                e_fwd_reg;
  reg                w_fwd_reg;
  reg [`DN_SQ_W-1:0] r_fwd_qp_reg;
  reg [`DN_SQ_W-1:0] e_fwd_qp_reg;
  reg [`DN_SQ_W-1:0] w_fwd_qp_reg;

  function [`DN_SQ_W-1:0] fwd_pick;
    input [CSLOT_W-1:0] cslot;
    begin
      if (r1_write && (r1_cslot == cslot)) begin
        fwd_pick = r_qp_next;
      end else if (e1_write && (e1_cslot == cslot)) begin
        fwd_pick = e_qp_next;
      end else begin
        fwd_pick = w_qp_next;
      end
    end
  endfunction

  function fwd_hit;
    input [CSLOT_W-1:0] cslot;
    begin
      fwd_hit = (r1_write && (r1_cslot == cslot)) || (e1_write && (e1_cslot == cslot)) ||
                (w1_write && (w1_cslot == cslot));
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      r_fwd_reg <= 1'b0;
      e_fwd_reg <= 1'b0;
      w_fwd_reg <= 1'b0;
    end else begin
      r_fwd_reg <= r_grant && fwd_hit(r_cslot);
      e_fwd_reg <= e_grant && fwd_hit(e_cslot);
      w_fwd_reg <= w_grant && fwd_hit(w_cslot);
    end
    if (r_grant) begin
      r_fwd_qp_reg <= fwd_pick(r_cslot);
    end
    if (e_grant) begin
      e_fwd_qp_reg <= fwd_pick(e_cslot);
    end
    if (w_grant) begin
      w_fwd_qp_reg <= fwd_pick(w_cslot);
    end
  end

  assign r_qp = r_fwd_reg ? r_fwd_qp_reg : bank_rd_data[r1_cslot[BANK_W-1:0]];
  assign e_qp = e_fwd_reg ? e_fwd_qp_reg : bank_rd_data[e1_cslot[BANK_W-1:0]];
  assign w_qp = w_fwd_reg ? w_fwd_qp_reg : bank_rd_data[w1_cslot[BANK_W-1:0]];

  // ==========================================================================
  // Gather reads
  // ==========================================================================
  reg                gather_hit_reg;
  reg [`DN_SQ_W-1:0] gather_hit_qp_reg;
  reg [  BANK_W-1:0] gather_bank_reg;

  always @(posedge clk) begin
    gather_hit_reg    <= fwd_hit(gather_slot);
    gather_hit_qp_reg <= fwd_pick(gather_slot);
    gather_bank_reg   <= gather_bank;
  end

  assign gather_qp = gather_hit_reg ? gather_hit_qp_reg : bank_rd_data[gather_bank_reg];

endmodule
