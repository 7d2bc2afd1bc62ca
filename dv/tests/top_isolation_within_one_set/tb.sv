// ----------------------------------------------------------------------------
// tb.sv
// Isolation within one class with every QP in one context set
// ----------------------------------------------------------------------------
module tb;

  dn_isolation #(
    .NAME        ("top_isolation_within_one_set"),
    .FIGURE      ("isolation_within_one_set"),
    .SMALL_CLASS (3'd0),
    .RATIO_LIMIT (2.0),
    .CHECK_RATE  (1'b0),
    .QPN_STEP    (256),
    .COLD_KEY    (1'b0)
  ) run ();

endmodule
