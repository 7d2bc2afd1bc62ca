// ----------------------------------------------------------------------------
// tb.sv
// READ response frames at the receive port beside a flood of cold SENDs
// ----------------------------------------------------------------------------
module tb;

  dn_read_flood #(
    .NAME       ("top_read_flood_port"),
    .PORT_CHECK (1'b1)
  ) run ();

endmodule
