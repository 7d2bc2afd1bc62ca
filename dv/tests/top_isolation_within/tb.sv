// ----------------------------------------------------------------------------
// tb.sv
// Small SENDs in the class of the bulk WRITEs
// ----------------------------------------------------------------------------
module tb;

  dn_isolation #(
    .NAME        ("top_isolation_within"),
    .FIGURE      ("isolation_within"),
    .SMALL_CLASS (3'd0),
    .RATIO_LIMIT (2.0),
    .CHECK_RATE  (1'b0)
  ) run ();

endmodule
