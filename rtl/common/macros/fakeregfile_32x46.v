// ----------------------------------------------------------------------------
// fakeregfile_32x46.v
// Simulation model of the 32 x 46 register file macro
// ----------------------------------------------------------------------------
module fakeregfile_32x46 (
    input wire rclk,
    input wire ren_in,
    input wire [4:0] raddr_in,
    output wire [45:0] rdata_out,
    input wire wclk,
    input wire wen_in,
    input wire [4:0] waddr_in,
    input wire [45:0] wdata_in,
    input wire [45:0] wmask_in
);

  localparam DEPTH = 32;

  reg [45:0] mem      [0:DEPTH-1];
  reg [45:0] read_reg;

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
