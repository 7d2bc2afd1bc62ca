// ----------------------------------------------------------------------------
// dn_rel_ram.v
// Per-slot state RAM with write-to-read bypass
// ----------------------------------------------------------------------------
module dn_rel_ram #(
    parameter DEPTH = 256,
    parameter WIDTH = 64
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    wr_en,
    input  wire [clog2(DEPTH)-1:0] wr_addr,
    input  wire [       WIDTH-1:0] wr_data,
    input  wire                    rd_en,
    input  wire [clog2(DEPTH)-1:0] rd_addr,
    output wire [       WIDTH-1:0] rd_data
);

  function integer clog2;
    input integer value;
    begin
      clog2 = 1;
      while ((1 << clog2) < value) begin
        clog2 = clog2 + 1;
      end
    end
  endfunction

  localparam AW = clog2(DEPTH);

  wire [WIDTH-1:0] ram_data;

  dn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en & ~rst),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en & ~rst),
      .rd_addr(rd_addr),
      .rd_data(ram_data)
  );

  // A read and a write of one address in the same cycle return the old
  // word, so the word written in the read's cycle is taken instead.
  reg             last_valid_reg;
  reg [   AW-1:0] last_addr_reg;
  reg [WIDTH-1:0] last_word_reg;
  reg [   AW-1:0] read_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      last_valid_reg <= 1'b0;
    end else begin
      last_valid_reg <= wr_en;
    end
    last_addr_reg <= wr_addr;
    last_word_reg <= wr_data;
    if (rd_en) begin
      read_addr_reg <= rd_addr;
    end
  end

  assign rd_data = (last_valid_reg && last_addr_reg == read_addr_reg) ? last_word_reg : ram_data;

endmodule
