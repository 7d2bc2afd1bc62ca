// ----------------------------------------------------------------------------
// tb.sv
// SRQ SENDs dropped by lanes that placed other QPs' packets
// ----------------------------------------------------------------------------
module tb;

  dn_srq_error_race #(
    .NAME        ("top_srq_error_lanes"),
    .SLOW        (1'b0),
    .BUSY        (1'b1),
    .READ_CYCLES (600)
  ) run ();

endmodule
