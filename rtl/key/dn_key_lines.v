// ----------------------------------------------------------------------------
// dn_key_lines.v
// Translation line store of the key cache
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_key_lines #(
    parameter  LINES = 256,
    localparam SET_W = `DN_KEY_SET_W,
    localparam TAG_W = `DN_KEY_LINE_TAG_W
) (
    input wire clk,
    input wire rst,

    // line read, data and tag in the next cycle
    input  wire                  read_valid,
    input  wire [     SET_W-1:0] read_set,
    output wire [`DN_DATA_W-1:0] read_data,
    output wire [     TAG_W-1:0] read_tag,
    output reg                   read_line_valid,

    // fill install, which the caller keeps apart from reads
    input wire                  install_valid,
    input wire [     SET_W-1:0] install_set,
    input wire [     TAG_W-1:0] install_tag,
    input wire [`DN_DATA_W-1:0] install_data,

    // every line dropped
    input wire clear
);

  // ==========================================================================
  // Line valid bits
  // ==========================================================================
  // The clear wins over an install in the same cycle, which may carry data
  // read before the invalidate.
  reg [LINES-1:0] valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {LINES{1'b0}};
    end else if (clear) begin
      valid_reg <= {LINES{1'b0}};
    end else if (install_valid) begin
      valid_reg[install_set] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    read_line_valid <= valid_reg[read_set];
  end

  // ==========================================================================
  // Line data and tags
  // ==========================================================================
  wire             ram_enable = (read_valid | install_valid) & ~rst;
  wire [SET_W-1:0] ram_set = install_valid ? install_set : read_set;

  dn_ram_sp #(
      .DEPTH(LINES),
      .WIDTH(`DN_DATA_W)
  ) u_data_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (install_valid),
      .addr (ram_set),
      .wdata(install_data),
      .rdata(read_data)
  );

  dn_ram_sp #(
      .DEPTH(LINES),
      .WIDTH(TAG_W)
  ) u_tag_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (install_valid),
      .addr (ram_set),
      .wdata(install_tag),
      .rdata(read_tag)
  );

endmodule
