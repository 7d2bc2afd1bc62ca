// ----------------------------------------------------------------------------
// dn_rel_ram.v
// Per-slot state RAM with write-to-read bypass
// ----------------------------------------------------------------------------
module dn_rel_ram #(
    parameter DEPTH       = 256,
    parameter WIDTH       = 64,
    parameter WRITE_STAGE = 0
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
  reg  [   AW-1:0] read_addr_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      read_addr_reg <= rd_addr;
    end
  end

  generate
    if (WRITE_STAGE) begin : g_staged
      // ======================================================================
      // Registered write
      // ======================================================================
      // A wide array's write pins are driven from flops, because the write
      // address fans out to every tile. Reads see the word of the write
      // register and the word being written through two bypass levels.
      reg             stage_valid_reg;
      reg  [  AW-1:0] stage_addr_reg;
      reg  [WIDTH-1:0] stage_word_reg;
      reg  [WIDTH-1:0] last_word_reg;
      reg             near_hit_reg;
      reg             far_hit_reg;

      wire [  AW-1:0] compare_addr = rd_en ? rd_addr : read_addr_reg;

      dn_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (stage_valid_reg),
          .wr_addr(stage_addr_reg),
          .wr_data(stage_word_reg),
          .rd_en  (rd_en & ~rst),
          .rd_addr(rd_addr),
          .rd_data(ram_data)
      );

      always @(posedge clk) begin
        if (rst) begin
          stage_valid_reg <= 1'b0;
          near_hit_reg    <= 1'b0;
          far_hit_reg     <= 1'b0;
        end else begin
          stage_valid_reg <= wr_en;
          near_hit_reg    <= wr_en && wr_addr == compare_addr;
          far_hit_reg     <= stage_valid_reg && stage_addr_reg == compare_addr;
        end
        stage_addr_reg <= wr_addr;
        stage_word_reg <= wr_data;
        last_word_reg  <= stage_word_reg;
      end

      assign rd_data = near_hit_reg ? stage_word_reg : far_hit_reg ? last_word_reg : ram_data;
    end else begin : g_direct
      // ======================================================================
      // Direct write
      // ======================================================================
      reg             last_valid_reg;
      reg  [  AW-1:0] last_addr_reg;
      reg  [WIDTH-1:0] last_word_reg;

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
      always @(posedge clk) begin
        if (rst) begin
          last_valid_reg <= 1'b0;
        end else begin
          last_valid_reg <= wr_en;
        end
        last_addr_reg <= wr_addr;
        last_word_reg <= wr_data;
      end

      assign rd_data = (last_valid_reg && last_addr_reg == read_addr_reg) ? last_word_reg : ram_data;
    end
  endgenerate

endmodule
