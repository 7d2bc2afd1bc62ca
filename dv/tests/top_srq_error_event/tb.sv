// ----------------------------------------------------------------------------
// tb.sv
// SRQ receive CQEs waiting on host writes at a QP error
// ----------------------------------------------------------------------------
module tb;

  dn_srq_error_race #(
    .NAME         ("top_srq_error_event"),
    .SLOW         (1'b1),
    .BUSY         (1'b0),
    .WRITE_CYCLES (1500)
  ) run ();

endmodule
