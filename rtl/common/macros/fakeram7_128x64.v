// ----------------------------------------------------------------------------
// fakeram7_128x64.v
// Simulation model of the 128 x 64 single-port macro
// ----------------------------------------------------------------------------
module fakeram7_128x64 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [6:0] addr_in,
    input wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  localparam DEPTH = 128;

  reg [63:0] mem      [0:DEPTH-1];
  reg [63:0] read_reg;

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
