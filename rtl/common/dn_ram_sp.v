// ----------------------------------------------------------------------------
// dn_ram_sp.v
// Single-port RAM wrapper, flops or ASAP7 macros
// ----------------------------------------------------------------------------
// Read data is valid in the cycle after en with we low. A write returns no
// data, and rdata is undefined after it. The flop array and the macro models
// hold the last read word, but the macros make no such promise.
module dn_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 64
) (
    input  wire                    clk,
    input  wire                    en,
    input  wire                    we,
    input  wire [clog2(DEPTH)-1:0] addr,
    input  wire [       WIDTH-1:0] wdata,
    output wire [       WIDTH-1:0] rdata
);

  // ==========================================================================
  // Constant functions
  // ==========================================================================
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

  // Single-port macros of the kit, with their LEF outlines in units of
  // 0.01 square micrometres
  localparam MACROS = 15;

  function integer macro_depth;
    input integer number;
    begin
      case (number)
        0:       macro_depth = 128;
        1:       macro_depth = 2048;
        2:       macro_depth = 256;
        3:       macro_depth = 256;
        4:       macro_depth = 256;
        5:       macro_depth = 64;
        6:       macro_depth = 64;
        7:       macro_depth = 64;
        8:       macro_depth = 64;
        9:       macro_depth = 256;
        10:      macro_depth = 256;
        11:      macro_depth = 32;
        12:      macro_depth = 512;
        13:      macro_depth = 64;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer number;
    begin
      case (number)
        0:       macro_width = 64;
        1:       macro_width = 39;
        2:       macro_width = 256;
        3:       macro_width = 32;
        4:       macro_width = 34;
        5:       macro_width = 21;
        6:       macro_width = 25;
        7:       macro_width = 256;
        8:       macro_width = 28;
        9:       macro_width = 128;
        10:      macro_width = 64;
        11:      macro_width = 46;
        12:      macro_width = 8;
        13:      macro_width = 20;
        default: macro_width = 22;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer number;
    begin
      case (number)
        0:       macro_area = 36115;
        1:       macro_area = 338698;
        2:       macro_area = 279300;
        3:       macro_area = 35112;
        4:       macro_area = 37506;
        5:       macro_area = 6171;
        6:       macro_area = 7866;
        7:       macro_area = 155610;
        8:       macro_area = 8778;
        9:       macro_area = 140448;
        10:      macro_area = 70224;
        11:      macro_area = 6810;
        12:      macro_area = 17556;
        13:      macro_area = 5958;
        default: macro_area = 6597;
      endcase
    end
  endfunction

  function integer macro_tiles;
    input integer number;
    input integer depth;
    input integer width;
    begin
      macro_tiles = ((depth + macro_depth(number) - 1) / macro_depth(number)) *
          ((width + macro_width(number) - 1) / macro_width(number));
    end
  endfunction

  // One macro type per instance, the one whose tiling takes the least area,
  // and of equal areas the one with fewer tiles
  function integer best_macro;
    input integer depth;
    input integer width;
    integer number;
    integer cost;
    integer best_cost;
    begin
      best_macro = 0;
      best_cost  = macro_tiles(0, depth, width) * macro_area(0);
      for (number = 1; number < MACROS; number = number + 1) begin
        cost = macro_tiles(number, depth, width) * macro_area(number);
        if (cost < best_cost || (cost == best_cost && macro_tiles(
                number, depth, width
            ) < macro_tiles(
                best_macro, depth, width
            ))) begin
          best_macro = number;
          best_cost  = cost;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================
  // Arrays of 4,096 bits or less stay in flops in every build.
`ifdef DN_ASAP7_MACROS
  localparam USE_MACROS = (DEPTH * WIDTH > 4096);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macro
      localparam MACRO = best_macro(DEPTH, WIDTH);
      localparam MACRO_DEPTH = macro_depth(MACRO);
      localparam MACRO_WIDTH = macro_width(MACRO);
      localparam MACRO_AW = clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam ROW_AW = clog2(ROWS);
      localparam ROW_SLOTS = 1 << ROW_AW;
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_WIDTH = COLUMNS * MACRO_WIDTH;

      wire [   MACRO_AW-1:0] macro_addr;
      wire [     ROW_AW-1:0] row;
      wire [  ROW_WIDTH-1:0] wdata_wide;
      reg  [     ROW_AW-1:0] read_row_reg;

      // Address padding, selects of empty row slots and pad bits of the last
      // column of tiles are left unread on purpose
      /* verilator lint_off UNUSEDSIGNAL */
      wire [AW+MACRO_AW-1:0] addr_wide;
      wire [  ROW_SLOTS-1:0] row_select;
      wire [  ROW_WIDTH-1:0] row_rdata    [0:ROW_SLOTS-1];
      /* verilator lint_on UNUSEDSIGNAL */

      // Depth tiles by the high address bits, width tiles side by side
      assign addr_wide  = {{MACRO_AW{1'b0}}, addr};
      assign macro_addr = addr_wide[MACRO_AW-1:0];
      assign row        = addr_wide[MACRO_AW+:ROW_AW];
      assign row_select = {{(ROW_SLOTS - 1) {1'b0}}, 1'b1} << row;

      if (ROW_WIDTH > WIDTH) begin : g_pad
        assign wdata_wide = {{(ROW_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_exact
        assign wdata_wide = wdata;
      end

      genvar tr;
      genvar tc;
      for (tr = 0; tr < ROW_SLOTS; tr = tr + 1) begin : g_row
        if (tr < ROWS) begin : g_tiles
          for (tc = 0; tc < COLUMNS; tc = tc + 1) begin : g_column
            dn_ram_sp_tile #(
                .DEPTH(MACRO_DEPTH),
                .WIDTH(MACRO_WIDTH)
            ) u_tile (
                .clk  (clk),
                .en   (en && row_select[tr]),
                .we   (we),
                .addr (macro_addr),
                .wdata(wdata_wide[tc*MACRO_WIDTH+:MACRO_WIDTH]),
                .rdata(row_rdata[tr][tc*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end else begin : g_empty
          assign row_rdata[tr] = {ROW_WIDTH{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (en && !we) begin
          read_row_reg <= row;
        end
      end

      assign rdata = row_rdata[read_row_reg][WIDTH-1:0];
    end else begin : g_flop
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] read_reg;
      reg [WIDTH-1:0] read_word;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
      end

      // A depth that is not a power of two is read through an AND-OR mux,
      // so no read can pass the end of the array
      if (DEPTH == (1 << AW)) begin : g_direct
        always @* begin
          read_word = mem[addr];
        end
      end else begin : g_mux
        integer i;
        always @* begin
          read_word = {WIDTH{1'b0}};
          for (i = 0; i < DEPTH; i = i + 1) begin
            read_word = read_word | (mem[i] & {WIDTH{addr == i[AW-1:0]}});
          end
        end
      end

      always @(posedge clk) begin
        if (en && !we) begin
          read_reg <= read_word;
        end
      end

      assign rdata = read_reg;
    end
  endgenerate

endmodule
