// ----------------------------------------------------------------------------
// fakeram7_256x256.v
// Simulation model of the 256 x 256 single-port macro
// ----------------------------------------------------------------------------
module fakeram7_256x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  localparam DEPTH = 256;

  reg [255:0] mem      [0:DEPTH-1];
  reg [255:0] read_reg;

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
