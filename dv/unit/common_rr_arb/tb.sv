// ----------------------------------------------------------------------------
// tb.sv
// Unit test of the round-robin arbiter
// ----------------------------------------------------------------------------
// The harness shares this file with the top
// verilator lint_off DECLFILENAME

// ============================================================================
// One arbiter with its driver, model and checks
// ============================================================================
module arb_harness #(
    parameter int N = 4
) (
    input  logic clk,
    input  logic rst,
    output int   errors,
    output int   grants
);

  localparam int IW = (N > 1) ? $clog2(N) : 1;

  logic [ N-1:0] request;
  logic          advance;
  wire  [ N-1:0] grant;
  wire  [IW-1:0] grant_index;
  wire           grant_valid;

  dn_rr_arb #(
      .N(N)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // Model: the first requester at or after start wins
  int start;
  int expected;
  int density;

  initial begin
    errors  = 0;
    grants  = 0;
    start   = 0;
    density = 50;
    request = '0;
    advance = 1'b0;
  end

  always begin
    @(posedge clk);

    if (rst) begin
      start = 0;
    end else begin
      expected = -1;
      for (int k = 0; k < N; k++) begin
        if (expected < 0 && request[(start+k)%N]) expected = (start + k) % N;
      end
      if (expected < 0) begin
        if (grant_valid !== 1'b0 || grant !== '0) begin
          $error("arb %0d: grant %b without request", N, grant);
          errors++;
        end
      end else begin
        if (grant_valid !== 1'b1 || grant !== N'(1) << expected ||
            grant_index !== IW'(expected)) begin
          $error("arb %0d: request %b start %0d grant %b index %0d, expected %0d", N, request,
                 start, grant, grant_index, expected);
          errors++;
        end
        if (advance) begin
          start = (expected + 1) % N;
          grants++;
        end
      end
    end

    if ($urandom_range(99) == 0) density = $urandom_range(100);
    for (int k = 0; k < N; k++) request[k] <= (int'($urandom_range(99)) < density);
    advance <= ($urandom_range(3) != 0);
  end

endmodule

// ============================================================================
// Top
// ============================================================================
module tb;

  localparam int CASES = 5;

  logic clk;
  logic rst;
  int errors[CASES];
  int grants[CASES];
  int total_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  arb_harness #(
      .N(1)
  ) case0 (
      .clk(clk),
      .rst(rst),
      .errors(errors[0]),
      .grants(grants[0])
  );
  arb_harness #(
      .N(2)
  ) case1 (
      .clk(clk),
      .rst(rst),
      .errors(errors[1]),
      .grants(grants[1])
  );
  arb_harness #(
      .N(4)
  ) case2 (
      .clk(clk),
      .rst(rst),
      .errors(errors[2]),
      .grants(grants[2])
  );
  arb_harness #(
      .N(5)
  ) case3 (
      .clk(clk),
      .rst(rst),
      .errors(errors[3]),
      .grants(grants[3])
  );
  arb_harness #(
      .N(16)
  ) case4 (
      .clk(clk),
      .rst(rst),
      .errors(errors[4]),
      .grants(grants[4])
  );

  initial begin
    total_errors = 0;
    rst          = 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    repeat (4000) @(posedge clk);
    rst <= 1'b1;
    @(posedge clk);
    rst <= 1'b0;
    repeat (3000) @(posedge clk);
    rst <= 1'b1;
    repeat (2) @(posedge clk);
    rst <= 1'b0;
    repeat (3000) @(posedge clk);

    foreach (errors[c]) total_errors += errors[c];
    if (total_errors != 0) begin
      $fatal(1, "%0d errors", total_errors);
    end
    $display("PASS %0d grants", grants.sum());
    $finish;
  end

endmodule
