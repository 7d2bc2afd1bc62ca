// ----------------------------------------------------------------------------
// tb.sv
// Byte shares weighted 4:2:1:1, one QP a class
// ----------------------------------------------------------------------------
module tb;

  dn_shares #(
    .NAME          ("top_shares_one_qp"),
    .MANY_QP_PHASE (1'b0)
  ) run ();

endmodule
