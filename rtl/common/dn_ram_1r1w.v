// ----------------------------------------------------------------------------
// dn_ram_1r1w.v
// One-read one-write RAM wrapper, flops or ASAP7 macros
// ----------------------------------------------------------------------------
// Read data is valid in the cycle after rd_en. A read and a write of the same
// address in one cycle return the old word, so a caller that needs the new
// one bypasses it.
module dn_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 64
) (
    input  wire                    clk,
    input  wire                    wr_en,
    input  wire [clog2(DEPTH)-1:0] wr_addr,
    input  wire [       WIDTH-1:0] wr_data,
    input  wire                    rd_en,
    input  wire [clog2(DEPTH)-1:0] rd_addr,
    output wire [       WIDTH-1:0] rd_data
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

  // Register file macros of the kit, with their LEF outlines in units of
  // 0.01 square micrometres. One read and one write every cycle can't be built
  // from the single-port macros without stalls, so every array over 4,096 bits
  // is tiled from these, however many tiles it takes. A caller that can keep
  // its reader and writer on different banks uses dn_ram_sp instead.
  localparam MACROS = 3;

  function integer macro_depth;
    input integer number;
    begin
      case (number)
        0:       macro_depth = 128;
        1:       macro_depth = 32;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer number;
    begin
      case (number)
        0:       macro_width = 64;
        1:       macro_width = 46;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer number;
    begin
      case (number)
        0:       macro_area = 28090;
        1:       macro_area = 10214;
        default: macro_area = 23408;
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

      wire [   MACRO_AW-1:0] wr_macro_addr;
      wire [   MACRO_AW-1:0] rd_macro_addr;
      wire [     ROW_AW-1:0] wr_row;
      wire [     ROW_AW-1:0] rd_row;
      wire [  ROW_WIDTH-1:0] wr_data_wide;
      reg  [     ROW_AW-1:0] read_row_reg;

      // Address padding, selects of empty row slots and pad bits of the last
      // column of tiles are left unread on purpose
      /* verilator lint_off UNUSEDSIGNAL */
      wire [AW+MACRO_AW-1:0] wr_addr_wide;
      wire [AW+MACRO_AW-1:0] rd_addr_wide;
      wire [  ROW_SLOTS-1:0] wr_select;
      wire [  ROW_SLOTS-1:0] rd_select;
      wire [  ROW_WIDTH-1:0] row_rdata     [0:ROW_SLOTS-1];
      /* verilator lint_on UNUSEDSIGNAL */

      // Depth tiles by the high address bits, width tiles side by side
      assign wr_addr_wide  = {{MACRO_AW{1'b0}}, wr_addr};
      assign rd_addr_wide  = {{MACRO_AW{1'b0}}, rd_addr};
      assign wr_macro_addr = wr_addr_wide[MACRO_AW-1:0];
      assign rd_macro_addr = rd_addr_wide[MACRO_AW-1:0];
      assign wr_row        = wr_addr_wide[MACRO_AW+:ROW_AW];
      assign rd_row        = rd_addr_wide[MACRO_AW+:ROW_AW];
      assign wr_select     = {{(ROW_SLOTS - 1) {1'b0}}, 1'b1} << wr_row;
      assign rd_select     = {{(ROW_SLOTS - 1) {1'b0}}, 1'b1} << rd_row;

      if (ROW_WIDTH > WIDTH) begin : g_pad
        assign wr_data_wide = {{(ROW_WIDTH - WIDTH) {1'b0}}, wr_data};
      end else begin : g_exact
        assign wr_data_wide = wr_data;
      end

      genvar tr;
      genvar tc;
      for (tr = 0; tr < ROW_SLOTS; tr = tr + 1) begin : g_row
        if (tr < ROWS) begin : g_tiles
          for (tc = 0; tc < COLUMNS; tc = tc + 1) begin : g_column
            dn_ram_rf_tile #(
                .DEPTH(MACRO_DEPTH),
                .WIDTH(MACRO_WIDTH)
            ) u_tile (
                .clk    (clk),
                .wr_en  (wr_en && wr_select[tr]),
                .wr_addr(wr_macro_addr),
                .wr_data(wr_data_wide[tc*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_en  (rd_en && rd_select[tr]),
                .rd_addr(rd_macro_addr),
                .rd_data(row_rdata[tr][tc*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end else begin : g_empty
          assign row_rdata[tr] = {ROW_WIDTH{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          read_row_reg <= rd_row;
        end
      end

      assign rd_data = row_rdata[read_row_reg][WIDTH-1:0];
    end else begin : g_flop
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] read_reg;
      reg [WIDTH-1:0] read_word;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // A depth that is not a power of two is read through an AND-OR mux,
      // so no read can pass the end of the array
      if (DEPTH == (1 << AW)) begin : g_direct
        always @* begin
          read_word = mem[rd_addr];
        end
      end else begin : g_mux
        integer i;
        always @* begin
          read_word = {WIDTH{1'b0}};
          for (i = 0; i < DEPTH; i = i + 1) begin
            read_word = read_word | (mem[i] & {WIDTH{rd_addr == i[AW-1:0]}});
          end
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          read_reg <= read_word;
        end
      end

      assign rd_data = read_reg;
    end
  endgenerate

endmodule
