// ----------------------------------------------------------------------------
// tb.sv
// Forty QP errors at once, each QP stopped with its later WQEs unsent
// ----------------------------------------------------------------------------
module tb;

  dn_error_burst #(
    .NAME   ("top_error_burst_notices"),
    .FEWEST (40),
    .MOST   (40),
    .CAP    (20)
  ) run ();

endmodule
