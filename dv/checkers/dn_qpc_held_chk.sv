// ----------------------------------------------------------------------------
// dn_qpc_held_chk.sv
// Gathers beside held receive commit writes
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_qpc_held_chk (
    input logic                   clk,
    input logic                   rst,
    input logic [  `DN_CSLOT_W:0] commit_held,
    input logic [ `DN_CSLOTS-1:0] pinned_vec,
    input logic                   m_dyngather_valid,
    input logic [`DN_CSLOT_W-1:0] m_dyngather_data
);

  // The commit stage reads its RAM in the cycle of the broadcast, so a slot
  // whose put-off write has not landed would return the state before it.
  a_gather_not_held :
  assert property (@(posedge clk) disable iff (rst)
    m_dyngather_valid |->
      !(commit_held[`DN_CSLOT_W] && commit_held[`DN_CSLOT_W-1:0] == m_dyngather_data))
  else
    $error("dn_qpc: gather of slot %0d while its commit write is held",
           $sampled(m_dyngather_data));

  // how often a hold covers a slot that no pin holds
  longint held_cycles = 0;
  longint unpinned_cycles = 0;

  always @(posedge clk) begin
    if (!rst && commit_held[`DN_CSLOT_W]) begin
      held_cycles++;
      if (!pinned_vec[commit_held[`DN_CSLOT_W-1:0]]) unpinned_cycles++;
    end
  end

  final begin
    $display("%m: %0d cycles with a held commit write, %0d of them with its slot unpinned",
             held_cycles, unpinned_cycles);
  end

endmodule

bind dn_qpc dn_qpc_held_chk u_held_chk (
    .clk              (clk),
    .rst              (rst),
    .commit_held      (commit_held),
    .pinned_vec       (pinned_vec),
    .m_dyngather_valid(m_dyngather_valid),
    .m_dyngather_data (m_dyngather_data)
);
