// ----------------------------------------------------------------------------
// tb.sv
// Remote access errors of many QPs found by B's key check
// ----------------------------------------------------------------------------
module tb;

  dn_error_burst #(
    .NAME        ("top_error_burst_rkey"),
    .FEWEST      (26),
    .MOST        (40),
    .BAD_RKEY    (1'b1),
    .OWN_REGIONS (1'b1)
  ) run ();

endmodule
