// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the cell free list
// ----------------------------------------------------------------------------
// verilator lint_off DECLFILENAME

// ============================================================================
// One allocator with its owner, model and checks
// ============================================================================
module alloc_harness #(
    parameter int CELLS = 512
) (
    input  logic clk,
    input  logic rst,
    input  int   phase,
    output int   errors,
    output int   allocs
);

  localparam int CW = (CELLS > 1) ? $clog2(CELLS) : 1;
  localparam int CNTW = $clog2(CELLS + 1);

  // Phases set by the top: random, allocate only, free only
  localparam int PHASE_ALLOC = 1;
  localparam int PHASE_FREE = 2;

  wire             init_done;
  logic            alloc_valid;
  wire             alloc_ready;
  wire  [  CW-1:0] alloc_cell;
  logic            free_valid;
  logic [  CW-1:0] free_cell;
  wire  [CNTW-1:0] free_count;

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

  // Model: the free list in order, and the cells the owner holds
  int free_list     [$];
  int held          [$];
  int init_cycles;
  int alloc_percent;
  int free_percent;

  initial begin
    errors        = 0;
    allocs        = 0;
    alloc_valid   = 1'b0;
    free_valid    = 1'b0;
    free_cell     = '0;
    init_cycles   = 0;
    alloc_percent = 50;
    free_percent  = 50;
  end

  always begin
    @(posedge clk);

    if (rst) begin
      free_list.delete();
      held.delete();
      for (int c = 0; c < CELLS; c++) free_list.push_back(c);
      init_cycles = 0;
    end else if (!init_done) begin
      init_cycles++;
      if (alloc_ready !== 1'b0) begin
        $error("alloc %0d: ready before init_done", CELLS);
        errors++;
      end
      if (init_cycles > CELLS + 2) begin
        $error("alloc %0d: init_done late", CELLS);
        errors++;
      end
    end else begin
      if (free_count !== CNTW'(free_list.size())) begin
        $error("alloc %0d: free_count %0d, model %0d", CELLS, free_count, free_list.size());
        errors++;
      end
      if (alloc_valid && alloc_ready) begin
        if (free_list.size() == 0) begin
          $error("alloc %0d: cell handed out from an empty list", CELLS);
          errors++;
        end else begin
          if (int'(alloc_cell) !== free_list[0]) begin
            $error("alloc %0d: cell %0d, expected %0d", CELLS, alloc_cell, free_list[0]);
            errors++;
          end
          void'(free_list.pop_front());
        end
        held.push_back(int'(alloc_cell));
        allocs++;
      end
      if (free_valid) begin
        free_list.push_back(int'(free_cell));
      end
    end

    case (phase)
      PHASE_ALLOC: begin
        alloc_percent = 100;
        free_percent  = 0;
      end
      PHASE_FREE: begin
        alloc_percent = 0;
        free_percent  = 100;
      end
      default: begin
        if ($urandom_range(63) == 0) begin
          alloc_percent = $urandom_range(100);
          free_percent  = $urandom_range(100);
        end
      end
    endcase

    // Request in the first cycle after reset as well, and free only what is
    // held, in random order
    if (rst) begin
      alloc_valid <= 1'b1;
      free_valid  <= 1'b0;
    end else begin
      int pick;
      if (!alloc_valid || alloc_ready) begin
        alloc_valid <= (int'($urandom_range(99)) < alloc_percent);
      end
      if (held.size() != 0 && int'($urandom_range(99)) < free_percent) begin
        pick = $urandom_range(held.size() - 1);
        free_valid <= 1'b1;
        free_cell  <= CW'(held[pick]);
        held.delete(pick);
      end else begin
        free_valid <= 1'b0;
      end
    end
  end

endmodule

// ============================================================================
// Top
// ============================================================================
module tb;

  localparam int CASES = 3;

  logic clk;
  logic rst;
  int phase;
  int errors[CASES];
  int allocs[CASES];
  int total_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  alloc_harness #(
      .CELLS(512)
  ) case0 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[0]),
      .allocs(allocs[0])
  );
  alloc_harness #(
      .CELLS(16)
  ) case1 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[1]),
      .allocs(allocs[1])
  );
  alloc_harness #(
      .CELLS(5)
  ) case2 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[2]),
      .allocs(allocs[2])
  );

  task automatic run_phase(input int next_phase, input int cycles);
    phase = next_phase;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic pulse_reset(input int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    rst <= 1'b0;
  endtask

  initial begin
    total_errors = 0;
    phase        = 0;
    rst          = 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;

    run_phase(0, 3000);
    run_phase(1, 1200);
    run_phase(2, 1200);
    run_phase(0, 3000);
    pulse_reset(1);
    run_phase(0, 3000);
    run_phase(1, 700);
    pulse_reset(2);
    run_phase(0, 3000);
    run_phase(2, 1200);

    foreach (errors[c]) total_errors += errors[c];
    if (total_errors != 0) begin
      $fatal(1, "%0d errors", total_errors);
    end
    $display("PASS %0d allocations", allocs.sum());
    $finish;
  end

endmodule
