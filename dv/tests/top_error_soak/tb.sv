// ----------------------------------------------------------------------------
// tb.sv
// Host memory errors and QP_MODIFY to ERROR under load
// ----------------------------------------------------------------------------
module tb;

  dn_error_soak #(
    .NAME     ("top_error_soak"),
    .KEYS     (1'b0),
    .SGE_PAGE (1'b0)
  ) run ();

endmodule
