// ----------------------------------------------------------------------------
// dn_ram_1r1w_chk.sv
// Bound assertions of the one-read one-write RAM wrapper
// ----------------------------------------------------------------------------
// A read and a write of one address in one cycle are legal and return the old
// word, so nothing here forbids them.
// The wrapper has no reset, so an unknown enable before the owner leaves
// reset is not flagged. Each check starts from a known enable.
module dn_ram_1r1w_chk #(
    parameter int DEPTH = 256,
    parameter int AW    = 8
) (
    input logic          clk,
    input logic          wr_en,
    input logic [AW-1:0] wr_addr,
    input logic          rd_en,
    input logic [AW-1:0] rd_addr
);

  default clocking @(posedge clk);
  endclocking

  // The enables come from registers that take their reset value at the first
  // edge, so a random start state can present any address there. Checks start
  // at the second edge.
  logic armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  write_known :
  assert property (armed && wr_en |-> !$isunknown(wr_addr))
  else $error("dn_ram_1r1w: unknown write address");

  read_known :
  assert property (armed && rd_en |-> !$isunknown(rd_addr))
  else $error("dn_ram_1r1w: unknown read address");

  write_in_range :
  assert property (armed && wr_en |-> int'(wr_addr) < DEPTH)
  else $error("dn_ram_1r1w: write address %0d past depth %0d", wr_addr, DEPTH);

  read_in_range :
  assert property (armed && rd_en |-> int'(rd_addr) < DEPTH)
  else $error("dn_ram_1r1w: read address %0d past depth %0d", rd_addr, DEPTH);

endmodule

bind dn_ram_1r1w dn_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .AW   (AW)
) dn_ram_1r1w_chk_inst (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
