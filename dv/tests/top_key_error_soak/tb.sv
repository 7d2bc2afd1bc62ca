// ----------------------------------------------------------------------------
// tb.sv
// Key invalidations, invalid remote pages and unknown OPs under load
// ----------------------------------------------------------------------------
module tb;

  dn_error_soak #(
    .NAME     ("top_key_error_soak"),
    .KEYS     (1'b1),
    .SGE_PAGE (1'b0)
  ) run ();

endmodule
