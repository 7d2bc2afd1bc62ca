// ----------------------------------------------------------------------------
// tb.sv
// Isolation across classes with every QP in one context set
// ----------------------------------------------------------------------------
module tb;

  dn_isolation #(
    .NAME        ("top_isolation_across_one_set"),
    .FIGURE      ("isolation_across_one_set"),
    .SMALL_CLASS (3'd1),
    .RATIO_LIMIT (1.5),
    .CHECK_RATE  (1'b1),
    .QPN_STEP    (256),
    .COLD_KEY    (1'b0)
  ) run ();

endmodule
