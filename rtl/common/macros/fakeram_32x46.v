// ----------------------------------------------------------------------------
// fakeram_32x46.v
// Simulation model of the 32 x 46 single-port macro
// ----------------------------------------------------------------------------
module fakeram_32x46 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [4:0] addr_in,
    input wire [45:0] wd_in,
    output wire [45:0] rd_out
);

  localparam DEPTH = 32;

  reg [45:0] mem      [0:DEPTH-1];
  reg [45:0] read_reg;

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
