// ----------------------------------------------------------------------------
// fakeram7_2048x39.v
// Simulation model of the 2048 x 39 single-port macro
// ----------------------------------------------------------------------------
module fakeram7_2048x39 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [10:0] addr_in,
    input wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  localparam DEPTH = 2048;

  reg [38:0] mem      [0:DEPTH-1];
  reg [38:0] read_reg;

  // Read data holds through a write
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        read_reg <= mem[addr_in];
      end
    end
  end

  assign rd_out = read_reg;

endmodule
