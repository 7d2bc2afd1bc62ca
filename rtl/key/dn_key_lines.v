// ----------------------------------------------------------------------------
// dn_key_lines.v
// Translation line store of the key cache
// ----------------------------------------------------------------------------
`include "dn_defs.vh"

module dn_key_lines #(
    parameter LINES = 256
) (
    input wire clk,
    input wire rst,

    // line read, data and tag in the next cycle
    input  wire                          read_valid,
    input  wire [     `DN_KEY_SET_W-1:0] read_set,
    output wire [        `DN_DATA_W-1:0] read_data,
    output wire [`DN_KEY_LINE_TAG_W-1:0] read_tag,
    output reg                           read_line_valid,

    // fill install, which the caller keeps apart from reads
    input wire                          install_valid,
    input wire [     `DN_KEY_SET_W-1:0] install_set,
    input wire [`DN_KEY_LINE_TAG_W-1:0] install_tag,
    input wire [        `DN_DATA_W-1:0] install_data,

    // invalidate: lines of a range compared, then dropped
    input wire        compare,
    input wire        clear,
    input wire        range_all,
    input wire [27:0] range_first,
    input wire [27:0] range_last
);

  localparam SET_W = `DN_KEY_SET_W;
  localparam TAG_W = `DN_KEY_LINE_TAG_W;

  // ==========================================================================
  // Line tags in flops, for the invalidate compare
  // ==========================================================================
  reg     [LINES*TAG_W-1:0] tag_bits_reg;
  reg     [      LINES-1:0] line_hit;
  reg     [      LINES-1:0] hit_reg;
  reg     [TAG_W+SET_W-1:0] line_number;
  integer                   line;

  always @(posedge clk) begin
    if (install_valid) begin
      tag_bits_reg[install_set*TAG_W+:TAG_W] <= install_tag;
    end
  end

  always @* begin
    for (line = 0; line < LINES; line = line + 1) begin
      line_number    = {tag_bits_reg[line*TAG_W+:TAG_W], line[SET_W-1:0]};
      line_hit[line] = range_all || (line_number >= range_first && line_number <= range_last);
    end
  end

  always @(posedge clk) begin
    if (compare) begin
      hit_reg <= line_hit;
    end
  end

  // ==========================================================================
  // Line valid bits
  // ==========================================================================
  // The miss table keeps every line read before an invalidate out of the
  // installs, so an install here is always current and wins over a clear.
  reg [LINES-1:0] valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {LINES{1'b0}};
    end else begin
      if (clear) begin
        valid_reg <= valid_reg & ~hit_reg;
      end
      if (install_valid) begin
        valid_reg[install_set] <= 1'b1;
      end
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
