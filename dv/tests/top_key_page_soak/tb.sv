// ----------------------------------------------------------------------------
// tb.sv
// Key failures under load with invalid pages inside SGEs
// ----------------------------------------------------------------------------
module tb;

  dn_error_soak #(
    .NAME     ("top_key_page_soak"),
    .KEYS     (1'b1),
    .SGE_PAGE (1'b1)
  ) run ();

endmodule
