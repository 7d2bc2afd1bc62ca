// ----------------------------------------------------------------------------
// tb.sv
// Small SENDs in class 1 beside bulk WRITEs in class 0
// ----------------------------------------------------------------------------
module tb;

  dn_isolation #(
    .NAME        ("top_isolation_across"),
    .FIGURE      ("isolation_across"),
    .SMALL_CLASS (3'd1),
    .RATIO_LIMIT (1.5),
    .CHECK_RATE  (1'b1)
  ) run ();

endmodule
