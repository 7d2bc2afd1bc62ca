// ----------------------------------------------------------------------------
// dn_ram_rf_tile.v
// One ASAP7 register file macro picked by its geometry
// ----------------------------------------------------------------------------
module dn_ram_rf_tile #(
    parameter DEPTH = 128,
    parameter WIDTH = 64
) (
    input  wire                         clk,
    input  wire                         wr_en,
    input  wire [tile_clog2(DEPTH)-1:0] wr_addr,
    input  wire [            WIDTH-1:0] wr_data,
    input  wire                         rd_en,
    input  wire [tile_clog2(DEPTH)-1:0] rd_addr,
    output wire [            WIDTH-1:0] rd_data
);

  function integer tile_clog2;
    input integer value;
    begin
      tile_clog2 = 1;
      while ((1 << tile_clog2) < value) begin
        tile_clog2 = tile_clog2 + 1;
      end
    end
  endfunction

  localparam AW = tile_clog2(DEPTH);

  // Whole words only, so the write mask is tied high
  wire [WIDTH-1:0] write_mask = {WIDTH{1'b1}};

  // A geometry that no macro has leaves rd_data undriven, which lint and
  // synthesis report.
  generate
    if (DEPTH == 128 && WIDTH == 64) begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (write_mask)
      );
    end else if (DEPTH == 32 && WIDTH == 46) begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (write_mask)
      );
    end else if (DEPTH == 64 && WIDTH == 64) begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (write_mask)
      );
    end
  endgenerate

endmodule
