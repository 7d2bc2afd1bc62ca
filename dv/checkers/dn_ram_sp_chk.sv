// ----------------------------------------------------------------------------
// dn_ram_sp_chk.sv
// Bound assertions of the single-port RAM wrapper
// ----------------------------------------------------------------------------
// The wrapper has no reset, so an unknown enable before the owner leaves
// reset is not flagged. Each check starts from a known enable.
module dn_ram_sp_chk #(
    parameter int DEPTH = 256,
    parameter int AW    = 8
) (
    input logic          clk,
    input logic          en,
    input logic          we,
    input logic [AW-1:0] addr
);

  default clocking @(posedge clk);
  endclocking

  // The enable comes from registers that take their reset value at the first
  // edge, so a random start state can present any address there. Checks start
  // at the second edge.
  logic armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  access_known :
  assert property (armed && en |-> !$isunknown({we, addr}))
  else $error("dn_ram_sp: unknown write enable or address");

  address_in_range :
  assert property (armed && en |-> int'(addr) < DEPTH)
  else $error("dn_ram_sp: address %0d past depth %0d", addr, DEPTH);

endmodule

bind dn_ram_sp dn_ram_sp_chk #(
    .DEPTH(DEPTH),
    .AW   (AW)
) dn_ram_sp_chk_inst (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
