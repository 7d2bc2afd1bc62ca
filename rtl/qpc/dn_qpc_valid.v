// ----------------------------------------------------------------------------
// dn_qpc_valid.v
// Per-QP valid bitmap, two read copies
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_valid #(
    parameter WORD_W = 128,
    parameter WORDS  = 128,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              rst,
    output reg               init_done,
    // reads, one cycle
    input  wire              tx_rd_en,
    input  wire [ADDR_W-1:0] tx_rd_addr,
    output wire [WORD_W-1:0] tx_rd_data,
    input  wire              rx_rd_en,
    input  wire [ADDR_W-1:0] rx_rd_addr,
    output wire [WORD_W-1:0] rx_rd_data,
    // word write
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [WORD_W-1:0] wr_data
);

  // ==========================================================================
  // Clearing walk
  // ==========================================================================
  localparam [ADDR_W-1:0] LAST_WORD = WORDS[ADDR_W-1:0] - 1'b1;

  reg [ADDR_W-1:0] walk_reg;

  always @(posedge clk) begin
    if (rst) begin
      walk_reg  <= {ADDR_W{1'b0}};
      init_done <= 1'b0;
    end else if (!init_done) begin
      walk_reg <= walk_reg + 1'b1;
      if (walk_reg == LAST_WORD) begin
        init_done <= 1'b1;
      end
    end
  end

  wire              ram_wr_en = !init_done || wr_en;
  wire [ADDR_W-1:0] ram_wr_addr = init_done ? wr_addr : walk_reg;
  wire [WORD_W-1:0] ram_wr_data = init_done ? wr_data : {WORD_W{1'b0}};

  // ==========================================================================
  // RAM copies
  // ==========================================================================
  dn_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_tx_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (tx_rd_en),
      .rd_addr(tx_rd_addr),
      .rd_data(tx_rd_data)
  );

  dn_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_rx_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (rx_rd_en),
      .rd_addr(rx_rd_addr),
      .rd_data(rx_rd_data)
  );

endmodule
