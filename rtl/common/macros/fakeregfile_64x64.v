// ----------------------------------------------------------------------------
// fakeregfile_64x64.v
// Simulation model of the 64 x 64 register file macro
// ----------------------------------------------------------------------------
module fakeregfile_64x64 (
    input wire rclk,
    input wire ren_in,
    input wire [5:0] raddr_in,
    output wire [63:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);

  localparam DEPTH = 64;

  reg [63:0] mem      [0:DEPTH-1];
  reg [63:0] read_reg;

  // Bit-masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the address being written returns the old word
  always @(posedge rclk) begin
    if (ren_in) begin
      read_reg <= mem[raddr_in];
    end
  end

  assign rdata_out = read_reg;

endmodule
