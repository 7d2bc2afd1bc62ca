// ----------------------------------------------------------------------------
// tb.sv
// Cached READ responses placed beside a flood of cold SENDs
// ----------------------------------------------------------------------------
module tb;

  dn_read_flood #(
    .NAME       ("top_read_cached_flood"),
    .PORT_CHECK (1'b0)
  ) run ();

endmodule
