// ----------------------------------------------------------------------------
// tb.sv
// Small SENDs with a cold lkey beside bulk WRITEs
// ----------------------------------------------------------------------------
module tb;

  dn_isolation #(
    .NAME        ("top_isolation_across_cold_key"),
    .FIGURE      ("isolation_across_cold_key"),
    .SMALL_CLASS (3'd1),
    .RATIO_LIMIT (1.5),
    .CHECK_RATE  (1'b1),
    .QPN_STEP    (1),
    .COLD_KEY    (1'b1)
  ) run ();

endmodule
