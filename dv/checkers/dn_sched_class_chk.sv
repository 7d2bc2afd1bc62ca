// ----------------------------------------------------------------------------
// dn_sched_class_chk.sv
// Pop and count checks of the staging class choice
// ----------------------------------------------------------------------------

module dn_sched_class_chk (
    input logic       clk,
    input logic       rst,
    input logic [7:0] ring_valid,
    input logic       room,
    input logic       pop,
    input logic [2:0] pop_class,
    input logic       refund_valid,
    input logic       return_valid,
    input logic       sent_valid,
    input logic [2:0] sent_class,
    input logic [7:0] wrapped
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

  // ==========================================================================
  // Pops
  // ==========================================================================
  pop_from_ring :
  assert property (pop |-> ring_valid[pop_class] && room)
  else $error("dn_sched_class: pop of class %0d with no QP on its ring or no free context", pop_class);

  // ==========================================================================
  // Counts
  // ==========================================================================
  // A count that wraps has given back more than it was charged.
  counts_whole :
  assert property (wrapped == 8'd0)
  else $error("dn_sched_class: staged-ahead count wrapped (classes %b)", wrapped);

  settle_known :
  assert property (!$isunknown({refund_valid, return_valid, sent_valid}));

  sent_known :
  assert property (sent_valid |-> !$isunknown(sent_class));

endmodule

bind dn_sched_class dn_sched_class_chk u_class_chk (
    .clk         (clk),
    .rst         (rst),
    .ring_valid  (ring_valid),
    .room        (room),
    .pop         (pop),
    .pop_class   (pop_class),
    .refund_valid(refund_valid),
    .return_valid(return_valid),
    .sent_valid  (sent_valid),
    .sent_class  (sent_class),
    .wrapped     ({ahead_reg[7][17], ahead_reg[6][17], ahead_reg[5][17], ahead_reg[4][17],
                   ahead_reg[3][17], ahead_reg[2][17], ahead_reg[1][17], ahead_reg[0][17]})
);
