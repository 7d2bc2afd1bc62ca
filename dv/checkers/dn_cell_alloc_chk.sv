// ----------------------------------------------------------------------------
// dn_cell_alloc_chk.sv
// Bound assertions of the cell free list
// ----------------------------------------------------------------------------
module dn_cell_alloc_chk #(
    parameter int CELLS = 512,
    parameter int CW    = 9,
    parameter int CNTW  = 10
) (
    input logic            clk,
    input logic            rst,
    input logic            init_done,
    input logic            alloc_valid,
    input logic            alloc_ready,
    input logic [  CW-1:0] alloc_cell,
    input logic            free_valid,
    input logic [  CW-1:0] free_cell,
    input logic [CNTW-1:0] free_count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // Cells handed out and not yet freed
  logic [CELLS-1:0] taken_reg;
  wire              alloc = alloc_valid && alloc_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      taken_reg <= '0;
    end else begin
      if (alloc) taken_reg[alloc_cell] <= 1'b1;
      if (free_valid) taken_reg[free_cell] <= 1'b0;
    end
  end

  // Cell offered in the last cycle, and the count of cells held
  logic [CW-1:0] cell_last;
  int            taken_count;

  always_ff @(posedge clk) begin
    cell_last <= alloc_cell;
  end

  assign taken_count = $countones(taken_reg);

  // ==========================================================================
  // Handshake and start-up
  // ==========================================================================
  cell_held :
  assert property (!rst && alloc_ready && !alloc_valid |=> alloc_ready && alloc_cell === cell_last)
  else $error("dn_cell_alloc: offered cell dropped or changed");

  nothing_before_init :
  assert property (!init_done |-> !alloc_ready && !free_valid)
  else $error("dn_cell_alloc: transfer before init_done");

  init_stays :
  assert property (!rst && init_done |=> init_done)
  else $error("dn_cell_alloc: init_done fell without reset");

  low_in_reset :
  assert property (disable iff (1'b0) rst |=> !init_done && !alloc_ready)
  else $error("dn_cell_alloc: ready after reset");

  // ==========================================================================
  // Ownership
  // ==========================================================================
  alloc_of_free_cell :
  assert property (alloc |-> int'(alloc_cell) < CELLS && !taken_reg[alloc_cell])
  else $error("dn_cell_alloc: cell %0d handed out twice", alloc_cell);

  free_of_taken_cell :
  assert property (free_valid |-> int'(free_cell) < CELLS && taken_reg[free_cell])
  else $error("dn_cell_alloc: cell %0d freed but not held", free_cell);

  cells_conserved :
  assert property (init_done |-> int'(free_count) + taken_count == CELLS)
  else $error("dn_cell_alloc: %0d free and %0d held of %0d", free_count, taken_count, CELLS);

  offered_cell_free :
  assert property (alloc_ready |-> int'(alloc_cell) < CELLS && !taken_reg[alloc_cell])
  else $error("dn_cell_alloc: cell %0d offered while held", alloc_cell);

  // A freed cell passes through the list's RAM in two cycles
  offered_when_free :
  assert property (init_done && free_count != 0 ##1 init_done && free_count != 0 ##1
                   init_done && free_count != 0 |-> alloc_ready)
  else $error("dn_cell_alloc: %0d cells free but none offered", free_count);

  init_in_time :
  assert property ($fell(rst) |-> ##(CELLS) init_done)
  else $error("dn_cell_alloc: init_done later than %0d cycles after reset", CELLS);

  ready_when_free :
  assert property (alloc_ready |-> free_count != 0)
  else $error("dn_cell_alloc: ready with no free cell");

endmodule

bind dn_cell_alloc dn_cell_alloc_chk #(
    .CELLS(CELLS),
    .CW   (CW),
    .CNTW (CNTW)
) dn_cell_alloc_chk_inst (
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
