// ----------------------------------------------------------------------------
// tb.sv
// Byte shares weighted 4:2:1:1, four QPs and one QP a class
// ----------------------------------------------------------------------------
module tb;

  dn_shares #(
    .NAME          ("top_shares"),
    .MANY_QP_PHASE (1'b1)
  ) run ();

endmodule
