// ----------------------------------------------------------------------------
// tb.sv
// Oversized SENDs among a burst of remote access NAKs
// ----------------------------------------------------------------------------
module tb;

  dn_error_burst_responder #(
    .NAME ("top_error_burst_responder")
  ) run ();

endmodule
