// ----------------------------------------------------------------------------
// tb.sv
// Cross-class isolation measured from the load's start
// ----------------------------------------------------------------------------
module tb;

  dn_isolation #(
    .NAME         ("top_isolation_across_start"),
    .FIGURE       ("isolation_across_start"),
    .SMALL_CLASS  (3'd1),
    .RATIO_LIMIT  (1.5),
    .CHECK_RATE   (1'b1),
    .FROM_START   (1'b1),
    .LOAD_DELAY   (8000),
    .MAC_PERCENT  (61),
    .PEER_CYCLES  (60),
    .WQE_SPAN     (3),
    .WQE_SLIP     (16),
    .SMALL_REGION (1 << 20),
    .GAP_MIN      (0),
    .GAP_MAX      (300),
    .CHECK_EVERY  (1'b1)
  ) run ();

endmodule
