// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the two-entry register slice
// ----------------------------------------------------------------------------
// The harness shares this file with the top
// verilator lint_off DECLFILENAME

// ============================================================================
// One slice with its driver, model and checks
// ============================================================================
module skid_harness #(
    parameter int WIDTH = 32
) (
    input  logic clk,
    input  logic rst,
    input  int   phase,
    output int   errors,
    output int   pops
);

  localparam int DEPTH = 2;

  // Phases set by the top: random traffic, both sides open, input only,
  // output only
  localparam int PHASE_STREAM = 1;
  localparam int PHASE_FILL = 2;
  localparam int PHASE_DRAIN = 3;

  logic             s_valid;
  wire              s_ready;
  logic [WIDTH-1:0] s_data;
  wire              m_valid;
  logic             m_ready;
  wire  [WIDTH-1:0] m_data;

  dn_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  logic [WIDTH-1:0] model         [$];
  logic             was_reset;
  int               valid_percent;
  int               ready_percent;

  initial begin
    errors        = 0;
    pops          = 0;
    s_valid       = 1'b0;
    s_data        = '0;
    m_ready       = 1'b0;
    was_reset     = 1'b1;
    valid_percent = 50;
    ready_percent = 50;
  end

  always begin
    @(posedge clk);

    // Checks on the cycle that ends here
    if (rst) begin
      if (s_ready !== 1'b0) begin
        $error("skid %0d: s_ready high in reset", WIDTH);
        errors++;
      end
      model.delete();
    end else if (!was_reset) begin
      if (m_valid !== (model.size() != 0)) begin
        $error("skid %0d: m_valid %b with %0d held", WIDTH, m_valid, model.size());
        errors++;
      end
      if (s_ready !== (model.size() < DEPTH)) begin
        $error("skid %0d: s_ready %b with %0d held", WIDTH, s_ready, model.size());
        errors++;
      end
      if (m_valid && model.size() == 0) begin
        $error("skid %0d: m_valid while empty", WIDTH);
        errors++;
      end
      if (m_valid && m_ready) begin
        if (model.size() != 0) begin
          if (m_data !== model[0]) begin
            $error("skid %0d: m_data %0h, expected %0h", WIDTH, m_data, model[0]);
            errors++;
          end
          void'(model.pop_front());
        end
        pops++;
      end
      if (s_valid && s_ready) begin
        model.push_back(s_data);
      end
    end else begin
      // First cycle after reset: a push must be taken at once
      if (s_valid && s_ready) begin
        model.push_back(s_data);
      end else begin
        $error("skid %0d: push in the first cycle after reset refused", WIDTH);
        errors++;
      end
      if (m_valid !== 1'b0) begin
        $error("skid %0d: not empty after reset", WIDTH);
        errors++;
      end
    end

    // Inputs of the next cycle
    case (phase)
      PHASE_STREAM: begin
        valid_percent = 100;
        ready_percent = 100;
      end
      PHASE_FILL: begin
        valid_percent = 100;
        ready_percent = 0;
      end
      PHASE_DRAIN: begin
        valid_percent = 0;
        ready_percent = 100;
      end
      default: begin
        if ($urandom_range(63) == 0) begin
          valid_percent = $urandom_range(100);
          ready_percent = $urandom_range(100);
        end
      end
    endcase

    if (rst) begin
      s_valid <= 1'b1;
      s_data  <= WIDTH'($urandom);
    end else if (!s_valid || s_ready) begin
      s_valid <= (int'($urandom_range(99)) < valid_percent);
      s_data  <= WIDTH'({$urandom, $urandom, $urandom});
    end
    m_ready   <= (int'($urandom_range(99)) < ready_percent);
    was_reset <= rst;
  end

endmodule

// ============================================================================
// Top
// ============================================================================
module tb;

  localparam int CASES = 3;

  logic clk;
  logic rst;
  int   phase;
  int   errors       [CASES];
  int   pops         [CASES];
  int   total_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  skid_harness #(
      .WIDTH(32)
  ) case0 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[0]),
      .pops(pops[0])
  );
  skid_harness #(
      .WIDTH(1)
  ) case1 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[1]),
      .pops(pops[1])
  );
  skid_harness #(
      .WIDTH(1024)
  ) case2 (
      .clk(clk),
      .rst(rst),
      .phase(phase),
      .errors(errors[2]),
      .pops(pops[2])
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

  // Pops in a window with both sides open must reach one a cycle
  task automatic check_stream(input int cycles);
    int start_pops[CASES];
    phase = 1;
    repeat (600) @(posedge clk);
    foreach (pops[c]) start_pops[c] = pops[c];
    repeat (cycles) @(posedge clk);
    foreach (pops[c]) begin
      if (pops[c] - start_pops[c] != cycles) begin
        $error("case %0d: %0d pops in %0d open cycles", c, pops[c] - start_pops[c], cycles);
        total_errors++;
      end
    end
  endtask

  initial begin
    total_errors = 0;
    phase        = 0;
    rst          = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    run_phase(0, 3000);
    check_stream(500);
    run_phase(2, 600);
    run_phase(3, 600);
    run_phase(2, 600);
    run_phase(0, 2000);
    pulse_reset(1);
    run_phase(0, 2000);
    run_phase(2, 300);
    pulse_reset(3);
    run_phase(0, 3000);
    check_stream(500);
    run_phase(3, 600);

    foreach (errors[c]) total_errors += errors[c];
    if (total_errors != 0) begin
      $fatal(1, "%0d errors", total_errors);
    end
    $display("PASS %0d pops", pops.sum());
    $finish;
  end

endmodule
