// ----------------------------------------------------------------------------
// tb.sv
// Remote access errors of many QPs writing one region
// ----------------------------------------------------------------------------
module tb;

  dn_error_burst #(
    .NAME        ("top_error_burst_rkey_one_region"),
    .FEWEST      (26),
    .MOST        (40),
    .BAD_RKEY    (1'b1),
    .OWN_REGIONS (1'b0)
  ) run ();

endmodule
