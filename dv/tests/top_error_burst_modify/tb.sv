// ----------------------------------------------------------------------------
// tb.sv
// QP commands back to back during a burst of requester errors
// ----------------------------------------------------------------------------
module tb;

  dn_error_burst_responder #(
    .NAME     ("top_error_burst_modify"),
    .COMMANDS (1'b1)
  ) run ();

endmodule
