// ----------------------------------------------------------------------------
// tb.sv
// QP errors between packets while other QPs take the freed slots
// ----------------------------------------------------------------------------
module tb;

  dn_error_burst #(
    .NAME   ("top_error_burst_slots"),
    .FEWEST (24),
    .MOST   (40),
    .SPREAD (1500)
  ) run ();

endmodule
