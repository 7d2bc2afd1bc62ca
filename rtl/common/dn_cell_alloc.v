// ----------------------------------------------------------------------------
// dn_cell_alloc.v
// Free list of buffer cells
// ----------------------------------------------------------------------------
// After reset the list is filled with cells 0 to CELLS-1, one a cycle, and
// init_done rises when the last one is in. A cell returns to the tail of the
// list when freed, so cells are handed out again in the order they were
// freed.
module dn_cell_alloc #(
    parameter CELLS = 512
) (
    input  wire                        clk,
    input  wire                        rst,
    output wire                        init_done,
    input  wire                        alloc_valid,
    output wire                        alloc_ready,
    output wire [    clog2(CELLS)-1:0] alloc_cell,
    input  wire                        free_valid,
    input  wire [    clog2(CELLS)-1:0] free_cell,
    output wire [clog2(CELLS + 1)-1:0] free_count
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

  localparam CW = clog2(CELLS);
  localparam CNTW = clog2(CELLS + 1);
  localparam [31:0] LAST_CELL = $unsigned(CELLS - 1);

  // ==========================================================================
  // Fill after reset
  // ==========================================================================
  reg           init_done_reg;
  reg  [CW-1:0] init_cell_reg;
  wire          list_ready;
  wire          list_valid;
  wire          push_valid;
  wire [CW-1:0] push_cell;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg <= 1'b0;
      init_cell_reg <= {CW{1'b0}};
    end else if (!init_done_reg && list_ready) begin
      init_cell_reg <= init_cell_reg + 1'b1;
      if (init_cell_reg == LAST_CELL[CW-1:0]) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  // A free before init_done is refused by the bound checker, not here
  assign push_valid = init_done_reg ? free_valid : 1'b1;
  assign push_cell  = init_done_reg ? free_cell : init_cell_reg;

  // ==========================================================================
  // List
  // ==========================================================================
  wire [CNTW-1:0] list_count;

  dn_fifo #(
      .WIDTH(CW),
      .DEPTH(CELLS)
  ) u_list (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_valid),
      .s_ready(list_ready),
      .s_data (push_cell),
      .m_valid(list_valid),
      .m_ready(alloc_valid && init_done_reg),
      .m_data (alloc_cell),
      .count  (list_count)
  );

  assign init_done   = init_done_reg;
  assign alloc_ready = list_valid & init_done_reg;
  assign free_count  = list_count;

endmodule
