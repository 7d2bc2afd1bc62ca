// ----------------------------------------------------------------------------
// dn_cell_alloc_formal.sv
// Proof harness of the cell free list
// ----------------------------------------------------------------------------
module dn_cell_alloc_formal #(
    parameter int CELLS = 6
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     alloc_valid,
    input logic                     free_valid,
    input logic [$clog2(CELLS)-1:0] free_cell
);

  localparam int CW = $clog2(CELLS);
  localparam int CNTW = $clog2(CELLS + 1);

  // ==========================================================================
  // Design
  // ==========================================================================
  logic            init_done;
  logic            alloc_ready;
  logic [  CW-1:0] alloc_cell;
  logic [CNTW-1:0] free_count;

  dn_cell_alloc #(
      .CELLS(CELLS)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .init_done  (init_done),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_cell (alloc_cell),
      .free_valid (free_valid),
      .free_cell  (free_cell),
      .free_count (free_count)
  );

  // ==========================================================================
  // Reset at the start, and cycles since it ended
  // ==========================================================================
  localparam int AGE_LIMIT = CELLS;

  logic                          started = 1'b0;
  logic [$clog2(AGE_LIMIT+1)-1:0] age;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (rst) begin
      age <= '0;
    end else if (int'(age) < AGE_LIMIT) begin
      age <= age + 1'b1;
    end
  end

  always_comb begin
    if (!started) assume (rst);
  end

  // ==========================================================================
  // Cells held by the clients
  // ==========================================================================
  logic [CELLS-1:0] taken;
  wire              alloc = alloc_valid && alloc_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      taken <= '0;
    end else begin
      if (alloc) taken[alloc_cell] <= 1'b1;
      if (free_valid) taken[free_cell] <= 1'b0;
    end
  end

  // Clients free only cells they hold, and only after init_done
  always_comb begin
    if (free_valid) assume (!rst && init_done && int'(free_cell) < CELLS && taken[free_cell]);
  end

  // Cycles in a row with a free cell, up to three
  logic [1:0] free_run;

  always_ff @(posedge clk) begin
    if (rst || !init_done || free_count == '0) begin
      free_run <= '0;
    end else if (free_run != 2'd3) begin
      free_run <= free_run + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire checking = started && !rst;

  always_comb begin
    if (checking) begin
      offered_cell_free : assert (!alloc_ready || (int'(alloc_cell) < CELLS && !taken[alloc_cell]));
      cells_conserved : assert (!init_done || int'(free_count) + $countones(taken) == CELLS);
      offered_when_free : assert (free_run < 2'd2 || free_count == '0 || !init_done || alloc_ready);
      init_in_time : assert (int'(age) < AGE_LIMIT || init_done);
    end
  end

endmodule
