// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the two-level bitmap
// ----------------------------------------------------------------------------
// verilator lint_off DECLFILENAME

// ============================================================================
// One bitmap with its owner, model and checks
// ============================================================================
module bitmap_harness #(
    parameter int N = 1024
) (
    input  logic clk,
    input  logic rst,
    input  int   phase,
    output int   errors,
    output int   takes
);

  localparam int IW = $clog2(N);
  localparam int WORDS = N / 128;
  localparam int POOL = 48;

  // Phases set by the top: random traffic, taking only, stalled output
  localparam int PHASE_TAKE = 1;
  localparam int PHASE_STALL = 2;

  wire           init_done;
  logic          set_drive;
  logic          clear_drive;
  wire           set_valid;
  wire           clear_valid;
  logic [IW-1:0] set_index;
  logic [IW-1:0] clear_index;
  wire           m_valid;
  logic          m_ready;
  wire  [IW-1:0] m_index;

  // Updates wait for init_done without a cycle lost, so the first cycle
  // after the clear is used
  assign set_valid   = set_drive & init_done;
  assign clear_valid = clear_drive & init_done;

  dn_bitmap_find #(
      .N(N)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .init_done  (init_done),
      .set_valid  (set_valid),
      .set_index  (set_index),
      .clear_valid(clear_valid),
      .clear_index(clear_index),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_index    (m_index)
  );

  // Model: the bits, and for each the take count when it was last set or
  // taken, to bound how long a set bit waits
  bit model         [   N];
  int since         [   N];
  int pool          [POOL];
  int init_cycles;
  int set_count;
  int most_set;
  int last_taken;
  int set_percent;
  int clear_percent;
  int ready_percent;

  task automatic new_pool();
    int dense_word;
    dense_word = $urandom_range(WORDS - 1);
    for (int p = 0; p < POOL; p++) begin
      case (p % 4)
        0: pool[p] = dense_word * 128 + $urandom_range(127);
        1: pool[p] = $urandom_range(WORDS - 1) * 128 + $urandom_range(127);
        2: pool[p] = (p * 131) % N;
        default: pool[p] = $urandom_range(N - 1);
      endcase
    end
    pool[0] = 0;
    pool[1] = N - 1;
    pool[2] = 127;
    pool[3] = 128;
  endtask

  initial begin
    errors        = 0;
    takes         = 0;
    set_drive     = 1'b0;
    clear_drive   = 1'b0;
    set_index     = '0;
    clear_index   = '0;
    m_ready       = 1'b0;
    init_cycles   = 0;
    set_count     = 0;
    most_set      = 0;
    last_taken    = -1;
    set_percent   = 50;
    clear_percent = 50;
    ready_percent = 50;
    new_pool();
  end

  always begin
    @(posedge clk);

    // Checks on the cycle that ends here
    if (rst) begin
      foreach (model[i]) model[i] = 1'b0;
      set_count   = 0;
      most_set    = 0;
      init_cycles = 0;
      last_taken  = -1;
    end else if (!init_done) begin
      init_cycles++;
      if (init_cycles > WORDS + 2) begin
        $error("bitmap %0d: init_done late", N);
        errors++;
      end
      if (m_valid !== 1'b0) begin
        $error("bitmap %0d: output before init_done", N);
        errors++;
      end
    end else begin
      // A take is checked against the bits before this cycle's updates
      if (m_valid && m_ready) begin
        if (!model[m_index]) begin
          $error("bitmap %0d: index %0d taken but not set", N, m_index);
          errors++;
        end
        since[m_index] = takes;
        last_taken     = int'(m_index);
        takes++;
      end
      if (clear_valid && model[clear_index]) begin
        model[clear_index] = 1'b0;
        set_count--;
      end
      if (set_valid && !model[set_index]) begin
        model[set_index] = 1'b1;
        since[set_index] = takes;
        set_count++;
      end
      if (set_count > most_set) most_set = set_count;

      // Every set bit is taken within a few passes of the set bits
      if (takes % 64 == 0 && m_valid && m_ready) begin
        foreach (model[i]) begin
          if (model[i] && takes - since[i] > 3 * most_set + 16) begin
            $error("bitmap %0d: index %0d set but not taken in %0d takes", N, i, takes - since[i]);
            errors++;
            since[i] = takes;
          end
        end
      end
    end

    // Inputs of the next cycle
    case (phase)
      PHASE_TAKE: begin
        set_percent   = 0;
        clear_percent = 0;
        ready_percent = 100;
      end
      PHASE_STALL: begin
        set_percent   = 60;
        clear_percent = 0;
        ready_percent = 0;
      end
      default: begin
        if ($urandom_range(127) == 0) begin
          set_percent   = $urandom_range(100);
          clear_percent = $urandom_range(100);
          ready_percent = $urandom_range(100);
        end
      end
    endcase

    set_drive   <= (int'($urandom_range(99)) < set_percent);
    clear_drive <= (int'($urandom_range(99)) < clear_percent);
    set_index   <= IW'(pool[$urandom_range(POOL-1)]);
    case ($urandom_range(
        3
    ))
      0: clear_index <= IW'(pool[$urandom_range(POOL-1)]);
      1: clear_index <= (last_taken >= 0) ? IW'(last_taken) : IW'(pool[0]);
      2: clear_index <= m_valid ? m_index : IW'(pool[0]);
      default: clear_index <= set_index;
    endcase
    m_ready <= rst || (int'($urandom_range(99)) < ready_percent);
    if ($urandom_range(4095) == 0) new_pool();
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
  int takes[CASES];
  int total_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bitmap_harness #(
      .N(1024)
  ) case0 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[0]),
      .takes(takes[0])
  );
  bitmap_harness #(
      .N(256)
  ) case1 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[1]),
      .takes(takes[1])
  );
  bitmap_harness #(
      .N(16384)
  ) case2 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[2]),
      .takes(takes[2])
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

  // With bits set and the output open, one index is taken every cycle
  task automatic check_stream(input int cycles);
    int start_takes[CASES];
    phase = 1;
    repeat (40) @(posedge clk);
    foreach (takes[c]) start_takes[c] = takes[c];
    repeat (cycles) @(posedge clk);
    foreach (takes[c]) begin
      if (takes[c] - start_takes[c] != cycles) begin
        $error("case %0d: %0d takes in %0d open cycles", c, takes[c] - start_takes[c], cycles);
        total_errors++;
      end
    end
  endtask

  initial begin
    total_errors = 0;
    phase        = 0;
    rst          = 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;

    run_phase(0, 4000);
    run_phase(2, 300);
    check_stream(300);
    run_phase(0, 4000);
    pulse_reset(1);
    run_phase(0, 3000);
    run_phase(2, 300);
    pulse_reset(2);
    run_phase(0, 4000);
    run_phase(2, 300);
    check_stream(300);
    run_phase(0, 2000);

    foreach (errors[c]) total_errors += errors[c];
    if (total_errors != 0) begin
      $fatal(1, "%0d errors", total_errors);
    end
    $display("PASS %0d takes", takes.sum());
    $finish;
  end

endmodule
